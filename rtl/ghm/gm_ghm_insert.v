module gm_ghm_insert (
    gm_ghm_buf,
    gm_ghm_head,
    gm_ghm_fold,
    gm_ghm_obs,
    gm_ghm_count,
    gm_ghm_out_bits,
    gm_ghm_ins_cnt,
    gm_ghm_ins_bits,
    gm_ghm_buf_next,
    gm_ghm_head_next,
    gm_ghm_fold_next,
    gm_ghm_obs_next,
    gm_ghm_count_next
);

  `include "gm_defs.vh"

  parameter integer HEAD_W = 10;
  parameter integer OBS_W = 64;
  parameter integer COUNT_W = 32;

  input [GM_GHIST_W-1:0] gm_ghm_buf;
  input [HEAD_W-1:0] gm_ghm_head;
  input [GM_FOLDS_W-1:0] gm_ghm_fold;
  input [OBS_W-1:0] gm_ghm_obs;
  input [COUNT_W-1:0] gm_ghm_count;
  input [3*GM_TAGE_TABLES-1:0] gm_ghm_out_bits;
  input [1:0] gm_ghm_ins_cnt;
  input [2:0] gm_ghm_ins_bits;
  output [GM_GHIST_W-1:0] gm_ghm_buf_next;
  output [HEAD_W-1:0] gm_ghm_head_next;
  output [GM_FOLDS_W-1:0] gm_ghm_fold_next;
  output reg [OBS_W-1:0] gm_ghm_obs_next;
  output [COUNT_W-1:0] gm_ghm_count_next;

  // folded histories
  genvar table_id;
  generate
    for (table_id = 0; table_id < GM_TAGE_TABLES; table_id = table_id + 1) begin : g_table
      localparam integer LENGTH = {22'd0, GM_HIST_LENGTHS[table_id*GM_HIST_LEN_W+:GM_HIST_LEN_W]};
      localparam integer FOLD_LSB = table_id * GM_FOLD_W;

      gm_ghm_fold #(
          .LENGTH(LENGTH),
          .WIDTH (GM_FOLD_IDX_W)
      ) u_fold_idx (
          .gm_ghm_fold_base(gm_ghm_fold[FOLD_LSB+:GM_FOLD_IDX_W]),
          .gm_ghm_ins_cnt  (gm_ghm_ins_cnt),
          .gm_ghm_ins_bits (gm_ghm_ins_bits),
          .gm_ghm_out_bits (gm_ghm_out_bits[3*table_id+:3]),
          .gm_ghm_fold_next(gm_ghm_fold_next[FOLD_LSB+:GM_FOLD_IDX_W])
      );

      gm_ghm_fold #(
          .LENGTH(LENGTH),
          .WIDTH (GM_FOLD_TAG1_W)
      ) u_fold_tag1 (
          .gm_ghm_fold_base(gm_ghm_fold[FOLD_LSB+GM_FOLD_IDX_W+:GM_FOLD_TAG1_W]),
          .gm_ghm_ins_cnt  (gm_ghm_ins_cnt),
          .gm_ghm_ins_bits (gm_ghm_ins_bits),
          .gm_ghm_out_bits (gm_ghm_out_bits[3*table_id+:3]),
          .gm_ghm_fold_next(gm_ghm_fold_next[FOLD_LSB+GM_FOLD_IDX_W+:GM_FOLD_TAG1_W])
      );

      gm_ghm_fold #(
          .LENGTH(LENGTH),
          .WIDTH (GM_FOLD_TAG2_W)
      ) u_fold_tag2 (
          .gm_ghm_fold_base(gm_ghm_fold[FOLD_LSB+GM_FOLD_IDX_W+GM_FOLD_TAG1_W+:GM_FOLD_TAG2_W]),
          .gm_ghm_ins_cnt(gm_ghm_ins_cnt),
          .gm_ghm_ins_bits(gm_ghm_ins_bits),
          .gm_ghm_out_bits(gm_ghm_out_bits[3*table_id+:3]),
          .gm_ghm_fold_next(gm_ghm_fold_next[FOLD_LSB+GM_FOLD_IDX_W+GM_FOLD_TAG1_W+:GM_FOLD_TAG2_W])
      );
    end
  endgenerate

  // buffer writes at head, head+1, head+2
  wire [GM_GHIST_W-1:0] gm_ghm_at_head;
  wire [GM_GHIST_W-1:0] gm_ghm_wr0;
  wire [GM_GHIST_W-1:0] gm_ghm_wr1;
  wire [GM_GHIST_W-1:0] gm_ghm_wr2;

  assign gm_ghm_at_head = {{(GM_GHIST_W - 1) {1'b0}}, 1'b1} << gm_ghm_head;
  assign gm_ghm_wr0 = gm_ghm_at_head & {GM_GHIST_W{gm_ghm_ins_cnt != 2'd0}};
  assign gm_ghm_wr1 = {gm_ghm_at_head[GM_GHIST_W-2:0], gm_ghm_at_head[GM_GHIST_W-1]} &
      {GM_GHIST_W{gm_ghm_ins_cnt[1]}};
  assign gm_ghm_wr2 = {gm_ghm_at_head[GM_GHIST_W-3:0], gm_ghm_at_head[GM_GHIST_W-1:GM_GHIST_W-2]} &
      {GM_GHIST_W{gm_ghm_ins_cnt == 2'd3}};
  assign gm_ghm_buf_next = (gm_ghm_buf & ~(gm_ghm_wr0 | gm_ghm_wr1 | gm_ghm_wr2)) |
      (gm_ghm_wr0 & {GM_GHIST_W{gm_ghm_ins_bits[0]}}) |
      (gm_ghm_wr1 & {GM_GHIST_W{gm_ghm_ins_bits[1]}}) |
      (gm_ghm_wr2 & {GM_GHIST_W{gm_ghm_ins_bits[2]}});

  // head, newest bits and count
  wire [COUNT_W:0] gm_ghm_count_sum;

  always @(*) begin
    case (gm_ghm_ins_cnt)
      2'd0: gm_ghm_obs_next = gm_ghm_obs;
      2'd1: gm_ghm_obs_next = {gm_ghm_obs[OBS_W-2:0], gm_ghm_ins_bits[0]};
      2'd2: gm_ghm_obs_next = {gm_ghm_obs[OBS_W-3:0], gm_ghm_ins_bits[0], gm_ghm_ins_bits[1]};
      default:
      gm_ghm_obs_next = {
        gm_ghm_obs[OBS_W-4:0], gm_ghm_ins_bits[0], gm_ghm_ins_bits[1], gm_ghm_ins_bits[2]
      };
    endcase
  end

  assign gm_ghm_head_next = gm_ghm_head + {{(HEAD_W - 2) {1'b0}}, gm_ghm_ins_cnt};
  assign gm_ghm_count_sum = {1'b0, gm_ghm_count} + {{(COUNT_W - 1) {1'b0}}, gm_ghm_ins_cnt};
  assign gm_ghm_count_next = gm_ghm_count_sum[COUNT_W] ? {COUNT_W{1'b1}} :
      gm_ghm_count_sum[COUNT_W-1:0];

endmodule
