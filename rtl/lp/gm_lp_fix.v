module gm_lp_fix (
    gm_lp_en,
    gm_cfg_part_en,
    gm_iag_lp_fix_pc,
    gm_iag_lp_fix_owner,
    gm_iag_lp_fix_look,
    gm_iag_lp_fix_look_off,
    gm_iag_lp_load,
    gm_iag_lp_counts,
    gm_lp_valid_q,
    gm_lp_owner_q,
    gm_lp_tag_q,
    gm_lp_alloc_q,
    gm_lp_count_q,
    gm_lp_dir_q,
    gm_lp_trip_q,
    gm_lp_conf_q,
    gm_lp_synced_q,
    gm_lp_exit_q,
    gm_lp_sure_q,
    gm_lp_fix_found_meta,
    gm_lp_fix_found_ovr,
    gm_lp_fix_found_dir
);

  `include "gm_defs.vh"

  localparam integer ENTRY_W = GM_LP_SET_W + GM_LP_WAY_W;

  input gm_lp_en;
  input gm_cfg_part_en;
  input [GM_VA_W-1:0] gm_iag_lp_fix_pc;
  input [GM_OWNER_W-1:0] gm_iag_lp_fix_owner;
  input [1:0] gm_iag_lp_fix_look;
  input [2*GM_HW_OFF_W-1:0] gm_iag_lp_fix_look_off;
  input gm_iag_lp_load;
  input [GM_LP_SNAP_W-1:0] gm_iag_lp_counts;
  input [GM_LP_ENTRIES-1:0] gm_lp_valid_q;
  input [GM_LP_ENTRIES*GM_OWNER_W-1:0] gm_lp_owner_q;
  input [GM_LP_ENTRIES*GM_LP_TAG_W-1:0] gm_lp_tag_q;
  input [GM_LP_ENTRIES*GM_LP_ALLOC_W-1:0] gm_lp_alloc_q;
  input [GM_LP_ENTRIES*GM_LP_CNT_W-1:0] gm_lp_count_q;
  input [GM_LP_ENTRIES-1:0] gm_lp_dir_q;
  input [GM_LP_ENTRIES*GM_LP_CNT_W-1:0] gm_lp_trip_q;
  input [GM_LP_ENTRIES*GM_LP_CONF_W-1:0] gm_lp_conf_q;
  input [GM_LP_ENTRIES-1:0] gm_lp_synced_q;
  input [GM_LP_ENTRIES-1:0] gm_lp_exit_q;
  input [GM_LP_ENTRIES-1:0] gm_lp_sure_q;
  output reg [GM_LP_META_W-1:0] gm_lp_fix_found_meta;
  output reg [1:0] gm_lp_fix_found_ovr;
  output reg [1:0] gm_lp_fix_found_dir;

  integer s;
  integer w;
  integer e;

  // set and tag of each corrected slot
  wire [2*GM_LP_SET_W-1:0] gm_lp_fix_set;
  wire [2*GM_LP_TAG_W-1:0] gm_lp_fix_tag;

  genvar g;
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_index
      gm_lp_index u_index (
          .gm_lp_pc (gm_iag_lp_fix_pc),
          .gm_lp_off(gm_iag_lp_fix_look_off[g*GM_HW_OFF_W+:GM_HW_OFF_W]),
          .gm_lp_set(gm_lp_fix_set[g*GM_LP_SET_W+:GM_LP_SET_W]),
          .gm_lp_tag(gm_lp_fix_tag[g*GM_LP_TAG_W+:GM_LP_TAG_W])
      );
    end
  endgenerate

  // the count the restart sets the entry to before its correction
  wire [GM_LP_SNAP_W-1:0] gm_lp_fix_base;

  assign gm_lp_fix_base = gm_iag_lp_load ? gm_iag_lp_counts : gm_lp_count_q;

  // Override and exit bits at that count are formed for every entry beside the tag compare,
  // because the loaded counts and the lookup arrive together. Without a load they are the
  // registered lookup bits.
  reg [GM_LP_ENTRIES-1:0] gm_lp_fix_exit_e;
  reg [GM_LP_ENTRIES-1:0] gm_lp_fix_sure_e;
  reg [  GM_LP_CNT_W-1:0] gm_lp_fix_load_cnt;
  reg [  GM_LP_CNT_W-1:0] gm_lp_fix_trip;

  always @(*) begin
    for (e = 0; e < GM_LP_ENTRIES; e = e + 1) begin
      gm_lp_fix_load_cnt = gm_iag_lp_counts[e*GM_LP_CNT_W+:GM_LP_CNT_W];
      gm_lp_fix_trip = gm_lp_trip_q[e*GM_LP_CNT_W+:GM_LP_CNT_W];
      gm_lp_fix_exit_e[e] = gm_lp_exit_q[e];
      gm_lp_fix_sure_e[e] = gm_lp_sure_q[e];
      if (gm_iag_lp_load) begin
        gm_lp_fix_exit_e[e] = (gm_lp_fix_trip != {GM_LP_CNT_W{1'b0}}) &&
            (gm_lp_fix_load_cnt == gm_lp_fix_trip - 1'b1);
        gm_lp_fix_sure_e[e] =
            (gm_lp_conf_q[e*GM_LP_CONF_W+:GM_LP_CONF_W] == GM_LP_CONF_MAX) &&
            gm_lp_synced_q[e] && (gm_lp_fix_load_cnt != GM_LP_CNT_MAX);
      end
    end
  end

  // every entry against each slot's tag, then the set picks four compare bits
  reg [2*GM_LP_ENTRIES-1:0] gm_lp_fix_tag_hit;

  always @(*) begin
    for (s = 0; s < 2; s = s + 1) begin
      for (e = 0; e < GM_LP_ENTRIES; e = e + 1) begin
        gm_lp_fix_tag_hit[s*GM_LP_ENTRIES+e] = gm_lp_valid_q[e] &&
            (gm_lp_tag_q[e*GM_LP_TAG_W+:GM_LP_TAG_W] == gm_lp_fix_tag[s*GM_LP_TAG_W+:GM_LP_TAG_W]) &&
            (!gm_cfg_part_en || (gm_lp_owner_q[e*GM_OWNER_W+:GM_OWNER_W] == gm_iag_lp_fix_owner));
      end
    end
  end

  // lowest matching way of each slot's set
  reg [ENTRY_W-1:0] gm_lp_fix_e;
  reg [ENTRY_W-1:0] gm_lp_fix_hit_e;
  reg gm_lp_fix_hit;
  reg [GM_LP_WAYS-1:0] gm_lp_fix_first;
  reg [GM_LP_ENTRIES-1:0] gm_lp_fix_slot_hit;
  reg gm_lp_fix_ovr;
  reg gm_lp_fix_dir;
  reg [GM_LP_ALLOC_W-1:0] gm_lp_fix_alloc;
  reg [GM_LP_CNT_W-1:0] gm_lp_fix_seen;

  always @(*) begin
    gm_lp_fix_found_meta = {GM_LP_META_W{1'b0}};
    gm_lp_fix_found_ovr  = 2'b00;
    gm_lp_fix_found_dir  = 2'b00;
    for (s = 0; s < 2; s = s + 1) begin
      gm_lp_fix_hit = 1'b0;
      gm_lp_fix_hit_e = {ENTRY_W{1'b0}};
      gm_lp_fix_first = {GM_LP_WAYS{1'b0}};
      gm_lp_fix_slot_hit = gm_lp_fix_tag_hit[s*GM_LP_ENTRIES+:GM_LP_ENTRIES];
      for (w = GM_LP_WAYS - 1; w >= 0; w = w - 1) begin
        gm_lp_fix_e = {gm_lp_fix_set[s*GM_LP_SET_W+:GM_LP_SET_W], w[GM_LP_WAY_W-1:0]};
        if (gm_lp_fix_slot_hit[gm_lp_fix_e]) begin
          gm_lp_fix_hit = 1'b1;
          gm_lp_fix_hit_e = gm_lp_fix_e;
          gm_lp_fix_first = {GM_LP_WAYS{1'b0}};
          gm_lp_fix_first[w] = 1'b1;
        end
      end

      // Override, direction, number and count are an and-or of the first matching way over
      // fields that the set selects early, so the way compare comes last.
      gm_lp_fix_ovr   = 1'b0;
      gm_lp_fix_dir   = 1'b0;
      gm_lp_fix_alloc = {GM_LP_ALLOC_W{1'b0}};
      gm_lp_fix_seen  = {GM_LP_CNT_W{1'b0}};
      for (w = 0; w < GM_LP_WAYS; w = w + 1) begin
        gm_lp_fix_e = {gm_lp_fix_set[s*GM_LP_SET_W+:GM_LP_SET_W], w[GM_LP_WAY_W-1:0]};
        gm_lp_fix_ovr = gm_lp_fix_ovr || (gm_lp_fix_first[w] && gm_lp_fix_sure_e[gm_lp_fix_e]);
        gm_lp_fix_dir = gm_lp_fix_dir ||
            (gm_lp_fix_first[w] && (gm_lp_dir_q[gm_lp_fix_e] ^ gm_lp_fix_exit_e[gm_lp_fix_e]));
        gm_lp_fix_alloc = gm_lp_fix_alloc |
            ({GM_LP_ALLOC_W{gm_lp_fix_first[w]}} &
             gm_lp_alloc_q[gm_lp_fix_e*GM_LP_ALLOC_W+:GM_LP_ALLOC_W]);
        gm_lp_fix_seen = gm_lp_fix_seen |
            ({GM_LP_CNT_W{gm_lp_fix_first[w]}} & gm_lp_fix_base[gm_lp_fix_e*GM_LP_CNT_W+:GM_LP_CNT_W]);
      end

      if (gm_lp_en && gm_iag_lp_fix_look[s] && gm_lp_fix_hit) begin
        gm_lp_fix_found_ovr[s] = gm_lp_fix_ovr;
        gm_lp_fix_found_dir[s] = gm_lp_fix_dir;
        gm_lp_fix_found_meta[s*GM_LP_MS_W+GM_LP_MS_HIT_BIT] = 1'b1;
        gm_lp_fix_found_meta[s*GM_LP_MS_W+GM_LP_MS_OVR_BIT] = gm_lp_fix_ovr;
        gm_lp_fix_found_meta[s*GM_LP_MS_W+GM_LP_MS_WAY_LSB+:GM_LP_WAY_W] =
            gm_lp_fix_hit_e[GM_LP_WAY_W-1:0];
        gm_lp_fix_found_meta[s*GM_LP_MS_W+GM_LP_MS_OFF_LSB+:GM_HW_OFF_W] =
            gm_iag_lp_fix_look_off[s*GM_HW_OFF_W+:GM_HW_OFF_W];
        gm_lp_fix_found_meta[s*GM_LP_MS_W+GM_LP_MS_ALLOC_LSB+:GM_LP_ALLOC_W] = gm_lp_fix_alloc;
        gm_lp_fix_found_meta[s*GM_LP_MS_W+GM_LP_MS_CNT_LSB+:GM_LP_CNT_W] = gm_lp_fix_seen;
        gm_lp_fix_found_meta[s*GM_LP_MS_W+GM_LP_MS_SET_LSB+:GM_LP_SET_W] =
            gm_lp_fix_hit_e[ENTRY_W-1:GM_LP_WAY_W];
      end
    end
  end

endmodule
