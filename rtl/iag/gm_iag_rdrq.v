module gm_iag_rdrq (
    clk,
    rst_n,
    gm_ftq_head_idx,
    gm_ifu_res_valid,
    gm_ifu_res_ftq_idx,
    gm_ifu_res_offset,
    gm_ifu_res_slot,
    gm_ifu_res_kind,
    gm_ifu_res_taken,
    gm_ifu_res_target,
    gm_align_mf_valid,
    gm_align_mf_ftq_idx,
    gm_align_mf_dinfo,
    gm_align_mf_target0,
    gm_align_mf_target1,
    gm_iag_rdr_valid,
    gm_iag_rdr_ftq_idx,
    gm_iag_rdr_offset,
    gm_iag_req_valid_q,
    gm_iag_req_kind_q,
    gm_iag_req_idx_q,
    gm_iag_req_offset_q,
    gm_iag_req_slot_q,
    gm_iag_req_taken_q,
    gm_iag_req_target_q,
    gm_iag_req_dinfo_q,
    gm_iag_req_target0_q,
    gm_iag_req_target1_q
);

  `include "gm_defs.vh"

  parameter integer FTQ_IDX_W = 5;

  input clk;
  input rst_n;
  input [FTQ_IDX_W-1:0] gm_ftq_head_idx;
  input [1:0] gm_ifu_res_valid;
  input [2*FTQ_IDX_W-1:0] gm_ifu_res_ftq_idx;
  input [2*GM_HW_OFF_W-1:0] gm_ifu_res_offset;
  input [1:0] gm_ifu_res_slot;
  input [2*GM_RES_W-1:0] gm_ifu_res_kind;
  input [1:0] gm_ifu_res_taken;
  input [2*GM_XLEN-1:0] gm_ifu_res_target;
  input gm_align_mf_valid;
  input [FTQ_IDX_W-1:0] gm_align_mf_ftq_idx;
  input [GM_DINFO_W-1:0] gm_align_mf_dinfo;
  input [GM_VA_W-1:0] gm_align_mf_target0;
  input [GM_VA_W-1:0] gm_align_mf_target1;
  input gm_iag_rdr_valid;
  input [FTQ_IDX_W-1:0] gm_iag_rdr_ftq_idx;
  input [GM_HW_OFF_W-1:0] gm_iag_rdr_offset;
  output reg gm_iag_req_valid_q;
  output reg [GM_RDR_W-1:0] gm_iag_req_kind_q;
  output reg [FTQ_IDX_W-1:0] gm_iag_req_idx_q;
  output reg [GM_HW_OFF_W-1:0] gm_iag_req_offset_q;
  output reg gm_iag_req_slot_q;
  output reg gm_iag_req_taken_q;
  output reg [GM_XLEN-1:0] gm_iag_req_target_q;
  output reg [GM_DINFO_W-1:0] gm_iag_req_dinfo_q;
  output reg [GM_VA_W-1:0] gm_iag_req_target0_q;
  output reg [GM_VA_W-1:0] gm_iag_req_target1_q;

  // position a strictly older than position b, both in use
  function older;
    input [FTQ_IDX_W-1:0] a_idx;
    input [GM_HW_OFF_W-1:0] a_off;
    input [FTQ_IDX_W-1:0] b_idx;
    input [GM_HW_OFF_W-1:0] b_off;
    input [FTQ_IDX_W-1:0] head;
    reg a_high;
    reg b_high;
    begin
      a_high = a_idx >= head;
      b_high = b_idx >= head;
      if (a_high != b_high) older = a_high;
      else older = (a_idx < b_idx) || ((a_idx == b_idx) && (a_off < b_off));
    end
  endfunction

  wire [FTQ_IDX_W-1:0] gm_iag_lane_idx[0:1];
  wire [GM_HW_OFF_W-1:0] gm_iag_lane_off[0:1];
  wire [GM_RES_W-1:0] gm_iag_lane_kind[0:1];
  wire [1:0] gm_iag_lane_req;
  wire gm_iag_lane1_wins;
  wire gm_iag_lane_any;
  wire [FTQ_IDX_W-1:0] gm_iag_best_idx;
  wire [GM_HW_OFF_W-1:0] gm_iag_best_off;
  wire gm_iag_mf_wins;
  wire gm_iag_win_valid;
  wire [FTQ_IDX_W-1:0] gm_iag_win_idx;
  wire [GM_HW_OFF_W-1:0] gm_iag_win_off;
  wire gm_iag_win_stale;
  wire gm_iag_win_lane;

  genvar l;
  generate
    for (l = 0; l < 2; l = l + 1) begin : g_lane
      assign gm_iag_lane_idx[l] = gm_ifu_res_ftq_idx[l*FTQ_IDX_W+:FTQ_IDX_W];
      assign gm_iag_lane_off[l] = gm_ifu_res_offset[l*GM_HW_OFF_W+:GM_HW_OFF_W];
      assign gm_iag_lane_kind[l] = gm_ifu_res_kind[l*GM_RES_W+:GM_RES_W];
      assign gm_iag_lane_req[l] = gm_ifu_res_valid[l] &&
          ((gm_iag_lane_kind[l] == GM_RES_MISPREDICT) || (gm_iag_lane_kind[l] == GM_RES_REFETCH));
    end
  endgenerate

  // oldest of the two lanes, lane 0 on a tie
  assign gm_iag_lane1_wins = gm_iag_lane_req[1] && (!gm_iag_lane_req[0] || older(
      gm_iag_lane_idx[1],
      gm_iag_lane_off[1],
      gm_iag_lane_idx[0],
      gm_iag_lane_off[0],
      gm_ftq_head_idx
  ));
  assign gm_iag_lane_any = |gm_iag_lane_req;
  assign gm_iag_best_idx = gm_iag_lane1_wins ? gm_iag_lane_idx[1] : gm_iag_lane_idx[0];
  assign gm_iag_best_off = gm_iag_lane1_wins ? gm_iag_lane_off[1] : gm_iag_lane_off[0];

  // a misfetch names the start of its block
  assign gm_iag_mf_wins = gm_align_mf_valid && (!gm_iag_lane_any || older(
      gm_align_mf_ftq_idx, {GM_HW_OFF_W{1'b0}}, gm_iag_best_idx, gm_iag_best_off, gm_ftq_head_idx
  ));
  assign gm_iag_win_valid = gm_iag_lane_any || gm_align_mf_valid;
  assign gm_iag_win_idx = gm_iag_mf_wins ? gm_align_mf_ftq_idx : gm_iag_best_idx;
  assign gm_iag_win_off = gm_iag_mf_wins ? {GM_HW_OFF_W{1'b0}} : gm_iag_best_off;
  assign gm_iag_win_lane = gm_iag_lane1_wins;

  // a request at or behind the redirect applied in this cycle was squashed by it
  assign gm_iag_win_stale = gm_iag_rdr_valid && !older(
      gm_iag_win_idx, gm_iag_win_off, gm_iag_rdr_ftq_idx, gm_iag_rdr_offset, gm_ftq_head_idx
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_iag_req_valid_q <= 1'b0;
      gm_iag_req_kind_q <= GM_RDR_MISPRED;
      gm_iag_req_idx_q <= {FTQ_IDX_W{1'b0}};
      gm_iag_req_offset_q <= {GM_HW_OFF_W{1'b0}};
      gm_iag_req_slot_q <= 1'b0;
      gm_iag_req_taken_q <= 1'b0;
    end else begin
      gm_iag_req_valid_q <= gm_iag_win_valid && !gm_iag_win_stale;
      if (gm_iag_win_valid) begin
        gm_iag_req_idx_q <= gm_iag_win_idx;
        gm_iag_req_offset_q <= gm_iag_win_off;
        if (gm_iag_mf_wins) begin
          gm_iag_req_kind_q  <= GM_RDR_MISFETCH;
          gm_iag_req_slot_q  <= 1'b0;
          gm_iag_req_taken_q <= 1'b0;
        end else begin
          gm_iag_req_kind_q <= (gm_iag_lane_kind[gm_iag_win_lane] == GM_RES_REFETCH) ?
              GM_RDR_REFETCH : GM_RDR_MISPRED;
          gm_iag_req_slot_q <= gm_ifu_res_slot[gm_iag_win_lane];
          gm_iag_req_taken_q <= gm_ifu_res_taken[gm_iag_win_lane];
        end
      end
    end
  end

  // request data
  always @(posedge clk) begin
    if (gm_iag_win_valid) begin
      gm_iag_req_target_q  <= gm_ifu_res_target[gm_iag_win_lane*GM_XLEN+:GM_XLEN];
      gm_iag_req_dinfo_q   <= gm_align_mf_dinfo;
      gm_iag_req_target0_q <= gm_align_mf_target0;
      gm_iag_req_target1_q <= gm_align_mf_target1;
    end
  end

endmodule
