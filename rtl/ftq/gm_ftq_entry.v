module gm_ftq_entry (
    clk,
    rst_n,
    gm_ftq_wr,
    gm_ftq_wr_fresh,
    gm_ftq_wr_rec,
    gm_ftq_free,
    gm_ftq_renew,
    gm_ftq_fix_wr,
    gm_ftq_fix_exit,
    gm_ftq_fix_next,
    gm_ftq_fetch_set,
    gm_ftq_fetch_clear,
    gm_ftq_pf_set,
    gm_ftq_pf_clear,
    gm_ftq_pd_wr,
    gm_ftq_pd_dinfo,
    gm_ftq_pd_target0,
    gm_ftq_pd_target1,
    gm_ftq_st_wr,
    gm_ftq_st_hw,
    gm_ftq_res_wr,
    gm_ftq_res_slot,
    gm_ftq_res_taken,
    gm_ftq_res_target,
    gm_ftq_valid,
    gm_ftq_fetched,
    gm_ftq_pf_mark,
    gm_ftq_rec,
    gm_ftq_pred_taken,
    gm_ftq_pred_exit,
    gm_ftq_pred_next,
    gm_ftq_pdi_valid,
    gm_ftq_pdi,
    gm_ftq_pd_tgt0,
    gm_ftq_pd_tgt1,
    gm_ftq_st_valid,
    gm_ftq_st_value,
    gm_ftq_res_valid,
    gm_ftq_res_tk,
    gm_ftq_res_tgt0,
    gm_ftq_res_tgt1
);

  `include "gm_defs.vh"

  input clk;
  input rst_n;
  input gm_ftq_wr;
  input gm_ftq_wr_fresh;
  input [GM_FR_W-1:0] gm_ftq_wr_rec;
  input gm_ftq_free;
  input gm_ftq_renew;
  input gm_ftq_fix_wr;
  input [GM_EXIT_W-1:0] gm_ftq_fix_exit;
  input [GM_VA_W-1:0] gm_ftq_fix_next;
  input gm_ftq_fetch_set;
  input gm_ftq_fetch_clear;
  input gm_ftq_pf_set;
  input gm_ftq_pf_clear;
  input gm_ftq_pd_wr;
  input [GM_DINFO_W-1:0] gm_ftq_pd_dinfo;
  input [GM_VA_W-1:0] gm_ftq_pd_target0;
  input [GM_VA_W-1:0] gm_ftq_pd_target1;
  input gm_ftq_st_wr;
  input [15:0] gm_ftq_st_hw;
  input [1:0] gm_ftq_res_wr;
  input [1:0] gm_ftq_res_slot;
  input [1:0] gm_ftq_res_taken;
  input [2*GM_VA_W-1:0] gm_ftq_res_target;
  output gm_ftq_valid;
  output gm_ftq_fetched;
  output gm_ftq_pf_mark;
  output [GM_FR_W-1:0] gm_ftq_rec;
  output [1:0] gm_ftq_pred_taken;
  output [GM_EXIT_W-1:0] gm_ftq_pred_exit;
  output [GM_VA_W-1:0] gm_ftq_pred_next;
  output gm_ftq_pdi_valid;
  output [GM_DINFO_W-1:0] gm_ftq_pdi;
  output [GM_VA_W-1:0] gm_ftq_pd_tgt0;
  output [GM_VA_W-1:0] gm_ftq_pd_tgt1;
  output gm_ftq_st_valid;
  output [15:0] gm_ftq_st_value;
  output [1:0] gm_ftq_res_valid;
  output [1:0] gm_ftq_res_tk;
  output [GM_VA_W-1:0] gm_ftq_res_tgt0;
  output [GM_VA_W-1:0] gm_ftq_res_tgt1;

  reg gm_ftq_valid_q;
  reg gm_ftq_fetched_q;
  reg gm_ftq_pf_q;
  reg gm_ftq_pdi_valid_q;
  reg gm_ftq_st_valid_q;
  reg [1:0] gm_ftq_res_valid_q;
  reg [1:0] gm_ftq_res_tk_q;

  reg [GM_FR_W-1:0] gm_ftq_rec_q;
  reg [1:0] gm_ftq_pred_taken_q;
  reg [GM_EXIT_W-1:0] gm_ftq_pred_exit_q;
  reg [GM_VA_W-1:0] gm_ftq_pred_next_q;
  reg [GM_DINFO_W-1:0] gm_ftq_pdi_q;
  reg [GM_VA_W-1:0] gm_ftq_pd_tgt0_q;
  reg [GM_VA_W-1:0] gm_ftq_pd_tgt1_q;
  reg [15:0] gm_ftq_st_q;
  reg [GM_VA_W-1:0] gm_ftq_res_tgt0_q;
  reg [GM_VA_W-1:0] gm_ftq_res_tgt1_q;

  integer lane;
  integer tlane;

  // status flags
  // A free in the same cycle beats every set, because the block that set it was squashed or retired.
  // The exception is the corrected block's successor, which is written in the cycle the redirect
  // frees the entries behind the corrected block.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_ftq_valid_q <= 1'b0;
      gm_ftq_fetched_q <= 1'b0;
      gm_ftq_pf_q <= 1'b0;
      gm_ftq_pdi_valid_q <= 1'b0;
      gm_ftq_st_valid_q <= 1'b0;
      gm_ftq_res_valid_q <= 2'b00;
      gm_ftq_res_tk_q <= 2'b00;
    end else if (gm_ftq_free) begin
      gm_ftq_valid_q <= gm_ftq_renew;
      gm_ftq_fetched_q <= 1'b0;
      gm_ftq_pf_q <= 1'b0;
      gm_ftq_pdi_valid_q <= 1'b0;
      gm_ftq_st_valid_q <= 1'b0;
      gm_ftq_res_valid_q <= 2'b00;
      gm_ftq_res_tk_q <= 2'b00;
    end else begin
      if (gm_ftq_wr) begin
        gm_ftq_valid_q <= 1'b1;
      end

      if (gm_ftq_fetch_clear) begin
        gm_ftq_fetched_q <= 1'b0;
      end else if (gm_ftq_fetch_set) begin
        gm_ftq_fetched_q <= 1'b1;
      end

      if (gm_ftq_pf_clear) begin
        gm_ftq_pf_q <= 1'b0;
      end else if (gm_ftq_pf_set) begin
        gm_ftq_pf_q <= 1'b1;
      end

      if (gm_ftq_pd_wr) begin
        gm_ftq_pdi_valid_q <= 1'b1;
      end

      if (gm_ftq_st_wr) begin
        gm_ftq_st_valid_q <= 1'b1;
      end

      for (lane = 0; lane < 2; lane = lane + 1) begin
        if (gm_ftq_res_wr[lane]) begin
          gm_ftq_res_valid_q[gm_ftq_res_slot[lane]] <= 1'b1;
          gm_ftq_res_tk_q[gm_ftq_res_slot[lane]] <= gm_ftq_res_taken[lane];
        end
      end
    end
  end

  // block record
  // A rewrite in a redirect cycle corrects the record but keeps the original prediction for training.
  // A block redirected before its first write has only the corrected one. A slot that a loop entry
  // found by a misfetch overrode takes the override's direction, because the loop predictor's
  // training compares the outcome with the direction the override gave.
  wire gm_ftq_wr_first;
  wire gm_ftq_wr_misfetch;
  wire [1:0] gm_ftq_wr_ovr;

  assign gm_ftq_wr_first = gm_ftq_wr && (gm_ftq_wr_fresh || !gm_ftq_valid_q || gm_ftq_renew);
  assign gm_ftq_wr_misfetch = gm_ftq_wr &&
      (gm_ftq_wr_rec[GM_FR_DSRC_LSB+:GM_DSRC_W] == GM_DSRC_REDIRECT);
  assign gm_ftq_wr_ovr[0] = gm_ftq_wr_misfetch && gm_ftq_wr_rec[GM_FR_LPM_LSB+GM_LP_MS_OVR_BIT];
  assign gm_ftq_wr_ovr[1] = gm_ftq_wr_misfetch &&
      gm_ftq_wr_rec[GM_FR_LPM_LSB+GM_LP_MS_W+GM_LP_MS_OVR_BIT];

  always @(posedge clk) begin
    if (gm_ftq_wr) begin
      gm_ftq_rec_q <= gm_ftq_wr_rec;
    end else if (gm_ftq_fix_wr) begin
      gm_ftq_rec_q[GM_FR_EXIT_LSB+:GM_EXIT_W] <= gm_ftq_fix_exit;
      gm_ftq_rec_q[GM_FR_NEXT_LSB+:GM_VA_W]   <= gm_ftq_fix_next;
    end
    if (gm_ftq_wr_first) begin
      gm_ftq_pred_taken_q <= gm_ftq_wr_rec[GM_FR_TAKEN_LSB+:2];
      gm_ftq_pred_exit_q  <= gm_ftq_wr_rec[GM_FR_EXIT_LSB+:GM_EXIT_W];
      gm_ftq_pred_next_q  <= gm_ftq_wr_rec[GM_FR_NEXT_LSB+:GM_VA_W];
    end else begin
      if (gm_ftq_wr_ovr[0]) begin
        gm_ftq_pred_taken_q[0] <= gm_ftq_wr_rec[GM_FR_TAKEN_LSB];
      end
      if (gm_ftq_wr_ovr[1]) begin
        gm_ftq_pred_taken_q[1] <= gm_ftq_wr_rec[GM_FR_TAKEN_LSB+1];
      end
    end
  end

  // predecode and straddle halfword
  always @(posedge clk) begin
    if (gm_ftq_pd_wr) begin
      gm_ftq_pdi_q <= gm_ftq_pd_dinfo;
      gm_ftq_pd_tgt0_q <= gm_ftq_pd_target0;
      gm_ftq_pd_tgt1_q <= gm_ftq_pd_target1;
    end
    if (gm_ftq_st_wr) begin
      gm_ftq_st_q <= gm_ftq_st_hw;
    end
  end

  // resolved targets
  always @(posedge clk) begin
    for (tlane = 0; tlane < 2; tlane = tlane + 1) begin
      if (gm_ftq_res_wr[tlane] && !gm_ftq_res_slot[tlane]) begin
        gm_ftq_res_tgt0_q <= gm_ftq_res_target[tlane*GM_VA_W+:GM_VA_W];
      end
      if (gm_ftq_res_wr[tlane] && gm_ftq_res_slot[tlane]) begin
        gm_ftq_res_tgt1_q <= gm_ftq_res_target[tlane*GM_VA_W+:GM_VA_W];
      end
    end
  end

  assign gm_ftq_valid = gm_ftq_valid_q;
  assign gm_ftq_fetched = gm_ftq_fetched_q;
  assign gm_ftq_pf_mark = gm_ftq_pf_q;
  assign gm_ftq_rec = gm_ftq_rec_q;
  assign gm_ftq_pred_taken = gm_ftq_pred_taken_q;
  assign gm_ftq_pred_exit = gm_ftq_pred_exit_q;
  assign gm_ftq_pred_next = gm_ftq_pred_next_q;
  assign gm_ftq_pdi_valid = gm_ftq_pdi_valid_q;
  assign gm_ftq_pdi = gm_ftq_pdi_q;
  assign gm_ftq_pd_tgt0 = gm_ftq_pd_tgt0_q;
  assign gm_ftq_pd_tgt1 = gm_ftq_pd_tgt1_q;
  assign gm_ftq_st_valid = gm_ftq_st_valid_q;
  assign gm_ftq_st_value = gm_ftq_st_q;
  assign gm_ftq_res_valid = gm_ftq_res_valid_q;
  assign gm_ftq_res_tk = gm_ftq_res_tk_q;
  assign gm_ftq_res_tgt0 = gm_ftq_res_tgt0_q;
  assign gm_ftq_res_tgt1 = gm_ftq_res_tgt1_q;

endmodule
