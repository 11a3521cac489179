module gm_iag_sel (
    gm_iag_pc_q,
    gm_iag_own,
    gm_iag_src_valid,
    gm_iag_src_dinfo,
    gm_iag_way_q,
    gm_iag_en_cond,
    gm_iag_en_btb,
    gm_iag_en_ras,
    gm_iag_en_ijp,
    gm_btb_way0_p0,
    gm_btb_way1_p0,
    gm_btb_hit_p0,
    gm_cbp_taken_p0,
    gm_ras_valid_p0,
    gm_ras_top_p0,
    gm_ijp_valid_p0,
    gm_ijp_target_p0,
    gm_lp_way_ovr_p0,
    gm_lp_way_dir_p0,
    gm_lp_way_meta_p0,
    gm_iag_lp_fresh_q,
    gm_iag_lp_ovr_q,
    gm_iag_lp_dir_q,
    gm_iag_lp_meta_q,
    gm_iag_way_hit,
    gm_iag_pick,
    gm_iag_lp_way_dinfo_valid,
    gm_iag_lp_way_dinfo,
    gm_iag_lp_sel,
    gm_iag_sel_exit,
    gm_iag_sel_next,
    gm_iag_sel_fall_line,
    gm_iag_sel_target_end,
    gm_iag_sel_ras_op,
    gm_iag_sel_push,
    gm_iag_sel_hist_valid,
    gm_iag_sel_hist_taken,
    gm_iag_sel_dinfo,
    gm_iag_dinfo_valid,
    gm_iag_rec_dinfo,
    gm_iag_dir,
    gm_iag_target0,
    gm_iag_target1,
    gm_iag_entry_valid,
    gm_iag_ways,
    gm_iag_next_ftdi_valid,
    gm_iag_next_ftdi,
    gm_iag_next_way,
    gm_iag_next_reach,
    gm_iag_next_dsrc,
    gm_iag_lp_ovr,
    gm_iag_lp_dir,
    gm_iag_lp_meta
);

  `include "gm_defs.vh"

  localparam integer HI_W = GM_VA_W - GM_BTBT_LOW_W - 1;
  localparam integer LINE_W = GM_VA_W - 6;
  localparam integer CANDS = 3;
  localparam integer CAND_NONE = 2;

  input [GM_VA_W-1:1] gm_iag_pc_q;
  input gm_iag_own;
  input gm_iag_src_valid;
  input [GM_DINFO_W-1:0] gm_iag_src_dinfo;
  input gm_iag_way_q;
  input gm_iag_en_cond;
  input gm_iag_en_btb;
  input gm_iag_en_ras;
  input gm_iag_en_ijp;
  input [GM_BTBE_W-1:0] gm_btb_way0_p0;
  input [GM_BTBE_W-1:0] gm_btb_way1_p0;
  input [1:0] gm_btb_hit_p0;
  input [1:0] gm_cbp_taken_p0;
  input gm_ras_valid_p0;
  input [GM_VA_W-1:0] gm_ras_top_p0;
  input gm_ijp_valid_p0;
  input [GM_VA_W-1:0] gm_ijp_target_p0;
  input [3:0] gm_lp_way_ovr_p0;
  input [3:0] gm_lp_way_dir_p0;
  input [2*GM_LP_META_W-1:0] gm_lp_way_meta_p0;
  input gm_iag_lp_fresh_q;
  input [1:0] gm_iag_lp_ovr_q;
  input [1:0] gm_iag_lp_dir_q;
  input [GM_LP_META_W-1:0] gm_iag_lp_meta_q;
  output [1:0] gm_iag_way_hit;
  output [CANDS-1:0] gm_iag_pick;
  output [1:0] gm_iag_lp_way_dinfo_valid;
  output [2*GM_DINFO_W-1:0] gm_iag_lp_way_dinfo;
  output [1:0] gm_iag_lp_sel;
  output [GM_EXIT_W-1:0] gm_iag_sel_exit;
  output [GM_VA_W-1:0] gm_iag_sel_next;
  output gm_iag_sel_fall_line;
  output gm_iag_sel_target_end;
  output [GM_RAS_OP_W-1:0] gm_iag_sel_ras_op;
  output [GM_VA_W-1:0] gm_iag_sel_push;
  output [1:0] gm_iag_sel_hist_valid;
  output [1:0] gm_iag_sel_hist_taken;
  output [GM_DINFO_W-1:0] gm_iag_sel_dinfo;
  output gm_iag_dinfo_valid;
  output [GM_DINFO_W-1:0] gm_iag_rec_dinfo;
  output [1:0] gm_iag_dir;
  output [GM_VA_W-1:0] gm_iag_target0;
  output [GM_VA_W-1:0] gm_iag_target1;
  output gm_iag_entry_valid;
  output [2:0] gm_iag_ways;
  output gm_iag_next_ftdi_valid;
  output [GM_DINFO_W-1:0] gm_iag_next_ftdi;
  output gm_iag_next_way;
  output [GM_REACH_W-1:0] gm_iag_next_reach;
  output [GM_DSRC_W-1:0] gm_iag_next_dsrc;
  output [1:0] gm_iag_lp_ovr;
  output [1:0] gm_iag_lp_dir;
  output [GM_LP_META_W-1:0] gm_iag_lp_meta;

  // btb target: bits 20:1 and a region code relative to the block
  function [GM_VA_W-1:0] expand_target;
    input [GM_BTBT_W-1:0] field;
    input [HI_W-1:0] hi;
    input [HI_W-1:0] hi_up;
    input [HI_W-1:0] hi_down;
    reg [1:0] region;
    begin
      region = field[GM_BTBT_W-1:GM_BTBT_LOW_W];
      expand_target = {
        (region == GM_REGION_UP) ? hi_up : (region == GM_REGION_DOWN) ? hi_down : hi,
        field[GM_BTBT_LOW_W-1:0],
        1'b0
      };
    end
  endfunction

  // a target one region past the first or last region of the space wraps around its end
  function region_end;
    input [1:0] region;
    input hi_top;
    input hi_zero;
    begin
      region_end = ((region == GM_REGION_UP) && hi_top) || ((region == GM_REGION_DOWN) && hi_zero);
    end
  endfunction

  function [GM_DINFO_W-1:0] drop_slots;
    input [GM_DINFO_W-1:0] dinfo;
    input [1:0] drop;
    begin
      drop_slots = dinfo;
      drop_slots[GM_DI_SLOT0_LSB+GM_SLOT_VALID_BIT] = dinfo[GM_DI_SLOT0_LSB+GM_SLOT_VALID_BIT] &&
          !drop[0];
      drop_slots[GM_DI_SLOT1_LSB+GM_SLOT_VALID_BIT] = dinfo[GM_DI_SLOT1_LSB+GM_SLOT_VALID_BIT] &&
          !drop[1];
    end
  endfunction

  `include "gm_iag_func.vh"

  // late btb way select
  // B(k) is selected once with each way's entry and once without an entry, and the two
  // partial-tag compares pick one of the three at the end of the cycle. When both ways match,
  // the way bit named by B(k-1)'s exit breaks the tie.

  assign gm_iag_way_hit = gm_btb_hit_p0 & {2{gm_iag_en_btb}};
  assign gm_iag_pick[0] = gm_iag_way_hit[0] && !(gm_iag_way_hit[1] && gm_iag_way_q);
  assign gm_iag_pick[1] = gm_iag_way_hit[1] && !(gm_iag_way_hit[0] && !gm_iag_way_q);
  assign gm_iag_pick[CAND_NONE] = !(|gm_iag_way_hit);

  // loop predictor lookup per way
  // Each way's decode information is looked up on its own when the block's decode
  // information is its own entry's. Otherwise both lookups see the same source.
  assign gm_iag_lp_way_dinfo_valid[0] = gm_iag_own ? gm_iag_en_btb : gm_iag_src_valid;
  assign gm_iag_lp_way_dinfo_valid[1] = gm_iag_own ? gm_iag_en_btb : gm_iag_src_valid;
  assign gm_iag_lp_way_dinfo[0+:GM_DINFO_W] = gm_iag_own ?
      gm_btb_way0_p0[GM_BTBE_DINFO_LSB+:GM_DINFO_W] : gm_iag_src_dinfo;
  assign gm_iag_lp_way_dinfo[GM_DINFO_W+:GM_DINFO_W] = gm_iag_own ?
      gm_btb_way1_p0[GM_BTBE_DINFO_LSB+:GM_DINFO_W] : gm_iag_src_dinfo;
  assign gm_iag_lp_sel = {
    gm_iag_pick[1], gm_iag_pick[0] || (gm_iag_pick[CAND_NONE] && !gm_iag_own)
  };

  // shared fields of every candidate
  wire [HI_W-1:0] gm_iag_hi;
  wire [HI_W-1:0] gm_iag_hi_up;
  wire [HI_W-1:0] gm_iag_hi_down;
  wire [LINE_W-1:0] gm_iag_line_inc;
  wire gm_iag_hi_top;
  wire gm_iag_hi_zero;
  wire [1:0] gm_iag_cbp_dir;

  assign gm_iag_hi = gm_iag_pc_q[GM_VA_W-1:GM_BTBT_LOW_W+1];
  assign gm_iag_hi_up = gm_iag_hi + 1'b1;
  assign gm_iag_hi_down = gm_iag_hi - 1'b1;
  assign gm_iag_hi_top = &gm_iag_hi;
  assign gm_iag_hi_zero = !(|gm_iag_hi);
  assign gm_iag_line_inc = gm_iag_pc_q[GM_VA_W-1:6] + 1'b1;
  assign gm_iag_cbp_dir = gm_cbp_taken_p0 & {2{gm_iag_en_cond}};

  // selection per candidate: way 0, way 1, no entry
  wire [GM_BTBE_W-1:0] gm_iag_c_entry[0:CANDS-1];
  wire gm_iag_c_entry_valid[0:CANDS-1];
  wire [GM_VA_W-1:0] gm_iag_c_target0[0:CANDS-1];
  wire [GM_VA_W-1:0] gm_iag_c_target1[0:CANDS-1];
  wire [1:0] gm_iag_c_target_end[0:CANDS-1];
  wire gm_iag_c_next_end[0:CANDS-1];
  wire gm_iag_c_dinfo_valid[0:CANDS-1];
  wire [GM_DINFO_W-1:0] gm_iag_c_dinfo[0:CANDS-1];
  wire [1:0] gm_iag_c_lp_ovr[0:CANDS-1];
  wire [1:0] gm_iag_c_lp_dir[0:CANDS-1];
  wire [GM_LP_META_W-1:0] gm_iag_c_lp_meta[0:CANDS-1];
  wire [1:0] gm_iag_c_dir[0:CANDS-1];
  wire [GM_EXIT_W-1:0] gm_iag_c_exit[0:CANDS-1];
  wire [GM_VA_W-1:0] gm_iag_c_next_slot0[0:CANDS-1];
  wire [GM_VA_W-1:0] gm_iag_c_next_slot1[0:CANDS-1];
  wire [GM_VA_W-1:0] gm_iag_c_next_fall[0:CANDS-1];
  wire gm_iag_c_fall_line[0:CANDS-1];
  wire [GM_VA_W-1:0] gm_iag_c_next[0:CANDS-1];
  wire [GM_TYPE_W-1:0] gm_iag_c_type[0:CANDS-1];
  wire [GM_RAS_OP_W-1:0] gm_iag_c_ras_op[0:CANDS-1];
  wire [GM_VA_W-1:0] gm_iag_c_push[0:CANDS-1];
  wire [1:0] gm_iag_c_hist_valid[0:CANDS-1];
  wire [1:0] gm_iag_c_hist_taken[0:CANDS-1];
  wire [GM_DINFO_W-1:0] gm_iag_c_dinfo_eff[0:CANDS-1];
  wire [1:0] gm_iag_c_no_target[0:CANDS-1];
  wire [GM_DINFO_W-1:0] gm_iag_c_rec_dinfo[0:CANDS-1];
  wire [2:0] gm_iag_c_ways[0:CANDS-1];
  wire gm_iag_c_next_way[0:CANDS-1];
  wire gm_iag_c_ftdi_valid[0:CANDS-1];
  wire [GM_REACH_W-1:0] gm_iag_c_next_reach[0:CANDS-1];
  wire [GM_DSRC_W-1:0] gm_iag_c_next_dsrc[0:CANDS-1];

  genvar c;
  generate
    for (c = 0; c < CANDS; c = c + 1) begin : g_cand
      // the no-entry candidate reads way 0's fields and marks them invalid
      assign gm_iag_c_entry[c] = (c == 1) ? gm_btb_way1_p0 : gm_btb_way0_p0;
      assign gm_iag_c_entry_valid[c] = (c != CAND_NONE) && gm_iag_en_btb;
      assign gm_iag_c_target0[c] = expand_target(
          gm_iag_c_entry[c][GM_BTBE_TGT0_LSB+:GM_BTBT_W], gm_iag_hi, gm_iag_hi_up, gm_iag_hi_down
      );
      assign gm_iag_c_target1[c] = expand_target(
          gm_iag_c_entry[c][GM_BTBE_TGT1_LSB+:GM_BTBT_W], gm_iag_hi, gm_iag_hi_up, gm_iag_hi_down
      );
      assign gm_iag_c_target_end[c] = {
        region_end(
            gm_iag_c_entry[c][GM_BTBE_TGT1_LSB+GM_BTBT_LOW_W+:2], gm_iag_hi_top, gm_iag_hi_zero
        ),
        region_end(
            gm_iag_c_entry[c][GM_BTBE_TGT0_LSB+GM_BTBT_LOW_W+:2], gm_iag_hi_top, gm_iag_hi_zero
        )
      };
      assign gm_iag_c_dinfo_valid[c] = gm_iag_own ? gm_iag_c_entry_valid[c] : gm_iag_src_valid;
      assign gm_iag_c_dinfo[c] = gm_iag_own ? gm_iag_c_entry[c][GM_BTBE_DINFO_LSB+:GM_DINFO_W] :
          gm_iag_src_dinfo;

      // loop override of this candidate's lookup
      // Without an entry of its own the block has no decode information to look up. A waiting
      // block keeps the result of its first cycle, which was this one's.
      if (c == CAND_NONE) begin : g_lp_none
        wire gm_iag_lp_none;

        assign gm_iag_lp_none = gm_iag_own && gm_iag_lp_fresh_q;
        assign gm_iag_c_lp_ovr[c] = gm_iag_lp_none ? 2'b00 :
            gm_iag_lp_fresh_q ? gm_lp_way_ovr_p0[1:0] : gm_iag_lp_ovr_q;
        assign gm_iag_c_lp_dir[c] = gm_iag_lp_none ? 2'b00 :
            gm_iag_lp_fresh_q ? gm_lp_way_dir_p0[1:0] : gm_iag_lp_dir_q;
        assign gm_iag_c_lp_meta[c] = gm_iag_lp_none ? {GM_LP_META_W{1'b0}} :
            gm_iag_lp_fresh_q ? gm_lp_way_meta_p0[0+:GM_LP_META_W] : gm_iag_lp_meta_q;
      end else begin : g_lp_way
        assign gm_iag_c_lp_ovr[c] = gm_iag_lp_fresh_q ? gm_lp_way_ovr_p0[2*c+:2] : gm_iag_lp_ovr_q;
        assign gm_iag_c_lp_dir[c] = gm_iag_lp_fresh_q ? gm_lp_way_dir_p0[2*c+:2] : gm_iag_lp_dir_q;
        assign gm_iag_c_lp_meta[c] = gm_iag_lp_fresh_q ?
            gm_lp_way_meta_p0[c*GM_LP_META_W+:GM_LP_META_W] : gm_iag_lp_meta_q;
      end

      // The override is known only a quarter of the cycle in. gm_iag_exit forms everything that
      // depends on a conditional direction for both directions of each slot, and the final
      // direction selects last.
      assign gm_iag_c_dir[c] = (gm_iag_c_lp_ovr[c] & gm_iag_c_lp_dir[c]) |
          (~gm_iag_c_lp_ovr[c] & gm_iag_cbp_dir);

      gm_iag_exit u_sel (
          .gm_iag_pc(gm_iag_pc_q[GM_VA_W-1:1]),
          .gm_iag_line_inc(gm_iag_line_inc),
          .gm_iag_dinfo_valid(gm_iag_c_dinfo_valid[c]),
          .gm_iag_dinfo(gm_iag_c_dinfo[c]),
          .gm_iag_cond_taken(gm_iag_c_dir[c]),
          .gm_iag_dir_valid({2{gm_iag_c_entry_valid[c]}}),
          .gm_iag_target0(gm_iag_c_target0[c]),
          .gm_iag_target1(gm_iag_c_target1[c]),
          .gm_iag_target_end(gm_iag_c_target_end[c]),
          .gm_iag_ras_valid(gm_ras_valid_p0 && gm_iag_en_ras),
          .gm_iag_ras_top(gm_ras_top_p0),
          .gm_iag_ind_valid(gm_ijp_valid_p0 && gm_iag_en_ijp),
          .gm_iag_ind_target(gm_ijp_target_p0),
          .gm_iag_ovr_valid(2'b00),
          .gm_iag_ovr_taken(2'b00),
          .gm_iag_ovr_target(gm_ijp_target_p0),
          .gm_iag_exit(gm_iag_c_exit[c]),
          .gm_iag_next_slot0(gm_iag_c_next_slot0[c]),
          .gm_iag_next_slot1(gm_iag_c_next_slot1[c]),
          .gm_iag_next_fall(gm_iag_c_next_fall[c]),
          .gm_iag_next_fall_line(gm_iag_c_fall_line[c]),
          .gm_iag_next_target_end(gm_iag_c_next_end[c]),
          .gm_iag_exit_type(gm_iag_c_type[c]),
          .gm_iag_ras_op(gm_iag_c_ras_op[c]),
          .gm_iag_push_pc(gm_iag_c_push[c]),
          .gm_iag_hist_valid(gm_iag_c_hist_valid[c]),
          .gm_iag_hist_taken(gm_iag_c_hist_taken[c]),
          .gm_iag_dinfo_eff(gm_iag_c_dinfo_eff[c])
      );

      // one-hot exit bits select in one and-or level
      assign gm_iag_c_next[c] = ({GM_VA_W{gm_iag_c_exit[c][0]}} & gm_iag_c_next_slot0[c]) |
          ({GM_VA_W{gm_iag_c_exit[c][1]}} & gm_iag_c_next_slot1[c]) |
          ({GM_VA_W{gm_iag_c_exit[c] == GM_EXIT_FALL}} & gm_iag_c_next_fall[c]);

      // A conditional slot that the predictor takes has no target without the block's own
      // entry. The slot is left out of the record's decode information, so the aligner finds it
      // and the misfetch repair follows the recorded direction to the predecoded target.
      if (c == CAND_NONE) begin : g_drop
        assign gm_iag_c_no_target[c] = {2{gm_iag_en_btb}} & gm_iag_c_dir[c] &
            gm_iag_c_hist_valid[c];
      end else begin : g_keep
        assign gm_iag_c_no_target[c] = 2'b00;
      end
      assign gm_iag_c_rec_dinfo[c] = drop_slots(gm_iag_c_dinfo_eff[c], gm_iag_c_no_target[c]);

      // successor
      assign gm_iag_c_ways[c] = gm_iag_c_entry_valid[c] ?
          gm_iag_c_entry[c][GM_BTBE_WAYS_LSB+:3] : 3'b000;
      assign gm_iag_c_next_way[c] = way_bit(gm_iag_c_ways[c], gm_iag_c_exit[c]);
      assign gm_iag_c_ftdi_valid[c] = gm_iag_c_entry_valid[c] &&
          gm_iag_c_entry[c][GM_BTBE_FTDI_VALID_BIT];
      assign gm_iag_c_next_reach[c] = (gm_iag_c_exit[c] == GM_EXIT_FALL) ? GM_REACH_FALL :
          (gm_iag_c_type[c] == GM_TYPE_RET) ? GM_REACH_RET : GM_REACH_TAKEN;
      assign gm_iag_c_next_dsrc[c] = (gm_iag_c_next_reach[c] == GM_REACH_TAKEN) ? GM_DSRC_OWN :
          (gm_iag_c_next_reach[c] == GM_REACH_RET) ? GM_DSRC_RET :
          gm_iag_c_ftdi_valid[c] ? GM_DSRC_FTSUCC : GM_DSRC_TWO;
    end
  endgenerate

  // the tag compares select

  assign gm_iag_sel_exit = ({GM_EXIT_W{gm_iag_pick[0]}} & gm_iag_c_exit[0]) |
      ({GM_EXIT_W{gm_iag_pick[1]}} & gm_iag_c_exit[1]) |
      ({GM_EXIT_W{gm_iag_pick[2]}} & gm_iag_c_exit[2]);
  assign gm_iag_sel_next = ({GM_VA_W{gm_iag_pick[0]}} & gm_iag_c_next[0]) |
      ({GM_VA_W{gm_iag_pick[1]}} & gm_iag_c_next[1]) |
      ({GM_VA_W{gm_iag_pick[2]}} & gm_iag_c_next[2]);
  // the block falls through to the next line
  assign gm_iag_sel_fall_line = (gm_iag_pick[0] && gm_iag_c_fall_line[0] &&
      (gm_iag_c_exit[0] == GM_EXIT_FALL)) || (gm_iag_pick[1] && gm_iag_c_fall_line[1] &&
      (gm_iag_c_exit[1] == GM_EXIT_FALL)) || (gm_iag_pick[2] && gm_iag_c_fall_line[2] &&
      (gm_iag_c_exit[2] == GM_EXIT_FALL));
  // the taken direct target wraps around an end of the space
  assign gm_iag_sel_target_end = (gm_iag_pick[0] && gm_iag_c_next_end[0]) ||
      (gm_iag_pick[1] && gm_iag_c_next_end[1]) || (gm_iag_pick[2] && gm_iag_c_next_end[2]);
  assign gm_iag_sel_ras_op = ({GM_RAS_OP_W{gm_iag_pick[0]}} & gm_iag_c_ras_op[0]) |
      ({GM_RAS_OP_W{gm_iag_pick[1]}} & gm_iag_c_ras_op[1]) |
      ({GM_RAS_OP_W{gm_iag_pick[2]}} & gm_iag_c_ras_op[2]);
  assign gm_iag_sel_push = ({GM_VA_W{gm_iag_pick[0]}} & gm_iag_c_push[0]) |
      ({GM_VA_W{gm_iag_pick[1]}} & gm_iag_c_push[1]) |
      ({GM_VA_W{gm_iag_pick[2]}} & gm_iag_c_push[2]);
  assign gm_iag_sel_hist_valid = ({2{gm_iag_pick[0]}} & gm_iag_c_hist_valid[0]) |
      ({2{gm_iag_pick[1]}} & gm_iag_c_hist_valid[1]) |
      ({2{gm_iag_pick[2]}} & gm_iag_c_hist_valid[2]);
  assign gm_iag_sel_hist_taken = ({2{gm_iag_pick[0]}} & gm_iag_c_hist_taken[0]) |
      ({2{gm_iag_pick[1]}} & gm_iag_c_hist_taken[1]) |
      ({2{gm_iag_pick[2]}} & gm_iag_c_hist_taken[2]);
  assign gm_iag_sel_dinfo = ({GM_DINFO_W{gm_iag_pick[0]}} & gm_iag_c_dinfo_eff[0]) |
      ({GM_DINFO_W{gm_iag_pick[1]}} & gm_iag_c_dinfo_eff[1]) |
      ({GM_DINFO_W{gm_iag_pick[2]}} & gm_iag_c_dinfo_eff[2]);
  assign gm_iag_dinfo_valid = (gm_iag_pick[0] && gm_iag_c_dinfo_valid[0]) ||
      (gm_iag_pick[1] && gm_iag_c_dinfo_valid[1]) || (gm_iag_pick[2] && gm_iag_c_dinfo_valid[2]);
  assign gm_iag_rec_dinfo = ({GM_DINFO_W{gm_iag_pick[0]}} & gm_iag_c_rec_dinfo[0]) |
      ({GM_DINFO_W{gm_iag_pick[1]}} & gm_iag_c_rec_dinfo[1]) |
      ({GM_DINFO_W{gm_iag_pick[2]}} & gm_iag_c_rec_dinfo[2]);
  assign gm_iag_dir = ({2{gm_iag_pick[0]}} & gm_iag_c_dir[0]) |
      ({2{gm_iag_pick[1]}} & gm_iag_c_dir[1]) | ({2{gm_iag_pick[2]}} & gm_iag_c_dir[2]);
  assign gm_iag_target0 = gm_iag_pick[1] ? gm_iag_c_target0[1] : gm_iag_c_target0[0];
  assign gm_iag_target1 = gm_iag_pick[1] ? gm_iag_c_target1[1] : gm_iag_c_target1[0];
  assign gm_iag_entry_valid = !gm_iag_pick[CAND_NONE];
  assign gm_iag_ways = gm_iag_pick[1] ? gm_iag_c_ways[1] : gm_iag_pick[0] ? gm_iag_c_ways[0] :
      3'b000;
  assign gm_iag_next_ftdi_valid = (gm_iag_pick[0] && gm_iag_c_ftdi_valid[0]) ||
      (gm_iag_pick[1] && gm_iag_c_ftdi_valid[1]);
  assign gm_iag_next_ftdi = gm_iag_pick[1] ? gm_iag_c_entry[1][GM_BTBE_FTDI_LSB+:GM_DINFO_W] :
      gm_iag_c_entry[0][GM_BTBE_FTDI_LSB+:GM_DINFO_W];
  assign gm_iag_next_way = (gm_iag_pick[0] && gm_iag_c_next_way[0]) ||
      (gm_iag_pick[1] && gm_iag_c_next_way[1]);
  assign gm_iag_next_reach = ({GM_REACH_W{gm_iag_pick[0]}} & gm_iag_c_next_reach[0]) |
      ({GM_REACH_W{gm_iag_pick[1]}} & gm_iag_c_next_reach[1]) |
      ({GM_REACH_W{gm_iag_pick[2]}} & gm_iag_c_next_reach[2]);
  assign gm_iag_next_dsrc = ({GM_DSRC_W{gm_iag_pick[0]}} & gm_iag_c_next_dsrc[0]) |
      ({GM_DSRC_W{gm_iag_pick[1]}} & gm_iag_c_next_dsrc[1]) |
      ({GM_DSRC_W{gm_iag_pick[2]}} & gm_iag_c_next_dsrc[2]);
  assign gm_iag_lp_ovr = ({2{gm_iag_pick[0]}} & gm_iag_c_lp_ovr[0]) |
      ({2{gm_iag_pick[1]}} & gm_iag_c_lp_ovr[1]) | ({2{gm_iag_pick[2]}} & gm_iag_c_lp_ovr[2]);
  assign gm_iag_lp_dir = ({2{gm_iag_pick[0]}} & gm_iag_c_lp_dir[0]) |
      ({2{gm_iag_pick[1]}} & gm_iag_c_lp_dir[1]) | ({2{gm_iag_pick[2]}} & gm_iag_c_lp_dir[2]);
  assign gm_iag_lp_meta = ({GM_LP_META_W{gm_iag_pick[0]}} & gm_iag_c_lp_meta[0]) |
      ({GM_LP_META_W{gm_iag_pick[1]}} & gm_iag_c_lp_meta[1]) |
      ({GM_LP_META_W{gm_iag_pick[2]}} & gm_iag_c_lp_meta[2]);

endmodule
