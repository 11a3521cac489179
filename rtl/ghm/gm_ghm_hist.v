module gm_ghm_hist (
    clk,
    rst_n,
    gm_iag_adv_p0,
    gm_iag_valid_p0,
    gm_iag_entry_p0,
    gm_ghm_path_bits_p0,
    gm_iag_ftq_idx_p0,
    gm_iag_hist_cnt_p0,
    gm_iag_hist_bits_p0,
    gm_iag_rdr_valid,
    gm_iag_rdr_kind,
    gm_iag_rdr_ftq_idx,
    gm_iag_rdr_slot,
    gm_iag_rdr_hist_cnt,
    gm_iag_rdr_hist_bits,
    gm_ghm_clear,
    gm_ghm_fold,
    gm_ghm_path,
    gm_ghm_obs_hist,
    gm_ghm_obs_count,
    gm_ghm_obs_fix_hist,
    gm_ghm_obs_fix_count
);

  `include "gm_defs.vh"

  parameter integer FTQ_ENTRIES = 32;
  parameter integer FTQ_IDX_W = 5;

  localparam integer OBS_W = 64;
  localparam integer COUNT_W = 32;

  input clk;
  input rst_n;
  input gm_iag_adv_p0;
  input gm_iag_valid_p0;
  input gm_iag_entry_p0;
  input [1:0] gm_ghm_path_bits_p0;
  input [FTQ_IDX_W-1:0] gm_iag_ftq_idx_p0;
  input [1:0] gm_iag_hist_cnt_p0;
  input [1:0] gm_iag_hist_bits_p0;
  input gm_iag_rdr_valid;
  input [GM_RDR_W-1:0] gm_iag_rdr_kind;
  input [FTQ_IDX_W-1:0] gm_iag_rdr_ftq_idx;
  input gm_iag_rdr_slot;
  input [1:0] gm_iag_rdr_hist_cnt;
  input [1:0] gm_iag_rdr_hist_bits;
  input gm_ghm_clear;
  output [GM_FOLDS_W-1:0] gm_ghm_fold;
  output [GM_PATH_W-1:0] gm_ghm_path;
  output [OBS_W-1:0] gm_ghm_obs_hist;
  output [COUNT_W-1:0] gm_ghm_obs_count;
  output [OBS_W-1:0] gm_ghm_obs_fix_hist;
  output [COUNT_W-1:0] gm_ghm_obs_fix_count;

  localparam integer HEAD_W = $clog2(GM_GHIST_W);
  localparam integer WORD_W = 4;
  localparam integer WORD_IDX_W = HEAD_W - 2;

  // history state
  reg [GM_GHIST_W-1:0] gm_ghm_buf_q;
  reg [HEAD_W-1:0] gm_ghm_head_q;
  reg [GM_FOLDS_W-1:0] gm_ghm_fold_q;
  reg [GM_PATH_W-1:0] gm_ghm_path_q;
  reg [OBS_W-1:0] gm_ghm_obs_q;
  reg [COUNT_W-1:0] gm_ghm_count_q;

  // bits each entry inserted, kept to rebuild the slot-1 checkpoint
  reg [2*FTQ_ENTRIES-1:0] gm_ghm_rec_cnt_q;
  reg [2*FTQ_ENTRIES-1:0] gm_ghm_rec_bits_q;

  wire gm_ghm_repair;
  wire gm_ghm_adv;
  wire gm_ghm_rdr_slot1;
  wire [1:0] gm_ghm_old_cnt;
  wire gm_ghm_old_bit0;
  wire gm_ghm_prefix;
  wire [1:0] gm_ghm_fix_cnt;
  wire [2:0] gm_ghm_fix_bits;
  wire [1:0] gm_ghm_new_cnt;
  wire [GM_PATH_W-1:0] gm_ghm_path_next;

  // redirect decode
  assign gm_ghm_repair = gm_iag_rdr_valid && (gm_iag_rdr_kind != GM_RDR_REFETCH) && !gm_ghm_clear;
  assign gm_ghm_adv = gm_iag_adv_p0 && gm_iag_valid_p0 && !gm_ghm_clear;
  assign gm_ghm_rdr_slot1 = gm_iag_rdr_slot && (gm_iag_rdr_kind != GM_RDR_SERIAL);

  // A block still in the final-selection register has no checkpoint yet. The live state is the
  // state before it, and its recorded bits are those of its selection in this cycle. Its
  // checkpoint is taken in the repair cycle, because a later redirect may name it again. A fault
  // block never advances, so it is such a block too.
  wire gm_ghm_live;
  assign gm_ghm_live = gm_iag_entry_p0 && (gm_iag_ftq_idx_p0 == gm_iag_rdr_ftq_idx);

  // Slot 1 executed, so slot 0 was not taken and the recorded bits beyond slot 1's own count
  // belong to slot 0. The checkpoint of (m,1) is the slot-0 checkpoint advanced by that bit.
  assign gm_ghm_old_cnt = gm_ghm_live ? gm_iag_hist_cnt_p0 : gm_ghm_rec_cnt_q[2*gm_iag_rdr_ftq_idx+:2];
  assign gm_ghm_old_bit0 = gm_ghm_live ? gm_iag_hist_bits_p0[0] :
      gm_ghm_rec_bits_q[2*gm_iag_rdr_ftq_idx];
  assign gm_ghm_prefix = gm_ghm_rdr_slot1 && (gm_ghm_old_cnt > gm_iag_rdr_hist_cnt);
  assign gm_ghm_fix_cnt = {1'b0, gm_ghm_prefix} + gm_iag_rdr_hist_cnt;
  assign gm_ghm_fix_bits = gm_ghm_prefix ? {gm_iag_rdr_hist_bits, gm_ghm_old_bit0} :
      {1'b0, gm_iag_rdr_hist_bits};
  assign gm_ghm_new_cnt = (gm_ghm_fix_cnt == 2'd3) ? 2'd2 : gm_ghm_fix_cnt;

  // path history
  // A repair and the advance of the corrected block's successor can meet in one cycle, so the
  // path and the saved checkpoint build on the repaired state.
  wire [GM_PATH_W-1:0] gm_ghm_path_one;
  wire [HEAD_W-1:0] gm_ghm_head_one;
  wire [COUNT_W-1:0] gm_ghm_count_one;
  wire [HEAD_W-1:0] gm_ghm_save_head;
  wire [COUNT_W-1:0] gm_ghm_save_count;

  assign gm_ghm_path_next = {gm_ghm_path_one[GM_PATH_W-3:0], gm_ghm_path_bits_p0};

  // A block still in the register takes its checkpoint path from the live path, which keeps the
  // repair of that block out of a loop through the repaired path.
  wire [GM_PATH_W-1:0] gm_ghm_live_path;

  assign gm_ghm_live_path = {gm_ghm_path_q[GM_PATH_W-3:0], gm_ghm_path_bits_p0};

  // Checkpoints hold only head, count and path, in flops. The folds and newest bits of a
  // checkpoint are rebuilt from the buffer, whose bits before the checkpoint head are still
  // intact, so a repair completes in the redirect cycle.
  wire [HEAD_W-1:0] gm_ghm_ck_head;
  wire [COUNT_W-1:0] gm_ghm_ck_count;
  wire [GM_PATH_W-1:0] gm_ghm_ck_path;
  wire [HEAD_W-1:0] gm_ghm_ck_heads[0:FTQ_ENTRIES-1];
  wire [COUNT_W-1:0] gm_ghm_ck_counts[0:FTQ_ENTRIES-1];
  wire [GM_PATH_W-1:0] gm_ghm_ck_paths[0:FTQ_ENTRIES-1];

  genvar entry;
  generate
    for (entry = 0; entry < FTQ_ENTRIES; entry = entry + 1) begin : g_entry
      reg [HEAD_W-1:0] gm_ghm_ck_head_q;
      reg [COUNT_W-1:0] gm_ghm_ck_count_q;
      reg [GM_PATH_W-1:0] gm_ghm_ck_path_q;

      always @(posedge clk) begin
        if ((gm_ghm_adv || (gm_ghm_repair && gm_ghm_live)) && (gm_iag_ftq_idx_p0 == entry)) begin
          gm_ghm_ck_head_q  <= gm_ghm_save_head;
          gm_ghm_ck_count_q <= gm_ghm_save_count;
          gm_ghm_ck_path_q  <= (gm_ghm_repair && gm_ghm_live) ? gm_ghm_live_path : gm_ghm_path_next;
        end
      end

      assign gm_ghm_ck_heads[entry]  = gm_ghm_ck_head_q;
      assign gm_ghm_ck_counts[entry] = gm_ghm_ck_count_q;
      assign gm_ghm_ck_paths[entry]  = gm_ghm_ck_path_q;
    end
  endgenerate

  assign gm_ghm_ck_head  = gm_ghm_live ? gm_ghm_head_q : gm_ghm_ck_heads[gm_iag_rdr_ftq_idx];
  assign gm_ghm_ck_count = gm_ghm_live ? gm_ghm_count_q : gm_ghm_ck_counts[gm_iag_rdr_ftq_idx];
  assign gm_ghm_ck_path  = gm_ghm_live ? gm_ghm_live_path : gm_ghm_ck_paths[gm_iag_rdr_ftq_idx];

  wire [GM_FOLDS_W-1:0] gm_ghm_ck_fold;
  wire [OBS_W-1:0] gm_ghm_ck_obs;
  wire [3*GM_TAGE_TABLES-1:0] gm_ghm_ck_out_bits;

  gm_ghm_recover u_recover (
      .gm_ghm_buf     (gm_ghm_buf_q),
      .gm_ghm_head    (gm_ghm_ck_head),
      .gm_ghm_fold    (gm_ghm_ck_fold),
      .gm_ghm_newest  (gm_ghm_ck_obs),
      .gm_ghm_out_bits(gm_ghm_ck_out_bits)
  );

  // first insertion: the repaired block's corrected bits on its rebuilt checkpoint
  wire [GM_FOLDS_W-1:0] gm_ghm_fold_one;
  wire [OBS_W-1:0] gm_ghm_obs_one;
  wire [GM_GHIST_W-1:0] gm_ghm_buf_one;
  wire [HEAD_W-1:0] gm_ghm_head_one_fix;
  wire [GM_FOLDS_W-1:0] gm_ghm_fold_one_fix;
  wire [OBS_W-1:0] gm_ghm_obs_one_fix;
  wire [COUNT_W-1:0] gm_ghm_count_one_fix;
  wire [GM_GHIST_W-1:0] gm_ghm_buf_base;

  gm_ghm_insert #(
      .HEAD_W (HEAD_W),
      .OBS_W  (OBS_W),
      .COUNT_W(COUNT_W)
  ) u_ins_fix (
      .gm_ghm_buf       (gm_ghm_buf_q),
      .gm_ghm_head      (gm_ghm_ck_head),
      .gm_ghm_fold      (gm_ghm_ck_fold),
      .gm_ghm_obs       (gm_ghm_ck_obs),
      .gm_ghm_count     (gm_ghm_ck_count),
      .gm_ghm_out_bits  (gm_ghm_ck_out_bits),
      .gm_ghm_ins_cnt   (gm_ghm_fix_cnt),
      .gm_ghm_ins_bits  (gm_ghm_fix_bits),
      .gm_ghm_buf_next  (gm_ghm_buf_one),
      .gm_ghm_head_next (gm_ghm_head_one_fix),
      .gm_ghm_fold_next (gm_ghm_fold_one_fix),
      .gm_ghm_obs_next  (gm_ghm_obs_one_fix),
      .gm_ghm_count_next(gm_ghm_count_one_fix)
  );

  assign gm_ghm_head_one = gm_ghm_repair ? gm_ghm_head_one_fix : gm_ghm_head_q;
  assign gm_ghm_fold_one = gm_ghm_repair ? gm_ghm_fold_one_fix : gm_ghm_fold_q;
  assign gm_ghm_obs_one = gm_ghm_repair ? gm_ghm_obs_one_fix : gm_ghm_obs_q;
  assign gm_ghm_count_one = gm_ghm_repair ? gm_ghm_count_one_fix : gm_ghm_count_q;
  assign gm_ghm_path_one = gm_ghm_repair ? gm_ghm_ck_path : gm_ghm_path_q;
  assign gm_ghm_buf_base = gm_ghm_repair ? gm_ghm_buf_one : gm_ghm_buf_q;

  // a block still in the register saves the state before its own repair
  assign gm_ghm_save_head = (gm_ghm_repair && gm_ghm_live) ? gm_ghm_head_q : gm_ghm_head_one;
  assign gm_ghm_save_count = (gm_ghm_repair && gm_ghm_live) ? gm_ghm_count_q : gm_ghm_count_one;

  // bits leaving each window at the second insertion
  // The buffer is read at the head before the repair's own insertion, three words wide, and the
  // corrected count only picks the bits within that window. The count arrives late, because it
  // waits for the recorded bits of the redirected entry, so it is kept out of the buffer select.
  wire [HEAD_W-1:0] gm_ghm_base_head;
  wire [2:0] gm_ghm_base_step;
  wire [3*GM_TAGE_TABLES-1:0] gm_ghm_one_out_bits;

  assign gm_ghm_base_head = gm_ghm_repair ? gm_ghm_ck_head : gm_ghm_head_q;
  assign gm_ghm_base_step = {1'b0, gm_ghm_base_head[1:0]} +
      {1'b0, (gm_ghm_repair ? gm_ghm_fix_cnt : 2'd0)};

  genvar table_id;
  generate
    for (table_id = 0; table_id < GM_TAGE_TABLES; table_id = table_id + 1) begin : g_table
      localparam integer LENGTH = {22'd0, GM_HIST_LENGTHS[table_id*GM_HIST_LEN_W+:GM_HIST_LEN_W]};

      // oldest first
      if (LENGTH <= OBS_W) begin : g_out_obs
        assign gm_ghm_one_out_bits[3*table_id+:3] = {
          gm_ghm_obs_one[LENGTH-3], gm_ghm_obs_one[LENGTH-2], gm_ghm_obs_one[LENGTH-1]
        };
      end else begin : g_out_buf
        localparam [WORD_IDX_W-1:0] WORD_BACK = LENGTH[WORD_IDX_W+1:2];
        wire [WORD_IDX_W-1:0] gm_ghm_word;
        wire [WORD_IDX_W-1:0] gm_ghm_word_next;
        wire [WORD_IDX_W-1:0] gm_ghm_word_last;
        wire [  3*WORD_W-1:0] gm_ghm_window;

        // the bits this far back lie before every checkpoint head, so the buffer still holds them
        assign gm_ghm_word = gm_ghm_base_head[HEAD_W-1:2] - WORD_BACK;
        assign gm_ghm_word_next = gm_ghm_word + 1'b1;
        assign gm_ghm_word_last = gm_ghm_word + {{(WORD_IDX_W - 2) {1'b0}}, 2'd2};
        assign gm_ghm_window = {
          gm_ghm_buf_q[{gm_ghm_word_last, 2'b00}+:WORD_W],
          gm_ghm_buf_q[{gm_ghm_word_next, 2'b00}+:WORD_W],
          gm_ghm_buf_q[{gm_ghm_word, 2'b00}+:WORD_W]
        };
        assign gm_ghm_one_out_bits[3*table_id+:3] = gm_ghm_window[{1'b0, gm_ghm_base_step}+:3];
      end
    end
  endgenerate

  // second insertion: the bits of the block that advances
  wire [GM_GHIST_W-1:0] gm_ghm_buf_next;
  wire [HEAD_W-1:0] gm_ghm_head_next;
  wire [GM_FOLDS_W-1:0] gm_ghm_fold_next;
  wire [OBS_W-1:0] gm_ghm_obs_next;
  wire [COUNT_W-1:0] gm_ghm_count_next;

  gm_ghm_insert #(
      .HEAD_W (HEAD_W),
      .OBS_W  (OBS_W),
      .COUNT_W(COUNT_W)
  ) u_ins_adv (
      .gm_ghm_buf       (gm_ghm_buf_base),
      .gm_ghm_head      (gm_ghm_head_one),
      .gm_ghm_fold      (gm_ghm_fold_one),
      .gm_ghm_obs       (gm_ghm_obs_one),
      .gm_ghm_count     (gm_ghm_count_one),
      .gm_ghm_out_bits  (gm_ghm_one_out_bits),
      .gm_ghm_ins_cnt   (gm_ghm_adv ? gm_iag_hist_cnt_p0 : 2'd0),
      .gm_ghm_ins_bits  ({1'b0, gm_iag_hist_bits_p0}),
      .gm_ghm_buf_next  (gm_ghm_buf_next),
      .gm_ghm_head_next (gm_ghm_head_next),
      .gm_ghm_fold_next (gm_ghm_fold_next),
      .gm_ghm_obs_next  (gm_ghm_obs_next),
      .gm_ghm_count_next(gm_ghm_count_next)
  );

  // state update
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_ghm_buf_q   <= {GM_GHIST_W{1'b0}};
      gm_ghm_head_q  <= {HEAD_W{1'b0}};
      gm_ghm_fold_q  <= {GM_FOLDS_W{1'b0}};
      gm_ghm_path_q  <= {GM_PATH_W{1'b0}};
      gm_ghm_obs_q   <= {OBS_W{1'b0}};
      gm_ghm_count_q <= {COUNT_W{1'b0}};
    end else if (gm_ghm_clear) begin
      gm_ghm_buf_q   <= {GM_GHIST_W{1'b0}};
      gm_ghm_head_q  <= {HEAD_W{1'b0}};
      gm_ghm_fold_q  <= {GM_FOLDS_W{1'b0}};
      gm_ghm_path_q  <= {GM_PATH_W{1'b0}};
      gm_ghm_obs_q   <= {OBS_W{1'b0}};
      gm_ghm_count_q <= {COUNT_W{1'b0}};
    end else if (gm_ghm_repair || gm_ghm_adv) begin
      gm_ghm_buf_q   <= gm_ghm_buf_next;
      gm_ghm_head_q  <= gm_ghm_head_next;
      gm_ghm_fold_q  <= gm_ghm_fold_next;
      gm_ghm_path_q  <= gm_ghm_adv ? gm_ghm_path_next : gm_ghm_path_one;
      gm_ghm_obs_q   <= gm_ghm_obs_next;
      gm_ghm_count_q <= gm_ghm_count_next;
    end
  end

  // history as the last repair left it, before the bits of the block that advanced with it
  // The corrected block's successor may advance at the repair edge, so the live history is no
  // longer the repaired one in the cycles after it. Testbenches read this copy.
  reg [  OBS_W-1:0] gm_ghm_fix_obs_q;
  reg [COUNT_W-1:0] gm_ghm_fix_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_ghm_fix_obs_q   <= {OBS_W{1'b0}};
      gm_ghm_fix_count_q <= {COUNT_W{1'b0}};
    end else if (gm_ghm_clear) begin
      gm_ghm_fix_obs_q   <= {OBS_W{1'b0}};
      gm_ghm_fix_count_q <= {COUNT_W{1'b0}};
    end else if (gm_ghm_repair) begin
      gm_ghm_fix_obs_q   <= gm_ghm_obs_one;
      gm_ghm_fix_count_q <= gm_ghm_count_one;
    end
  end

  assign gm_ghm_obs_fix_hist  = gm_ghm_fix_obs_q;
  assign gm_ghm_obs_fix_count = gm_ghm_fix_count_q;

  // per-entry recorded bits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_ghm_rec_cnt_q  <= {(2 * FTQ_ENTRIES) {1'b0}};
      gm_ghm_rec_bits_q <= {(2 * FTQ_ENTRIES) {1'b0}};
    end else begin
      if (gm_ghm_adv) begin
        gm_ghm_rec_cnt_q[2*gm_iag_ftq_idx_p0+:2]  <= gm_iag_hist_cnt_p0;
        gm_ghm_rec_bits_q[2*gm_iag_ftq_idx_p0+:2] <= gm_iag_hist_bits_p0;
      end
      if (gm_ghm_repair) begin
        gm_ghm_rec_cnt_q[2*gm_iag_rdr_ftq_idx+:2]  <= gm_ghm_new_cnt;
        gm_ghm_rec_bits_q[2*gm_iag_rdr_ftq_idx+:2] <= gm_ghm_fix_bits[1:0];
      end
    end
  end

  // The tables index the corrected block's successor from the repaired state. A redirect of the
  // block still in the register advances the tables past that block instead, so they index from
  // the state before it, as in any other advance. The tables never advance past a fault block.
  wire gm_ghm_catch_up;

  assign gm_ghm_catch_up = gm_ghm_repair && gm_ghm_live && gm_iag_valid_p0;
  assign gm_ghm_fold = gm_ghm_catch_up ? gm_ghm_fold_q : gm_ghm_fold_one;
  assign gm_ghm_path = gm_ghm_catch_up ? gm_ghm_path_q : gm_ghm_path_one;
  assign gm_ghm_obs_hist = gm_ghm_obs_q;
  assign gm_ghm_obs_count = gm_ghm_count_q;

endmodule
