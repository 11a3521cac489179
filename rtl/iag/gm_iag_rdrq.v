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
    gm_ftq_res_pc,
    gm_ifu_ser_valid,
    gm_ifu_ser_ftq_idx,
    gm_ifu_ser_offset,
    gm_ifu_ser_pc,
    gm_cfg_ser_warm,
    gm_cfg_mode,
    gm_cfg_priv,
    gm_align_mf_valid,
    gm_align_mf_ftq_idx,
    gm_align_mf_offset,
    gm_align_mf_dinfo,
    gm_align_mf_target0,
    gm_align_mf_target1,
    gm_ifu_dec_valid,
    gm_ifu_dec_ready,
    gm_iag_win_valid,
    gm_iag_win_kind,
    gm_iag_win_idx,
    gm_iag_port_req,
    gm_iag_win_slot,
    gm_iag_win_taken,
    gm_iag_win_quick,
    gm_iag_win_end,
    gm_iag_win_serial,
    gm_iag_win_offset,
    gm_iag_win_pc,
    gm_iag_win_after,
    gm_iag_win_pick,
    gm_iag_mf_idx,
    gm_iag_req_valid_q,
    gm_iag_req_kind_q,
    gm_iag_req_idx_q,
    gm_iag_req_offset_q,
    gm_iag_req_slot_q,
    gm_iag_req_taken_q,
    gm_iag_req_rest_q,
    gm_iag_req_rest_offset_q,
    gm_iag_req_target_q,
    gm_iag_req_dinfo_q,
    gm_iag_req_target0_q,
    gm_iag_req_target1_q,
    gm_iag_fast_q,
    gm_iag_fast_entry_q,
    gm_iag_fast_pc_q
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
  input [2*GM_VA_W-1:0] gm_ftq_res_pc;
  input gm_ifu_ser_valid;
  input [FTQ_IDX_W-1:0] gm_ifu_ser_ftq_idx;
  input [GM_HW_OFF_W-1:0] gm_ifu_ser_offset;
  input [GM_XLEN-1:0] gm_ifu_ser_pc;
  input gm_cfg_ser_warm;
  input [GM_MODE_W-1:0] gm_cfg_mode;
  input [GM_PRIV_W-1:0] gm_cfg_priv;
  input gm_align_mf_valid;
  input [FTQ_IDX_W-1:0] gm_align_mf_ftq_idx;
  input [GM_HW_OFF_W-1:0] gm_align_mf_offset;
  input [GM_DINFO_W-1:0] gm_align_mf_dinfo;
  input [GM_VA_W-1:0] gm_align_mf_target0;
  input [GM_VA_W-1:0] gm_align_mf_target1;
  input gm_ifu_dec_valid;
  input gm_ifu_dec_ready;
  output gm_iag_win_valid;
  output [GM_RDR_W-1:0] gm_iag_win_kind;
  output [FTQ_IDX_W-1:0] gm_iag_win_idx;
  output gm_iag_port_req;
  output gm_iag_win_slot;
  output gm_iag_win_taken;
  output gm_iag_win_quick;
  output gm_iag_win_end;
  output gm_iag_win_serial;
  output [GM_HW_OFF_W-1:0] gm_iag_win_offset;
  output [GM_VA_W-1:0] gm_iag_win_pc;
  output [GM_VA_W-1:0] gm_iag_win_after;
  output [3:0] gm_iag_win_pick;
  output [FTQ_IDX_W-1:0] gm_iag_mf_idx;
  output reg gm_iag_req_valid_q;
  output reg [GM_RDR_W-1:0] gm_iag_req_kind_q;
  output reg [FTQ_IDX_W-1:0] gm_iag_req_idx_q;
  output reg [GM_HW_OFF_W-1:0] gm_iag_req_offset_q;
  output reg gm_iag_req_slot_q;
  output reg gm_iag_req_taken_q;
  output reg gm_iag_req_rest_q;
  output reg [GM_HW_OFF_W-1:0] gm_iag_req_rest_offset_q;
  output reg [GM_XLEN-1:0] gm_iag_req_target_q;
  output reg [GM_DINFO_W-1:0] gm_iag_req_dinfo_q;
  output reg [GM_VA_W-1:0] gm_iag_req_target0_q;
  output reg [GM_VA_W-1:0] gm_iag_req_target1_q;
  output reg gm_iag_fast_q;
  output reg gm_iag_fast_entry_q;
  output reg [GM_VA_W-1:0] gm_iag_fast_pc_q;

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

  `include "gm_iag_func.vh"

  // pending misfetch
  // The check stage raises a misfetch for one cycle. It is registered first, because the squash
  // it causes reaches the check stage in the cycle it is arbitrated.
  reg gm_iag_mf_q;
  reg [FTQ_IDX_W-1:0] gm_iag_mf_idx_q;
  reg [GM_HW_OFF_W-1:0] gm_iag_mf_off_q;
  reg [GM_DINFO_W-1:0] gm_iag_mf_dinfo_q;
  reg [GM_VA_W-1:0] gm_iag_mf_target0_q;
  reg [GM_VA_W-1:0] gm_iag_mf_target1_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_iag_mf_q <= 1'b0;
      gm_iag_mf_idx_q <= {FTQ_IDX_W{1'b0}};
      gm_iag_mf_off_q <= {GM_HW_OFF_W{1'b0}};
    end else begin
      gm_iag_mf_q <= gm_align_mf_valid;
      if (gm_align_mf_valid) begin
        gm_iag_mf_idx_q <= gm_align_mf_ftq_idx;
        gm_iag_mf_off_q <= gm_align_mf_offset;
      end
    end
  end

  always @(posedge clk) begin
    if (gm_align_mf_valid) begin
      gm_iag_mf_dinfo_q   <= gm_align_mf_dinfo;
      gm_iag_mf_target0_q <= gm_align_mf_target0;
      gm_iag_mf_target1_q <= gm_align_mf_target1;
    end
  end

  // guard
  // The redirect applied in this cycle, and after it its point until the new epoch delivers,
  // drops every resolve or serializing request strictly behind it, because such a request names
  // an instruction of the squashed path whose entry index the new path may already reuse. A
  // misfetch is checked only against the redirect applied in its cycle, because it is raised
  // before delivery and only for a block of the current epoch.
  // The held point is the oldest applied since the decode port last took an instruction, so a
  // misfetch of a younger block never lets squashed requests between the two points through. A
  // take in the cycle a redirect is applied ends the held point, and the new one replaces it.
  // Both points are compared with each request side by side.
  // A point whose entry the head has passed is older than every entry in use, and its index no
  // longer orders against the head. It is flagged when the head moves over it and then drops
  // every request. The flags come from registers only, so they stay off the port paths.
  reg gm_iag_guard_q;
  reg [FTQ_IDX_W-1:0] gm_iag_guard_idx_q;
  reg [GM_HW_OFF_W-1:0] gm_iag_guard_off_q;
  reg gm_iag_guard_past_q;
  reg [FTQ_IDX_W-1:0] gm_iag_head_prev_q;
  wire [FTQ_IDX_W-1:0] gm_iag_head_step;
  wire [FTQ_IDX_W-1:0] gm_iag_guard_prev_age;
  wire [FTQ_IDX_W-1:0] gm_iag_req_prev_age;
  wire gm_iag_guard_past;
  wire gm_iag_req_past;
  wire gm_iag_guard_keep;

  // entries the head moved over at the last edge
  assign gm_iag_head_step = gm_ftq_head_idx - gm_iag_head_prev_q;
  assign gm_iag_guard_prev_age = gm_iag_guard_idx_q - gm_iag_head_prev_q;
  assign gm_iag_req_prev_age = gm_iag_req_idx_q - gm_iag_head_prev_q;
  assign gm_iag_guard_past = gm_iag_guard_past_q || (gm_iag_guard_prev_age < gm_iag_head_step);
  assign gm_iag_req_past = gm_iag_req_prev_age < gm_iag_head_step;

  assign gm_iag_guard_keep = gm_iag_guard_q && !(gm_ifu_dec_valid && gm_ifu_dec_ready) &&
      (gm_iag_guard_past || older(
      gm_iag_guard_idx_q, gm_iag_guard_off_q, gm_iag_req_idx_q, gm_iag_req_offset_q, gm_ftq_head_idx
  ));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_iag_head_prev_q <= {FTQ_IDX_W{1'b0}};
    end else begin
      gm_iag_head_prev_q <= gm_ftq_head_idx;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_iag_guard_q <= 1'b0;
      gm_iag_guard_past_q <= 1'b0;
      gm_iag_guard_idx_q <= {FTQ_IDX_W{1'b0}};
      gm_iag_guard_off_q <= {GM_HW_OFF_W{1'b0}};
    end else if (gm_iag_req_valid_q) begin
      gm_iag_guard_q <= 1'b1;
      if (gm_iag_guard_keep) begin
        gm_iag_guard_past_q <= gm_iag_guard_past;
      end else begin
        gm_iag_guard_past_q <= gm_iag_req_past;
        gm_iag_guard_idx_q  <= gm_iag_req_idx_q;
        gm_iag_guard_off_q  <= gm_iag_req_offset_q;
      end
    end else if (gm_ifu_dec_valid && gm_ifu_dec_ready) begin
      gm_iag_guard_q <= 1'b0;
      gm_iag_guard_past_q <= 1'b0;
    end else begin
      gm_iag_guard_past_q <= gm_iag_guard_q && gm_iag_guard_past;
    end
  end

  // lanes
  wire [FTQ_IDX_W-1:0] gm_iag_lane_idx[0:1];
  wire [GM_HW_OFF_W-1:0] gm_iag_lane_off[0:1];
  wire [GM_RES_W-1:0] gm_iag_lane_kind[0:1];
  wire [GM_VA_W-1:0] gm_iag_lane_start[0:1];
  wire [5:0] gm_iag_lane_sum[0:1];
  wire [GM_VA_W-1:0] gm_iag_lane_after[0:1];
  wire [1:0] gm_iag_lane_rest;
  wire [1:0] gm_iag_lane_end;
  wire [1:0] gm_iag_lane_raw;
  wire [1:0] gm_iag_lane_req;

  genvar l;
  generate
    for (l = 0; l < 2; l = l + 1) begin : g_lane
      assign gm_iag_lane_idx[l] = gm_ifu_res_ftq_idx[l*FTQ_IDX_W+:FTQ_IDX_W];
      assign gm_iag_lane_off[l] = gm_ifu_res_offset[l*GM_HW_OFF_W+:GM_HW_OFF_W];
      assign gm_iag_lane_kind[l] = gm_ifu_res_kind[l*GM_RES_W+:GM_RES_W];
      assign gm_iag_lane_raw[l] = gm_ifu_res_valid[l] &&
          ((gm_iag_lane_kind[l] == GM_RES_MISPREDICT) || (gm_iag_lane_kind[l] == GM_RES_REFETCH));
      assign gm_iag_lane_req[l] = gm_iag_lane_raw[l] && !(gm_iag_guard_q && (gm_iag_guard_past || older(
          gm_iag_guard_idx_q,
          gm_iag_guard_off_q,
          gm_iag_lane_idx[l],
          gm_iag_lane_off[l],
          gm_ftq_head_idx
      ))) && !(gm_iag_req_valid_q && (gm_iag_req_past || older(
          gm_iag_req_idx_q,
          gm_iag_req_offset_q,
          gm_iag_lane_idx[l],
          gm_iag_lane_off[l],
          gm_ftq_head_idx
      )));

      // address after the instruction, and whether it is still inside the block
      assign gm_iag_lane_start[l] = gm_ftq_res_pc[l*GM_VA_W+:GM_VA_W];
      assign gm_iag_lane_sum[l] = {1'b0, gm_iag_lane_start[l][5:1]} +
          {2'b00, gm_iag_lane_off[l]} + 6'd1;
      assign gm_iag_lane_after[l] = {
        gm_iag_lane_sum[l][5] ? gm_iag_lane_start[l][GM_VA_W-1:6] + 1'b1 :
            gm_iag_lane_start[l][GM_VA_W-1:6],
        gm_iag_lane_sum[l][4:0],
        1'b0
      };
      assign gm_iag_lane_rest[l] = !gm_ifu_res_slot[l] && !gm_iag_lane_sum[l][5] &&
          (gm_iag_lane_off[l] != {GM_HW_OFF_W{1'b1}});
      // the carry of the line number leaves Bare or machine mode's 56 bits
      assign gm_iag_lane_end[l] = gm_iag_lane_sum[l][5] && (&gm_iag_lane_start[l][GM_VA_W-1:6]) &&
          ((gm_cfg_priv == GM_PRIV_M) || (gm_cfg_mode == GM_MODE_BARE));
    end
  endgenerate

  // pairwise ages
  // Every pair of candidates is compared at once, and no comparison waits for the outcome of
  // another.
  wire gm_iag_l1_l0;
  wire gm_iag_mf_l0;
  wire gm_iag_mf_l1;
  wire gm_iag_l0_ser;
  wire gm_iag_l1_ser;
  wire gm_iag_mf_ser;

  assign gm_iag_l1_l0 = older(
      gm_iag_lane_idx[1],
      gm_iag_lane_off[1],
      gm_iag_lane_idx[0],
      gm_iag_lane_off[0],
      gm_ftq_head_idx
  );
  assign gm_iag_mf_l0 = older(
      gm_iag_mf_idx_q, gm_iag_mf_off_q, gm_iag_lane_idx[0], gm_iag_lane_off[0], gm_ftq_head_idx
  );
  assign gm_iag_mf_l1 = older(
      gm_iag_mf_idx_q, gm_iag_mf_off_q, gm_iag_lane_idx[1], gm_iag_lane_off[1], gm_ftq_head_idx
  );
  assign gm_iag_l0_ser = older(
      gm_iag_lane_idx[0], gm_iag_lane_off[0], gm_ifu_ser_ftq_idx, gm_ifu_ser_offset, gm_ftq_head_idx
  );
  assign gm_iag_l1_ser = older(
      gm_iag_lane_idx[1], gm_iag_lane_off[1], gm_ifu_ser_ftq_idx, gm_ifu_ser_offset, gm_ftq_head_idx
  );
  assign gm_iag_mf_ser = older(
      gm_iag_mf_idx_q, gm_iag_mf_off_q, gm_ifu_ser_ftq_idx, gm_ifu_ser_offset, gm_ftq_head_idx
  );

  // the pending misfetch names the first halfword of its block
  wire gm_iag_mf_req;

  assign gm_iag_mf_req = gm_iag_mf_q && (!gm_iag_req_valid_q || !gm_iag_req_past && older(
      gm_iag_mf_idx_q, gm_iag_mf_off_q, gm_iag_req_idx_q, gm_iag_req_offset_q, gm_ftq_head_idx
  ));

  wire gm_iag_ser_req;

  assign gm_iag_ser_req = gm_ifu_ser_valid && !(gm_iag_guard_q && (gm_iag_guard_past || older(
      gm_iag_guard_idx_q, gm_iag_guard_off_q, gm_ifu_ser_ftq_idx, gm_ifu_ser_offset, gm_ftq_head_idx
  ))) && !(gm_iag_req_valid_q && (gm_iag_req_past || older(
      gm_iag_req_idx_q, gm_iag_req_offset_q, gm_ifu_ser_ftq_idx, gm_ifu_ser_offset, gm_ftq_head_idx
  )));

  // winner
  // Lane 0 wins a tie between the lanes. The misfetch must be strictly older than both lanes,
  // and the serializing commit wins unless another request is strictly older.
  wire gm_iag_lane1_wins;
  wire gm_iag_lane_any;
  wire gm_iag_lane;
  wire gm_iag_mf_wins;
  wire gm_iag_ser_wins;
  wire gm_iag_mf_sel;
  wire gm_iag_lane0_sel;
  wire gm_iag_lane1_sel;

  assign gm_iag_lane1_wins = gm_iag_lane_req[1] && (!gm_iag_lane_req[0] || gm_iag_l1_l0);
  assign gm_iag_lane_any = |gm_iag_lane_req;
  assign gm_iag_lane = gm_iag_lane1_wins;
  assign gm_iag_mf_wins = gm_iag_mf_req && (!gm_iag_lane_req[0] || gm_iag_mf_l0) &&
      (!gm_iag_lane_req[1] || gm_iag_mf_l1);
  assign gm_iag_ser_wins = gm_iag_ser_req && !(gm_iag_lane_req[0] && gm_iag_l0_ser) &&
      !(gm_iag_lane_req[1] && gm_iag_l1_ser) && !(gm_iag_mf_req && gm_iag_mf_ser);
  assign gm_iag_mf_sel = !gm_iag_ser_wins && gm_iag_mf_wins;
  assign gm_iag_lane1_sel = !gm_iag_ser_wins && !gm_iag_mf_wins && gm_iag_lane1_wins;
  assign gm_iag_lane0_sel = !gm_iag_ser_wins && !gm_iag_mf_wins && !gm_iag_lane1_wins;

  wire gm_iag_any;
  wire [FTQ_IDX_W-1:0] gm_iag_any_idx;
  wire [GM_HW_OFF_W-1:0] gm_iag_any_off;
  wire [GM_RDR_W-1:0] gm_iag_any_kind;

  assign gm_iag_any = gm_iag_lane_any || gm_iag_mf_req || gm_iag_ser_req;
  assign gm_iag_any_idx = ({FTQ_IDX_W{gm_iag_ser_wins}} & gm_ifu_ser_ftq_idx) |
      ({FTQ_IDX_W{gm_iag_mf_sel}} & gm_iag_mf_idx_q) |
      ({FTQ_IDX_W{gm_iag_lane1_sel}} & gm_iag_lane_idx[1]) |
      ({FTQ_IDX_W{gm_iag_lane0_sel}} & gm_iag_lane_idx[0]);
  assign gm_iag_any_off = ({GM_HW_OFF_W{gm_iag_ser_wins}} & gm_ifu_ser_offset) |
      ({GM_HW_OFF_W{gm_iag_mf_sel}} & gm_iag_mf_off_q) |
      ({GM_HW_OFF_W{gm_iag_lane1_sel}} & gm_iag_lane_off[1]) |
      ({GM_HW_OFF_W{gm_iag_lane0_sel}} & gm_iag_lane_off[0]);
  assign gm_iag_any_kind = gm_iag_ser_wins ? GM_RDR_SERIAL : gm_iag_mf_wins ? GM_RDR_MISFETCH :
      (gm_iag_lane_kind[gm_iag_lane] == GM_RES_REFETCH) ? GM_RDR_REFETCH : GM_RDR_MISPRED;

  assign gm_iag_win_valid = gm_iag_any;
  assign gm_iag_win_kind = gm_iag_any_kind;
  assign gm_iag_win_idx = gm_iag_any_idx;

  // any request on the ports holds the prediction side, so the tables keep the state of a row
  // that has not been written yet
  assign gm_iag_port_req = (|gm_iag_lane_raw) || gm_iag_mf_q || gm_ifu_ser_valid;

  // restart fetch in the next cycle
  // A mispredict or warm serializing commit is fetched from its own registered address, and the
  // rest of a block or a refetch from the entry itself. A misfetch waits for the repeated
  // selection.
  wire gm_iag_lane_taken;
  wire gm_iag_lane_rest_win;
  wire [GM_XLEN-1:0] gm_iag_lane_target;
  wire gm_iag_fast;
  wire gm_iag_fast_entry;
  wire [GM_VA_W-1:0] gm_iag_fast_pc;

  assign gm_iag_lane_taken = gm_ifu_res_taken[gm_iag_lane];
  assign gm_iag_lane_rest_win = !gm_iag_lane_taken && gm_iag_lane_rest[gm_iag_lane];
  assign gm_iag_lane_target = gm_ifu_res_target[gm_iag_lane*GM_XLEN+:GM_XLEN];

  assign gm_iag_fast_entry = (gm_iag_any_kind == GM_RDR_REFETCH) ||
      ((gm_iag_any_kind == GM_RDR_MISPRED) && gm_iag_lane_rest_win);
  // The instruction after a not-taken resolve can lie past the end of the space. Its carry detect
  // is kept off the early restart, which loads the block and checks it in the repair cycle, and
  // only keeps it from the fast fetch.
  wire gm_iag_fast_known;

  assign gm_iag_fast_known = gm_iag_fast_entry ||
      ((gm_iag_any_kind == GM_RDR_MISPRED) && (!gm_iag_lane_taken ||
      canonical(
      gm_iag_lane_target[GM_XLEN-1:38], gm_cfg_mode, gm_cfg_priv
  ))) || ((gm_iag_any_kind == GM_RDR_SERIAL) && gm_cfg_ser_warm && canonical(
      gm_ifu_ser_pc[GM_XLEN-1:38], gm_cfg_mode, gm_cfg_priv
  ));
  assign gm_iag_win_end = (gm_iag_any_kind == GM_RDR_MISPRED) && !gm_iag_lane_taken &&
      gm_iag_lane_end[gm_iag_lane];
  assign gm_iag_fast = gm_iag_fast_known && !gm_iag_win_end;
  // each lane's address is ready before the winner is known
  wire [GM_VA_W-1:0] gm_iag_lane_fast_pc[0:1];

  assign gm_iag_lane_fast_pc[0] = gm_ifu_res_taken[0] ? gm_ifu_res_target[GM_VA_W-1:0] :
      gm_iag_lane_after[0];
  assign gm_iag_lane_fast_pc[1] = gm_ifu_res_taken[1] ?
      gm_ifu_res_target[GM_XLEN+:GM_VA_W] : gm_iag_lane_after[1];
  assign gm_iag_fast_pc = ({GM_VA_W{gm_iag_ser_wins}} & gm_ifu_ser_pc[GM_VA_W-1:0]) |
      ({GM_VA_W{!gm_iag_ser_wins && gm_iag_lane1_wins}} & gm_iag_lane_fast_pc[1]) |
      ({GM_VA_W{!gm_iag_ser_wins && !gm_iag_lane1_wins}} & gm_iag_lane_fast_pc[0]);

  // A mispredict that leaves no rest of its block, or a serializing commit that changes nothing,
  // has its corrected block's address in this cycle, so that block can enter final selection at
  // the next edge.
  assign gm_iag_win_slot = gm_ifu_res_slot[gm_iag_lane];
  assign gm_iag_win_taken = gm_iag_lane_taken;
  assign gm_iag_win_serial = gm_iag_ser_wins;
  assign gm_iag_win_offset = gm_iag_any_off;
  assign gm_iag_win_quick = gm_iag_any && !gm_iag_fast_entry && gm_iag_fast_known &&
      ((gm_iag_any_kind == GM_RDR_MISPRED) || (gm_iag_any_kind == GM_RDR_SERIAL));
  assign gm_iag_win_pc = gm_iag_fast_pc;
  assign gm_iag_win_after = gm_iag_lane_after[gm_iag_lane];

  assign gm_iag_mf_idx = gm_iag_mf_idx_q;

  // one-hot winner {serializing commit, misfetch, lane 1, lane 0}, for selects that are made
  // per candidate ahead of the arbitration
  assign gm_iag_win_pick = {gm_iag_ser_wins, gm_iag_mf_sel, gm_iag_lane1_sel, gm_iag_lane0_sel};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_iag_req_valid_q <= 1'b0;
      gm_iag_req_kind_q <= GM_RDR_MISPRED;
      gm_iag_req_idx_q <= {FTQ_IDX_W{1'b0}};
      gm_iag_req_offset_q <= {GM_HW_OFF_W{1'b0}};
      gm_iag_req_slot_q <= 1'b0;
      gm_iag_req_taken_q <= 1'b0;
      gm_iag_req_rest_q <= 1'b0;
      gm_iag_fast_q <= 1'b0;
      gm_iag_fast_entry_q <= 1'b0;
    end else begin
      gm_iag_req_valid_q <= gm_iag_any;
      gm_iag_fast_q <= gm_iag_any && gm_iag_fast;
      if (gm_iag_any) begin
        gm_iag_req_idx_q <= gm_iag_any_idx;
        gm_iag_req_offset_q <= gm_iag_any_off;
        gm_iag_req_kind_q <= gm_iag_any_kind;
        gm_iag_fast_entry_q <= gm_iag_fast_entry;
        gm_iag_req_slot_q <= !gm_iag_ser_wins && !gm_iag_mf_wins && gm_ifu_res_slot[gm_iag_lane];
        gm_iag_req_taken_q <= !gm_iag_ser_wins && !gm_iag_mf_wins && gm_iag_lane_taken;
        gm_iag_req_rest_q <= !gm_iag_ser_wins && !gm_iag_mf_wins && gm_iag_lane_rest_win;
      end
    end
  end

  // request data
  always @(posedge clk) begin
    if (gm_iag_any) begin
      gm_iag_req_target_q      <= gm_iag_lane_target;
      gm_iag_req_dinfo_q       <= gm_iag_mf_dinfo_q;
      gm_iag_req_target0_q     <= gm_iag_mf_target0_q;
      gm_iag_req_target1_q     <= gm_iag_mf_target1_q;
      gm_iag_fast_pc_q         <= gm_iag_fast_pc;
      gm_iag_req_rest_offset_q <= gm_iag_any_off + 1'b1;
    end
  end

endmodule
