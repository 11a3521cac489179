module gm_lp (
    clk,
    rst_n,
    gm_cfg_lp_en,
    gm_cfg_part_en,
    gm_cfg_owner,
    gm_cfg_flush,
    gm_iag_lp_pc,
    gm_iag_lp_way_dinfo_valid,
    gm_iag_lp_way_dinfo,
    gm_lp_way_hit_p0,
    gm_lp_way_ovr_p0,
    gm_lp_way_dir_p0,
    gm_lp_way_meta_p0,
    gm_iag_lp_sel,
    gm_iag_lp_adv,
    gm_iag_lp_reach,
    gm_iag_lp_taken,
    gm_lp_snap_p0,
    gm_iag_lp_load,
    gm_iag_lp_counts,
    gm_iag_lp_fix,
    gm_iag_lp_fix_meta,
    gm_iag_lp_fix_owner,
    gm_iag_lp_fix_reach,
    gm_iag_lp_fix_taken,
    gm_iag_lp_fix_pc,
    gm_iag_lp_fix_look,
    gm_iag_lp_fix_look_off,
    gm_iag_lp_fix_look_reach,
    gm_iag_lp_fix_look_taken,
    gm_lp_fix_found_meta,
    gm_lp_fix_found_ovr,
    gm_lp_fix_found_dir,
    gm_ghm_trn_lp_valid,
    gm_ghm_trn_lp_rec,
    gm_lp_trn_ready,
    gm_lp_stat_ovr,
    gm_lp_stat_wrong
);

  `include "gm_defs.vh"

  localparam integer ENTRY_W = GM_LP_SET_W + GM_LP_WAY_W;

  input clk;
  input rst_n;
  input gm_cfg_lp_en;
  input gm_cfg_part_en;
  input [GM_OWNER_W-1:0] gm_cfg_owner;
  input [GM_FL_W-1:0] gm_cfg_flush;
  input [GM_VA_W-1:0] gm_iag_lp_pc;
  input [1:0] gm_iag_lp_way_dinfo_valid;
  input [2*GM_DINFO_W-1:0] gm_iag_lp_way_dinfo;
  output [3:0] gm_lp_way_hit_p0;
  output [3:0] gm_lp_way_ovr_p0;
  output [3:0] gm_lp_way_dir_p0;
  output [2*GM_LP_META_W-1:0] gm_lp_way_meta_p0;
  input [1:0] gm_iag_lp_sel;
  input gm_iag_lp_adv;
  input [1:0] gm_iag_lp_reach;
  input [1:0] gm_iag_lp_taken;
  output [GM_LP_SNAP_W-1:0] gm_lp_snap_p0;
  input gm_iag_lp_load;
  input [GM_LP_SNAP_W-1:0] gm_iag_lp_counts;
  input gm_iag_lp_fix;
  input [GM_LP_META_W-1:0] gm_iag_lp_fix_meta;
  input [GM_OWNER_W-1:0] gm_iag_lp_fix_owner;
  input [1:0] gm_iag_lp_fix_reach;
  input [1:0] gm_iag_lp_fix_taken;
  input [GM_VA_W-1:0] gm_iag_lp_fix_pc;
  input [1:0] gm_iag_lp_fix_look;
  input [2*GM_HW_OFF_W-1:0] gm_iag_lp_fix_look_off;
  input [1:0] gm_iag_lp_fix_look_reach;
  input [1:0] gm_iag_lp_fix_look_taken;
  output [GM_LP_META_W-1:0] gm_lp_fix_found_meta;
  output [1:0] gm_lp_fix_found_ovr;
  output [1:0] gm_lp_fix_found_dir;
  input gm_ghm_trn_lp_valid;
  input [GM_TR_W-1:0] gm_ghm_trn_lp_rec;
  output gm_lp_trn_ready;
  output [1:0] gm_lp_stat_ovr;
  output [1:0] gm_lp_stat_wrong;

  integer s;
  integer e;
  integer w;
  integer q;

  function automatic [GM_LP_CNT_W-1:0] count_inc;
    input [GM_LP_CNT_W-1:0] count;
    begin
      count_inc = (count == GM_LP_CNT_MAX) ? count : count + 1'b1;
    end
  endfunction

  // The exit tests compare a late count with the trip count less one or two, which the
  // registered trip count gives early, so no adder follows the count.
  function automatic near_exit;
    input [GM_LP_CNT_W-1:0] count;
    input [GM_LP_CNT_W-1:0] trip;
    begin
      near_exit = (trip != {GM_LP_CNT_W{1'b0}}) && (count == trip - 1'b1);
    end
  endfunction

  // near_exit of count_inc(count)
  function automatic near_exit_next;
    input [GM_LP_CNT_W-1:0] count;
    input [GM_LP_CNT_W-1:0] trip;
    begin
      near_exit_next = (trip > {{(GM_LP_CNT_W - 2) {1'b0}}, 2'd1}) &&
          (count == trip - {{(GM_LP_CNT_W - 2) {1'b0}}, 2'd2});
    end
  endfunction

  // count_inc(count) == seen
  function automatic next_equal;
    input [GM_LP_CNT_W-1:0] count;
    input [GM_LP_CNT_W-1:0] seen;
    begin
      next_equal = ((count == GM_LP_CNT_MAX) && (seen == GM_LP_CNT_MAX)) ||
          ((seen != {GM_LP_CNT_W{1'b0}}) && (count == seen - 1'b1));
    end
  endfunction

  // entries, entry e = set * GM_LP_WAYS + way
  reg [GM_LP_ENTRIES-1:0] gm_lp_valid_q;
  reg [GM_LP_ENTRIES*GM_OWNER_W-1:0] gm_lp_owner_q;
  reg [GM_LP_ENTRIES*GM_LP_TAG_W-1:0] gm_lp_tag_q;
  reg [GM_LP_ENTRIES-1:0] gm_lp_dir_q;
  reg [GM_LP_ENTRIES*GM_LP_CNT_W-1:0] gm_lp_trip_q;
  reg [GM_LP_ENTRIES*GM_LP_CONF_W-1:0] gm_lp_conf_q;
  reg [GM_LP_ENTRIES*GM_LP_AGE_W-1:0] gm_lp_age_q;
  reg [GM_LP_ENTRIES-1:0] gm_lp_synced_q;
  reg [GM_LP_ENTRIES*GM_LP_CNT_W-1:0] gm_lp_count_q;
  reg [GM_LP_ENTRIES*GM_LP_CNT_W-1:0] gm_lp_look_base;
  reg [GM_LP_ENTRIES*GM_LP_CNT_W-1:0] gm_lp_base;
  reg [GM_LP_ENTRIES*GM_LP_ALLOC_W-1:0] gm_lp_alloc_q;
  reg [GM_LP_ALLOC_W-1:0] gm_lp_next_alloc_q;

  // Both lookup outcomes are kept per entry as flops, so a lookup is a compare and a mux:
  // exit_q is count + 1 == trip, sure_q is confidence 3, synced and the count below saturation.
  reg [GM_LP_ENTRIES-1:0] gm_lp_exit_q;
  reg [GM_LP_ENTRIES-1:0] gm_lp_sure_q;

  wire gm_lp_en;
  wire gm_lp_flush;

  assign gm_lp_en = gm_cfg_lp_en;
  assign gm_lp_flush = gm_cfg_flush[GM_FL_LP];

  // lookup of both slots, once per btb way's decode information
  // Lookup q serves slot q % 2 of way q / 2. The final selection names the way that stands
  // (gm_iag_lp_sel, one-hot, clear when the block has no decode information of its own).
  wire [4*GM_LP_SET_W-1:0] gm_lp_set_p0;
  wire [4*GM_LP_TAG_W-1:0] gm_lp_tag_p0;

  genvar g;
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_index
      gm_lp_index u_index (
          .gm_lp_pc(gm_iag_lp_pc),
          .gm_lp_off(gm_iag_lp_way_dinfo[(g/2)*GM_DINFO_W+(g%2)*GM_SLOT_W+GM_SLOT_OFF_LSB+:GM_HW_OFF_W]),
          .gm_lp_set(gm_lp_set_p0[g*GM_LP_SET_W+:GM_LP_SET_W]),
          .gm_lp_tag(gm_lp_tag_p0[g*GM_LP_TAG_W+:GM_LP_TAG_W])
      );
    end
  endgenerate

  // Every entry is compared with each lookup's tag while the sets are formed, and the set then
  // picks four compare bits, which keeps the tag mux off the lookup path.
  reg [3:0] gm_lp_cond_p0;
  reg [GM_LP_ENTRIES-1:0] gm_lp_tag_hit_p0;
  reg [4*GM_LP_WAYS-1:0] gm_lp_match_p0;
  reg [4*GM_LP_WAY_W-1:0] gm_lp_way_p0;
  reg [4*GM_LP_WAYS-1:0] gm_lp_first_p0;
  reg [4*GM_LP_WAYS-1:0] gm_lp_dir_bit_p0;
  reg [4*GM_LP_WAYS-1:0] gm_lp_sure_bit_p0;
  reg [GM_SLOT_W-1:0] gm_lp_slot_p0;
  reg [ENTRY_W-1:0] gm_lp_look_e_p0;

  always @(*) begin
    for (q = 0; q < 4; q = q + 1) begin
      gm_lp_slot_p0 = gm_iag_lp_way_dinfo[(q/2)*GM_DINFO_W+(q%2)*GM_SLOT_W+:GM_SLOT_W];
      gm_lp_cond_p0[q] = gm_iag_lp_way_dinfo_valid[q/2] && gm_lp_slot_p0[GM_SLOT_VALID_BIT] &&
          (gm_lp_slot_p0[GM_SLOT_TYPE_LSB+:GM_TYPE_W] == GM_TYPE_COND);
      for (e = 0; e < GM_LP_ENTRIES; e = e + 1) begin
        gm_lp_tag_hit_p0[e] = gm_lp_valid_q[e] &&
            (gm_lp_tag_q[e*GM_LP_TAG_W+:GM_LP_TAG_W] == gm_lp_tag_p0[q*GM_LP_TAG_W+:GM_LP_TAG_W]) &&
            (!gm_cfg_part_en || (gm_lp_owner_q[e*GM_OWNER_W+:GM_OWNER_W] == gm_cfg_owner));
      end
      for (w = 0; w < GM_LP_WAYS; w = w + 1) begin
        gm_lp_look_e_p0 = {gm_lp_set_p0[q*GM_LP_SET_W+:GM_LP_SET_W], w[GM_LP_WAY_W-1:0]};
        gm_lp_match_p0[q*GM_LP_WAYS+w] = gm_lp_tag_hit_p0[gm_lp_look_e_p0];
        gm_lp_dir_bit_p0[q*GM_LP_WAYS+w] =
            gm_lp_dir_q[gm_lp_look_e_p0] ^ gm_lp_exit_q[gm_lp_look_e_p0];
        gm_lp_sure_bit_p0[q*GM_LP_WAYS+w] = gm_lp_sure_q[gm_lp_look_e_p0];
      end
      // the lowest way wins when a branch has two entries
      gm_lp_way_p0[q*GM_LP_WAY_W+:GM_LP_WAY_W] = {GM_LP_WAY_W{1'b0}};
      gm_lp_first_p0[q*GM_LP_WAYS+:GM_LP_WAYS] = {GM_LP_WAYS{1'b0}};
      for (w = GM_LP_WAYS - 1; w >= 0; w = w - 1) begin
        if (gm_lp_match_p0[q*GM_LP_WAYS+w]) begin
          gm_lp_way_p0[q*GM_LP_WAY_W+:GM_LP_WAY_W] = w[GM_LP_WAY_W-1:0];
          gm_lp_first_p0[q*GM_LP_WAYS+:GM_LP_WAYS] = {GM_LP_WAYS{1'b0}};
          gm_lp_first_p0[q*GM_LP_WAYS+w] = 1'b1;
        end
      end
    end
  end

  // Two slots name one entry exactly when they carry one offset, because different offsets in
  // one line differ in the set or in the low tag bits. Slot 1 gives way to slot 0 then, and the
  // offset compare keeps the way encoders off the path of slot 1's hit.
  reg [3:0] gm_lp_look_hit;
  reg [4*ENTRY_W-1:0] gm_lp_look_e;
  reg [3:0] gm_lp_look_ovr;
  reg [3:0] gm_lp_look_dir;
  reg [2*GM_LP_META_W-1:0] gm_lp_look_meta;
  reg [ENTRY_W-1:0] gm_lp_out_e;
  reg [ENTRY_W-1:0] gm_lp_look_way_e;
  reg [GM_LP_ALLOC_W-1:0] gm_lp_look_alloc;
  reg [GM_LP_CNT_W-1:0] gm_lp_look_count;

  always @(*) begin
    gm_lp_look_meta = {(2 * GM_LP_META_W) {1'b0}};
    for (q = 0; q < 4; q = q + 1) begin
      gm_lp_out_e = {
        gm_lp_set_p0[q*GM_LP_SET_W+:GM_LP_SET_W], gm_lp_way_p0[q*GM_LP_WAY_W+:GM_LP_WAY_W]
      };
      gm_lp_look_e[q*ENTRY_W+:ENTRY_W] = gm_lp_out_e;
      gm_lp_look_hit[q] = gm_lp_en && gm_lp_cond_p0[q] &&
          (|gm_lp_match_p0[q*GM_LP_WAYS+:GM_LP_WAYS]);
      if (q % 2 == 1) begin
        gm_lp_look_hit[q] = gm_lp_look_hit[q] && !(gm_lp_cond_p0[q-1] &&
            (gm_iag_lp_way_dinfo[(q/2)*GM_DINFO_W+GM_SLOT_OFF_LSB+:GM_HW_OFF_W] ==
             gm_iag_lp_way_dinfo[(q/2)*GM_DINFO_W+GM_SLOT_W+GM_SLOT_OFF_LSB+:GM_HW_OFF_W]));
      end
      // number and count as an and-or of the first matching way over the set's fields
      gm_lp_look_alloc = {GM_LP_ALLOC_W{1'b0}};
      gm_lp_look_count = {GM_LP_CNT_W{1'b0}};
      for (w = 0; w < GM_LP_WAYS; w = w + 1) begin
        gm_lp_look_way_e = {gm_lp_set_p0[q*GM_LP_SET_W+:GM_LP_SET_W], w[GM_LP_WAY_W-1:0]};
        gm_lp_look_alloc = gm_lp_look_alloc | ({GM_LP_ALLOC_W{gm_lp_first_p0[q*GM_LP_WAYS+w]}} &
            gm_lp_alloc_q[gm_lp_look_way_e*GM_LP_ALLOC_W+:GM_LP_ALLOC_W]);
        gm_lp_look_count = gm_lp_look_count | ({GM_LP_CNT_W{gm_lp_first_p0[q*GM_LP_WAYS+w]}} &
            gm_lp_look_base[gm_lp_look_way_e*GM_LP_CNT_W+:GM_LP_CNT_W]);
      end
      gm_lp_look_ovr[q] = gm_lp_look_hit[q] &&
          (|(gm_lp_first_p0[q*GM_LP_WAYS+:GM_LP_WAYS] & gm_lp_sure_bit_p0[q*GM_LP_WAYS+:GM_LP_WAYS]));
      gm_lp_look_dir[q] = gm_lp_look_hit[q] &&
          (|(gm_lp_first_p0[q*GM_LP_WAYS+:GM_LP_WAYS] & gm_lp_dir_bit_p0[q*GM_LP_WAYS+:GM_LP_WAYS]));
      if (gm_lp_look_hit[q]) begin
        gm_lp_look_meta[q*GM_LP_MS_W+GM_LP_MS_HIT_BIT] = 1'b1;
        gm_lp_look_meta[q*GM_LP_MS_W+GM_LP_MS_OVR_BIT] = gm_lp_look_ovr[q];
        gm_lp_look_meta[q*GM_LP_MS_W+GM_LP_MS_WAY_LSB+:GM_LP_WAY_W] = gm_lp_out_e[GM_LP_WAY_W-1:0];
        gm_lp_look_meta[q*GM_LP_MS_W+GM_LP_MS_OFF_LSB+:GM_HW_OFF_W] =
            gm_iag_lp_way_dinfo[(q/2)*GM_DINFO_W+(q%2)*GM_SLOT_W+GM_SLOT_OFF_LSB+:GM_HW_OFF_W];
        gm_lp_look_meta[q*GM_LP_MS_W+GM_LP_MS_ALLOC_LSB+:GM_LP_ALLOC_W] = gm_lp_look_alloc;
        // a block selected in the restart cycle records the counts of row m, corrected
        gm_lp_look_meta[q*GM_LP_MS_W+GM_LP_MS_CNT_LSB+:GM_LP_CNT_W] = gm_lp_look_count;
        gm_lp_look_meta[q*GM_LP_MS_W+GM_LP_MS_SET_LSB+:GM_LP_SET_W] =
            gm_lp_out_e[ENTRY_W-1:GM_LP_WAY_W];
      end
    end
  end

  assign gm_lp_way_hit_p0 = gm_lp_look_hit;
  assign gm_lp_way_ovr_p0 = gm_lp_look_ovr;
  assign gm_lp_way_dir_p0 = gm_lp_look_dir;
  assign gm_lp_way_meta_p0 = gm_lp_look_meta;
  assign gm_lp_snap_p0 = gm_lp_count_q;

  // lookup of the way that stands
  wire gm_iag_lp_dinfo_valid;
  wire [GM_DINFO_W-1:0] gm_iag_lp_dinfo;
  wire [1:0] gm_lp_hit_p0;
  wire [1:0] gm_lp_ovr_p0;
  wire [1:0] gm_lp_dir_p0;
  wire [GM_LP_META_W-1:0] gm_lp_meta_p0;
  wire [1:0] gm_lp_hit;
  wire [ENTRY_W-1:0] gm_lp_entry0_p0;
  wire [ENTRY_W-1:0] gm_lp_entry1_p0;

  assign gm_iag_lp_dinfo_valid = |(gm_iag_lp_sel & gm_iag_lp_way_dinfo_valid);
  assign gm_iag_lp_dinfo = gm_iag_lp_sel[1] ? gm_iag_lp_way_dinfo[GM_DINFO_W+:GM_DINFO_W] :
      gm_iag_lp_way_dinfo[0+:GM_DINFO_W];
  assign gm_lp_hit_p0 = ({2{gm_iag_lp_sel[0]}} & gm_lp_look_hit[1:0]) |
      ({2{gm_iag_lp_sel[1]}} & gm_lp_look_hit[3:2]);
  assign gm_lp_ovr_p0 = ({2{gm_iag_lp_sel[0]}} & gm_lp_look_ovr[1:0]) |
      ({2{gm_iag_lp_sel[1]}} & gm_lp_look_ovr[3:2]);
  assign gm_lp_dir_p0 = ({2{gm_iag_lp_sel[0]}} & gm_lp_look_dir[1:0]) |
      ({2{gm_iag_lp_sel[1]}} & gm_lp_look_dir[3:2]);
  assign gm_lp_meta_p0 = ({GM_LP_META_W{gm_iag_lp_sel[0]}} & gm_lp_look_meta[0+:GM_LP_META_W]) |
      ({GM_LP_META_W{gm_iag_lp_sel[1]}} & gm_lp_look_meta[GM_LP_META_W+:GM_LP_META_W]);
  assign gm_lp_hit = gm_lp_hit_p0;
  assign gm_lp_entry0_p0 = gm_iag_lp_sel[1] ? gm_lp_look_e[2*ENTRY_W+:ENTRY_W] :
      gm_lp_look_e[0+:ENTRY_W];
  assign gm_lp_entry1_p0 = gm_iag_lp_sel[1] ? gm_lp_look_e[3*ENTRY_W+:ENTRY_W] :
      gm_lp_look_e[ENTRY_W+:ENTRY_W];

  // speculative update of a standing selection
  wire [1:0] gm_lp_upd;
  wire [1:0] gm_lp_upd_cont;

  assign gm_lp_upd = {2{gm_iag_lp_adv}} & gm_lp_hit & gm_iag_lp_reach;
  assign gm_lp_upd_cont[0] = gm_iag_lp_taken[0] == gm_lp_dir_q[gm_lp_entry0_p0];
  assign gm_lp_upd_cont[1] = gm_iag_lp_taken[1] == gm_lp_dir_q[gm_lp_entry1_p0];

  // correction of the repaired block's hit slots
  reg [2*GM_LP_ENTRIES-1:0] gm_lp_fix_we;
  reg [2*GM_LP_CNT_W-1:0] gm_lp_fix_val;
  reg [GM_LP_MS_W-1:0] gm_lp_fix_ms;
  reg [GM_LP_CNT_W-1:0] gm_lp_fix_seen;
  reg [ENTRY_W-1:0] gm_lp_fix_e;

  always @(*) begin
    for (s = 0; s < 2; s = s + 1) begin
      gm_lp_fix_ms = gm_iag_lp_fix_meta[s*GM_LP_MS_W+:GM_LP_MS_W];
      gm_lp_fix_seen = gm_lp_fix_ms[GM_LP_MS_CNT_LSB+:GM_LP_CNT_W];
      gm_lp_fix_e = {
        gm_lp_fix_ms[GM_LP_MS_SET_LSB+:GM_LP_SET_W], gm_lp_fix_ms[GM_LP_MS_WAY_LSB+:GM_LP_WAY_W]
      };
      gm_lp_fix_val[s*GM_LP_CNT_W+:GM_LP_CNT_W] = !gm_iag_lp_fix_reach[s] ? gm_lp_fix_seen :
          (gm_iag_lp_fix_taken[s] == gm_lp_dir_q[gm_lp_fix_e]) ? count_inc(gm_lp_fix_seen) :
          {GM_LP_CNT_W{1'b0}};
      for (e = 0; e < GM_LP_ENTRIES; e = e + 1) begin
        gm_lp_fix_we[s*GM_LP_ENTRIES+e] = gm_iag_lp_fix && gm_lp_fix_ms[GM_LP_MS_HIT_BIT] &&
            (e[ENTRY_W-1:0] == gm_lp_fix_e) && gm_lp_valid_q[e] &&
            (gm_lp_alloc_q[e*GM_LP_ALLOC_W+:GM_LP_ALLOC_W] ==
             gm_lp_fix_ms[GM_LP_MS_ALLOC_LSB+:GM_LP_ALLOC_W]) &&
            (!gm_cfg_part_en ||
             (gm_lp_owner_q[e*GM_OWNER_W+:GM_OWNER_W] == gm_iag_lp_fix_owner));
      end
    end
  end

  // misfetch lookup of the corrected slots that the block's lookup did not find
  gm_lp_fix u_fix (
      .gm_lp_en(gm_lp_en),
      .gm_cfg_part_en(gm_cfg_part_en),
      .gm_iag_lp_fix_pc(gm_iag_lp_fix_pc),
      .gm_iag_lp_fix_owner(gm_iag_lp_fix_owner),
      .gm_iag_lp_fix_look(gm_iag_lp_fix_look),
      .gm_iag_lp_fix_look_off(gm_iag_lp_fix_look_off),
      .gm_iag_lp_load(gm_iag_lp_load),
      .gm_iag_lp_counts(gm_iag_lp_counts),
      .gm_lp_valid_q(gm_lp_valid_q),
      .gm_lp_owner_q(gm_lp_owner_q),
      .gm_lp_tag_q(gm_lp_tag_q),
      .gm_lp_alloc_q(gm_lp_alloc_q),
      .gm_lp_count_q(gm_lp_count_q),
      .gm_lp_dir_q(gm_lp_dir_q),
      .gm_lp_trip_q(gm_lp_trip_q),
      .gm_lp_conf_q(gm_lp_conf_q),
      .gm_lp_synced_q(gm_lp_synced_q),
      .gm_lp_exit_q(gm_lp_exit_q),
      .gm_lp_sure_q(gm_lp_sure_q),
      .gm_lp_fix_found_meta(gm_lp_fix_found_meta),
      .gm_lp_fix_found_ovr(gm_lp_fix_found_ovr),
      .gm_lp_fix_found_dir(gm_lp_fix_found_dir)
  );

  // the found entries are counted as hit slots are, from the count they were set back to
  reg [2*GM_LP_ENTRIES-1:0] gm_lp_found_we;
  reg [2*GM_LP_CNT_W-1:0] gm_lp_found_val;
  reg [GM_LP_MS_W-1:0] gm_lp_found_ms;
  reg [GM_LP_CNT_W-1:0] gm_lp_found_seen;
  reg [ENTRY_W-1:0] gm_lp_found_e;
  reg gm_lp_found_cont;

  always @(*) begin
    for (s = 0; s < 2; s = s + 1) begin
      gm_lp_found_ms = gm_lp_fix_found_meta[s*GM_LP_MS_W+:GM_LP_MS_W];
      gm_lp_found_seen = gm_lp_found_ms[GM_LP_MS_CNT_LSB+:GM_LP_CNT_W];
      gm_lp_found_e = {
        gm_lp_found_ms[GM_LP_MS_SET_LSB+:GM_LP_SET_W], gm_lp_found_ms[GM_LP_MS_WAY_LSB+:GM_LP_WAY_W]
      };
      gm_lp_found_cont = gm_iag_lp_fix_look_taken[s] == gm_lp_dir_q[gm_lp_found_e];
      gm_lp_found_val[s*GM_LP_CNT_W+:GM_LP_CNT_W] = !gm_iag_lp_fix_look_reach[s] ? gm_lp_found_seen :
          gm_lp_found_cont ? count_inc(gm_lp_found_seen) : {GM_LP_CNT_W{1'b0}};
      for (e = 0; e < GM_LP_ENTRIES; e = e + 1) begin
        gm_lp_found_we[s*GM_LP_ENTRIES+e] = gm_iag_lp_fix && gm_lp_found_ms[GM_LP_MS_HIT_BIT] &&
            (e[ENTRY_W-1:0] == gm_lp_found_e);
      end
    end
  end

  // training
  wire [1:0] gm_lp_trn_we_t;
  wire [2*ENTRY_W-1:0] gm_lp_trn_entry_t;
  wire [2*GM_LP_CNT_W-1:0] gm_lp_trn_trip_t;
  wire [2*GM_LP_CONF_W-1:0] gm_lp_trn_conf_t;
  wire [1:0] gm_lp_trn_synced_t;
  wire [1:0] gm_lp_trn_age_up_t;
  wire [1:0] gm_lp_trn_age_zero_t;
  wire [1:0] gm_lp_trn_learn_t;
  wire [1:0] gm_lp_trn_turn_t;
  wire [2*GM_LP_CNT_W-1:0] gm_lp_trn_seen_t;
  wire [1:0] gm_lp_desync_t;
  wire [2*ENTRY_W-1:0] gm_lp_desync_entry_t;
  wire gm_lp_new_t;
  wire [ENTRY_W-1:0] gm_lp_new_entry_t;
  wire [GM_OWNER_W-1:0] gm_lp_new_owner_t;
  wire [GM_LP_TAG_W-1:0] gm_lp_new_tag_t;
  wire gm_lp_new_dir_t;
  wire gm_lp_decay_t;
  wire gm_lp_take_t;
  wire [GM_LP_SET_W-1:0] gm_lp_decay_set_t;

  gm_lp_train u_train (
      .clk(clk),
      .rst_n(rst_n),
      .gm_lp_en(gm_lp_en),
      .gm_cfg_part_en(gm_cfg_part_en),
      .gm_lp_flush(gm_lp_flush),
      .gm_ghm_trn_lp_valid(gm_ghm_trn_lp_valid),
      .gm_ghm_trn_lp_rec(gm_ghm_trn_lp_rec),
      .gm_lp_valid_q(gm_lp_valid_q),
      .gm_lp_owner_q(gm_lp_owner_q),
      .gm_lp_tag_q(gm_lp_tag_q),
      .gm_lp_dir_q(gm_lp_dir_q),
      .gm_lp_trip_q(gm_lp_trip_q),
      .gm_lp_conf_q(gm_lp_conf_q),
      .gm_lp_age_q(gm_lp_age_q),
      .gm_lp_synced_q(gm_lp_synced_q),
      .gm_lp_alloc_q(gm_lp_alloc_q),
      .gm_lp_trn_we_t(gm_lp_trn_we_t),
      .gm_lp_trn_entry_t(gm_lp_trn_entry_t),
      .gm_lp_trn_trip_t(gm_lp_trn_trip_t),
      .gm_lp_trn_conf_t(gm_lp_trn_conf_t),
      .gm_lp_trn_synced_t(gm_lp_trn_synced_t),
      .gm_lp_trn_age_up_t(gm_lp_trn_age_up_t),
      .gm_lp_trn_age_zero_t(gm_lp_trn_age_zero_t),
      .gm_lp_trn_learn_t(gm_lp_trn_learn_t),
      .gm_lp_trn_turn_t(gm_lp_trn_turn_t),
      .gm_lp_trn_seen_t(gm_lp_trn_seen_t),
      .gm_lp_desync_t(gm_lp_desync_t),
      .gm_lp_desync_entry_t(gm_lp_desync_entry_t),
      .gm_lp_new_t(gm_lp_new_t),
      .gm_lp_new_entry_t(gm_lp_new_entry_t),
      .gm_lp_new_owner_t(gm_lp_new_owner_t),
      .gm_lp_new_tag_t(gm_lp_new_tag_t),
      .gm_lp_new_dir_t(gm_lp_new_dir_t),
      .gm_lp_decay_t(gm_lp_decay_t),
      .gm_lp_decay_set_t(gm_lp_decay_set_t),
      .gm_lp_take_t(gm_lp_take_t),
      .gm_lp_stat_ovr(gm_lp_stat_ovr),
      .gm_lp_stat_wrong(gm_lp_stat_wrong)
  );

  assign gm_lp_trn_ready = 1'b1;

  // training activity and the standing lookup, read by the checkers
  wire gm_lp_unused;
  assign gm_lp_unused = ^{
    gm_lp_take_t, gm_iag_lp_dinfo_valid, gm_iag_lp_dinfo, gm_lp_ovr_p0, gm_lp_dir_p0, gm_lp_meta_p0
  };

  // count sources other than the update: correction, then load
  // The misfetch lookup's entries are left out of the copy that the block lookup records,
  // because a misfetch selects no block in its repair cycle, and that keeps the misfetch
  // lookup off the record path.
  always @(*) begin
    for (e = 0; e < GM_LP_ENTRIES; e = e + 1) begin
      gm_lp_look_base[e*GM_LP_CNT_W+:GM_LP_CNT_W] = gm_lp_count_q[e*GM_LP_CNT_W+:GM_LP_CNT_W];
      if (gm_lp_fix_we[e]) begin
        gm_lp_look_base[e*GM_LP_CNT_W+:GM_LP_CNT_W] = gm_lp_fix_val[0+:GM_LP_CNT_W];
      end else if (gm_lp_fix_we[GM_LP_ENTRIES+e]) begin
        gm_lp_look_base[e*GM_LP_CNT_W+:GM_LP_CNT_W] = gm_lp_fix_val[GM_LP_CNT_W+:GM_LP_CNT_W];
      end else if (gm_iag_lp_load) begin
        gm_lp_look_base[e*GM_LP_CNT_W+:GM_LP_CNT_W] =
            gm_iag_lp_counts[e*GM_LP_CNT_W+:GM_LP_CNT_W];
      end

      gm_lp_base[e*GM_LP_CNT_W+:GM_LP_CNT_W] = gm_lp_look_base[e*GM_LP_CNT_W+:GM_LP_CNT_W];
      if (!gm_lp_fix_we[e] && !gm_lp_fix_we[GM_LP_ENTRIES+e]) begin
        if (gm_lp_found_we[e]) begin
          gm_lp_base[e*GM_LP_CNT_W+:GM_LP_CNT_W] = gm_lp_found_val[0+:GM_LP_CNT_W];
        end else if (gm_lp_found_we[GM_LP_ENTRIES+e]) begin
          gm_lp_base[e*GM_LP_CNT_W+:GM_LP_CNT_W] = gm_lp_found_val[GM_LP_CNT_W+:GM_LP_CNT_W];
        end
      end
    end
  end

  // A trip count learned from a record is the count seen plus one, so the exit bit of that
  // entry is the next count equal to the count seen. The three candidates are compared for
  // the two trained entries only, which keeps the training decision off the adders.
  reg [1:0] gm_lp_learn_base;
  reg [1:0] gm_lp_learn_inc;
  reg [1:0] gm_lp_learn_zero;
  reg [ENTRY_W-1:0] gm_lp_learn_e;
  reg [GM_LP_CNT_W-1:0] gm_lp_learn_seen;

  always @(*) begin
    for (s = 0; s < 2; s = s + 1) begin
      gm_lp_learn_e = gm_lp_trn_entry_t[s*ENTRY_W+:ENTRY_W];
      gm_lp_learn_seen = gm_lp_trn_seen_t[s*GM_LP_CNT_W+:GM_LP_CNT_W];
      gm_lp_learn_base[s] = gm_lp_base[gm_lp_learn_e*GM_LP_CNT_W+:GM_LP_CNT_W] == gm_lp_learn_seen;
      // the update lands on the restored count, so the learned exit compares that count too
      gm_lp_learn_inc[s] = next_equal(gm_lp_base[gm_lp_learn_e*GM_LP_CNT_W+:GM_LP_CNT_W],
                                      gm_lp_learn_seen);
      gm_lp_learn_zero[s] = gm_lp_learn_seen == {GM_LP_CNT_W{1'b0}};
    end
  end

  // next state of every entry
  reg [GM_LP_ENTRIES-1:0] gm_lp_valid_d;
  reg [GM_LP_ENTRIES*GM_OWNER_W-1:0] gm_lp_owner_d;
  reg [GM_LP_ENTRIES*GM_LP_TAG_W-1:0] gm_lp_tag_d;
  reg [GM_LP_ENTRIES-1:0] gm_lp_dir_d;
  reg [GM_LP_ENTRIES*GM_LP_CNT_W-1:0] gm_lp_trip_d;
  reg [GM_LP_ENTRIES*GM_LP_CONF_W-1:0] gm_lp_conf_d;
  reg [GM_LP_ENTRIES*GM_LP_AGE_W-1:0] gm_lp_age_d;
  reg [GM_LP_ENTRIES-1:0] gm_lp_synced_d;
  reg [GM_LP_ENTRIES*GM_LP_CNT_W-1:0] gm_lp_count_d;
  reg [GM_LP_ENTRIES*GM_LP_ALLOC_W-1:0] gm_lp_alloc_d;
  reg [GM_LP_ENTRIES-1:0] gm_lp_exit_d;
  reg [GM_LP_ENTRIES-1:0] gm_lp_sure_d;

  reg gm_lp_new_e;
  reg gm_lp_age_up_e;
  reg gm_lp_age_zero_e;
  reg gm_lp_turn_e;
  reg gm_lp_age_down_e;
  reg [GM_LP_AGE_W-1:0] gm_lp_age_e;
  reg [GM_LP_CNT_W-1:0] gm_lp_trip_e;
  reg [GM_LP_CONF_W-1:0] gm_lp_conf_e;
  reg [GM_LP_CNT_W-1:0] gm_lp_base_e;
  reg [GM_LP_CNT_W-1:0] gm_lp_inc_e;
  reg gm_lp_upd_e;
  reg gm_lp_cont_e;
  reg [GM_LP_CNT_W-1:0] gm_lp_old_trip_e;
  reg gm_lp_learn_e0;
  reg gm_lp_learn_e1;

  always @(*) begin
    for (e = 0; e < GM_LP_ENTRIES; e = e + 1) begin
      gm_lp_new_e = gm_lp_new_t && (gm_lp_new_entry_t == e[ENTRY_W-1:0]);

      // trip count, confidence and synced bit
      gm_lp_trip_e = gm_lp_trip_q[e*GM_LP_CNT_W+:GM_LP_CNT_W];
      gm_lp_conf_e = gm_lp_conf_q[e*GM_LP_CONF_W+:GM_LP_CONF_W];
      gm_lp_synced_d[e] = gm_lp_synced_q[e];
      gm_lp_old_trip_e = gm_lp_trip_e;
      gm_lp_age_up_e = 1'b0;
      gm_lp_age_zero_e = 1'b0;
      gm_lp_turn_e = 1'b0;
      gm_lp_learn_e0 = gm_lp_trn_we_t[0] && gm_lp_trn_learn_t[0] &&
          (gm_lp_trn_entry_t[0+:ENTRY_W] == e[ENTRY_W-1:0]);
      gm_lp_learn_e1 = gm_lp_trn_we_t[1] && gm_lp_trn_learn_t[1] &&
          (gm_lp_trn_entry_t[ENTRY_W+:ENTRY_W] == e[ENTRY_W-1:0]);
      for (s = 0; s < 2; s = s + 1) begin
        if (gm_lp_trn_we_t[s] && (gm_lp_trn_entry_t[s*ENTRY_W+:ENTRY_W] == e[ENTRY_W-1:0])) begin
          gm_lp_trip_e = gm_lp_trn_trip_t[s*GM_LP_CNT_W+:GM_LP_CNT_W];
          gm_lp_conf_e = gm_lp_trn_conf_t[s*GM_LP_CONF_W+:GM_LP_CONF_W];
          gm_lp_synced_d[e] = gm_lp_trn_synced_t[s];
          gm_lp_age_up_e = gm_lp_trn_age_up_t[s];
          gm_lp_age_zero_e = gm_lp_trn_age_zero_t[s];
          gm_lp_turn_e = gm_lp_trn_turn_t[s];
        end
      end

      // an entry whose branch ran uncounted waits for its next exit to sync again
      if ((gm_lp_desync_t[0] && (gm_lp_desync_entry_t[0+:ENTRY_W] == e[ENTRY_W-1:0])) ||
          (gm_lp_desync_t[1] && (gm_lp_desync_entry_t[ENTRY_W+:ENTRY_W] == e[ENTRY_W-1:0]))) begin
        gm_lp_synced_d[e] = 1'b0;
      end

      // age: a rise and a fall in one record cancel, and a confident entry does not fall
      gm_lp_age_e = gm_lp_age_q[e*GM_LP_AGE_W+:GM_LP_AGE_W];
      gm_lp_age_down_e = gm_lp_decay_t && (e[ENTRY_W-1:GM_LP_WAY_W] == gm_lp_decay_set_t) &&
          gm_lp_valid_q[e] && (gm_lp_age_e != {GM_LP_AGE_W{1'b0}}) &&
          !((gm_lp_conf_q[e*GM_LP_CONF_W+:GM_LP_CONF_W] == GM_LP_CONF_MAX) && gm_lp_synced_q[e]);
      if (gm_lp_age_up_e && !gm_lp_age_down_e && (gm_lp_age_e != GM_LP_AGE_MAX)) begin
        gm_lp_age_e = gm_lp_age_e + 1'b1;
      end else if (gm_lp_age_down_e && !gm_lp_age_up_e) begin
        gm_lp_age_e = gm_lp_age_e - 1'b1;
      end
      if (gm_lp_age_zero_e) begin
        gm_lp_age_e = {GM_LP_AGE_W{1'b0}};
      end

      // allocation replaces the whole entry
      gm_lp_valid_d[e] = gm_lp_valid_q[e];
      gm_lp_owner_d[e*GM_OWNER_W+:GM_OWNER_W] = gm_lp_owner_q[e*GM_OWNER_W+:GM_OWNER_W];
      gm_lp_tag_d[e*GM_LP_TAG_W+:GM_LP_TAG_W] = gm_lp_tag_q[e*GM_LP_TAG_W+:GM_LP_TAG_W];
      gm_lp_dir_d[e] = gm_lp_dir_q[e] ^ gm_lp_turn_e;
      gm_lp_alloc_d[e*GM_LP_ALLOC_W+:GM_LP_ALLOC_W] = gm_lp_alloc_q[e*GM_LP_ALLOC_W+:GM_LP_ALLOC_W];
      if (gm_lp_new_e) begin
        gm_lp_valid_d[e] = 1'b1;
        gm_lp_owner_d[e*GM_OWNER_W+:GM_OWNER_W] = gm_lp_new_owner_t;
        gm_lp_tag_d[e*GM_LP_TAG_W+:GM_LP_TAG_W] = gm_lp_new_tag_t;
        gm_lp_dir_d[e] = gm_lp_new_dir_t;
        gm_lp_alloc_d[e*GM_LP_ALLOC_W+:GM_LP_ALLOC_W] = gm_lp_next_alloc_q;
        gm_lp_synced_d[e] = 1'b0;
        gm_lp_age_e = GM_LP_AGE_NEW;
      end
      if (gm_lp_flush) begin
        gm_lp_valid_d[e] = 1'b0;
      end
      gm_lp_trip_d[e*GM_LP_CNT_W+:GM_LP_CNT_W] = gm_lp_new_e ? {GM_LP_CNT_W{1'b0}} : gm_lp_trip_e;
      gm_lp_conf_d[e*GM_LP_CONF_W+:GM_LP_CONF_W] = gm_lp_new_e ? {GM_LP_CONF_W{1'b0}} :
          gm_lp_conf_e;
      gm_lp_age_d[e*GM_LP_AGE_W+:GM_LP_AGE_W] = gm_lp_age_e;

      // count: correction or load, then the speculative update, and allocation over all
      gm_lp_base_e = gm_lp_base[e*GM_LP_CNT_W+:GM_LP_CNT_W];

      // The update comes late in the cycle, so its two outcomes and their compare bits are
      // formed beside the other sources and chosen last.
      // the update of the corrected block's successor lands on the loaded and corrected count
      gm_lp_inc_e = count_inc(gm_lp_base_e);
      gm_lp_upd_e = (gm_lp_upd[0] && (gm_lp_entry0_p0 == e[ENTRY_W-1:0])) ||
          (gm_lp_upd[1] && (gm_lp_entry1_p0 == e[ENTRY_W-1:0]));
      gm_lp_cont_e = (gm_lp_upd[0] && (gm_lp_entry0_p0 == e[ENTRY_W-1:0])) ? gm_lp_upd_cont[0] :
          gm_lp_upd_cont[1];
      if (gm_lp_upd_e) begin
        gm_lp_count_d[e*GM_LP_CNT_W+:GM_LP_CNT_W] = gm_lp_cont_e ? gm_lp_inc_e :
            {GM_LP_CNT_W{1'b0}};
        if (gm_lp_learn_e0) begin
          gm_lp_exit_d[e] = gm_lp_cont_e ? gm_lp_learn_inc[0] : gm_lp_learn_zero[0];
        end else if (gm_lp_learn_e1) begin
          gm_lp_exit_d[e] = gm_lp_cont_e ? gm_lp_learn_inc[1] : gm_lp_learn_zero[1];
        end else begin
          gm_lp_exit_d[e] = gm_lp_cont_e ? near_exit_next(gm_lp_base_e, gm_lp_old_trip_e) :
              near_exit({GM_LP_CNT_W{1'b0}}, gm_lp_old_trip_e);
        end
        gm_lp_sure_d[e] = (gm_lp_conf_e == GM_LP_CONF_MAX) && gm_lp_synced_d[e] &&
            (!gm_lp_cont_e || (gm_lp_base_e[GM_LP_CNT_W-1:1] != GM_LP_CNT_MAX[GM_LP_CNT_W-1:1]));
      end else begin
        gm_lp_count_d[e*GM_LP_CNT_W+:GM_LP_CNT_W] = gm_lp_base_e;
        if (gm_lp_learn_e0) begin
          gm_lp_exit_d[e] = gm_lp_learn_base[0];
        end else if (gm_lp_learn_e1) begin
          gm_lp_exit_d[e] = gm_lp_learn_base[1];
        end else begin
          gm_lp_exit_d[e] = near_exit(gm_lp_base_e, gm_lp_old_trip_e);
        end
        gm_lp_sure_d[e] = (gm_lp_conf_e == GM_LP_CONF_MAX) && gm_lp_synced_d[e] &&
            (gm_lp_base_e != GM_LP_CNT_MAX);
      end

      // a turned entry has trip count zero, so it is never at its exit
      if (gm_lp_turn_e) begin
        gm_lp_exit_d[e] = 1'b0;
      end

      // a new entry has count and trip count zero and no confidence, so both bits are clear
      if (gm_lp_new_e) begin
        gm_lp_count_d[e*GM_LP_CNT_W+:GM_LP_CNT_W] = {GM_LP_CNT_W{1'b0}};
        gm_lp_exit_d[e] = 1'b0;
        gm_lp_sure_d[e] = 1'b0;
      end
    end
  end

  // state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_lp_valid_q <= {GM_LP_ENTRIES{1'b0}};
      gm_lp_owner_q <= {(GM_LP_ENTRIES * GM_OWNER_W) {1'b0}};
      gm_lp_tag_q <= {(GM_LP_ENTRIES * GM_LP_TAG_W) {1'b0}};
      gm_lp_dir_q <= {GM_LP_ENTRIES{1'b0}};
      gm_lp_trip_q <= {(GM_LP_ENTRIES * GM_LP_CNT_W) {1'b0}};
      gm_lp_conf_q <= {(GM_LP_ENTRIES * GM_LP_CONF_W) {1'b0}};
      gm_lp_age_q <= {(GM_LP_ENTRIES * GM_LP_AGE_W) {1'b0}};
      gm_lp_synced_q <= {GM_LP_ENTRIES{1'b0}};
      gm_lp_count_q <= {(GM_LP_ENTRIES * GM_LP_CNT_W) {1'b0}};
      gm_lp_alloc_q <= {(GM_LP_ENTRIES * GM_LP_ALLOC_W) {1'b0}};
      gm_lp_exit_q <= {GM_LP_ENTRIES{1'b0}};
      gm_lp_sure_q <= {GM_LP_ENTRIES{1'b0}};
      gm_lp_next_alloc_q <= {GM_LP_ALLOC_W{1'b0}};
    end else begin
      gm_lp_valid_q <= gm_lp_valid_d;
      gm_lp_owner_q <= gm_lp_owner_d;
      gm_lp_tag_q <= gm_lp_tag_d;
      gm_lp_dir_q <= gm_lp_dir_d;
      gm_lp_trip_q <= gm_lp_trip_d;
      gm_lp_conf_q <= gm_lp_conf_d;
      gm_lp_age_q <= gm_lp_age_d;
      gm_lp_synced_q <= gm_lp_synced_d;
      gm_lp_count_q <= gm_lp_count_d;
      gm_lp_alloc_q <= gm_lp_alloc_d;
      gm_lp_exit_q <= gm_lp_exit_d;
      gm_lp_sure_q <= gm_lp_sure_d;
      if (gm_lp_new_t) begin
        gm_lp_next_alloc_q <= gm_lp_next_alloc_q + 1'b1;
      end
    end
  end

endmodule
