module gm_lp_train (
    clk,
    rst_n,
    gm_lp_en,
    gm_cfg_part_en,
    gm_lp_flush,
    gm_ghm_trn_lp_valid,
    gm_ghm_trn_lp_rec,
    gm_lp_valid_q,
    gm_lp_owner_q,
    gm_lp_tag_q,
    gm_lp_dir_q,
    gm_lp_trip_q,
    gm_lp_conf_q,
    gm_lp_age_q,
    gm_lp_synced_q,
    gm_lp_alloc_q,
    gm_lp_trn_we_t,
    gm_lp_trn_entry_t,
    gm_lp_trn_trip_t,
    gm_lp_trn_conf_t,
    gm_lp_trn_synced_t,
    gm_lp_trn_age_up_t,
    gm_lp_trn_age_zero_t,
    gm_lp_trn_learn_t,
    gm_lp_trn_turn_t,
    gm_lp_trn_seen_t,
    gm_lp_desync_t,
    gm_lp_desync_entry_t,
    gm_lp_new_t,
    gm_lp_new_entry_t,
    gm_lp_new_owner_t,
    gm_lp_new_tag_t,
    gm_lp_new_dir_t,
    gm_lp_decay_t,
    gm_lp_decay_set_t,
    gm_lp_take_t,
    gm_lp_stat_ovr,
    gm_lp_stat_wrong
);

  `include "gm_defs.vh"

  localparam integer ENTRY_W = GM_LP_SET_W + GM_LP_WAY_W;

  input clk;
  input rst_n;
  input gm_lp_en;
  input gm_cfg_part_en;
  input gm_lp_flush;
  input gm_ghm_trn_lp_valid;
  input [GM_TR_W-1:0] gm_ghm_trn_lp_rec;
  input [GM_LP_ENTRIES-1:0] gm_lp_valid_q;
  input [GM_LP_ENTRIES*GM_OWNER_W-1:0] gm_lp_owner_q;
  input [GM_LP_ENTRIES*GM_LP_TAG_W-1:0] gm_lp_tag_q;
  input [GM_LP_ENTRIES-1:0] gm_lp_dir_q;
  input [GM_LP_ENTRIES*GM_LP_CNT_W-1:0] gm_lp_trip_q;
  input [GM_LP_ENTRIES*GM_LP_CONF_W-1:0] gm_lp_conf_q;
  input [GM_LP_ENTRIES*GM_LP_AGE_W-1:0] gm_lp_age_q;
  input [GM_LP_ENTRIES-1:0] gm_lp_synced_q;
  input [GM_LP_ENTRIES*GM_LP_ALLOC_W-1:0] gm_lp_alloc_q;
  output reg [1:0] gm_lp_trn_we_t;
  output [2*ENTRY_W-1:0] gm_lp_trn_entry_t;
  output reg [2*GM_LP_CNT_W-1:0] gm_lp_trn_trip_t;
  output reg [2*GM_LP_CONF_W-1:0] gm_lp_trn_conf_t;
  output reg [1:0] gm_lp_trn_synced_t;
  output reg [1:0] gm_lp_trn_age_up_t;
  output reg [1:0] gm_lp_trn_age_zero_t;
  output reg [1:0] gm_lp_trn_learn_t;
  output reg [1:0] gm_lp_trn_turn_t;
  output reg [2*GM_LP_CNT_W-1:0] gm_lp_trn_seen_t;
  output [1:0] gm_lp_desync_t;
  output [2*ENTRY_W-1:0] gm_lp_desync_entry_t;
  output gm_lp_new_t;
  output [ENTRY_W-1:0] gm_lp_new_entry_t;
  output [GM_OWNER_W-1:0] gm_lp_new_owner_t;
  output [GM_LP_TAG_W-1:0] gm_lp_new_tag_t;
  output gm_lp_new_dir_t;
  output gm_lp_decay_t;
  output [GM_LP_SET_W-1:0] gm_lp_decay_set_t;
  output gm_lp_take_t;
  output [1:0] gm_lp_stat_ovr;
  output [1:0] gm_lp_stat_wrong;

  integer s;
  integer w;

  // status of the record taken in this cycle
  reg [1:0] gm_lp_in_ovr;
  wire [1:0] gm_lp_in_rvalid;
  wire [1:0] gm_lp_in_wrong;

  always @(*) begin
    for (s = 0; s < 2; s = s + 1) begin
      gm_lp_in_ovr[s] = gm_ghm_trn_lp_rec[GM_TR_LPM_LSB+s*GM_LP_MS_W+GM_LP_MS_OVR_BIT];
    end
  end

  assign gm_lp_in_rvalid = gm_ghm_trn_lp_rec[GM_TR_RVALID_LSB+:2];
  assign gm_lp_in_wrong = gm_ghm_trn_lp_rec[GM_TR_RTAKEN_LSB+:2] ^
      gm_ghm_trn_lp_rec[GM_TR_PTAKEN_LSB+:2];
  // a misfetch correction can give an overridden slot to another kind of branch, which is not counted
  reg [1:0] gm_lp_in_cond;

  always @(*) begin
    for (s = 0; s < 2; s = s + 1) begin
      gm_lp_in_cond[s] = gm_ghm_trn_lp_rec[GM_TR_PDIV_BIT] &&
          gm_ghm_trn_lp_rec[GM_TR_PDI_LSB+s*GM_SLOT_W+GM_SLOT_VALID_BIT] &&
          (gm_ghm_trn_lp_rec[GM_TR_PDI_LSB+s*GM_SLOT_W+GM_SLOT_TYPE_LSB+:GM_TYPE_W] == GM_TYPE_COND);
    end
  end

  assign gm_lp_stat_ovr = {2{gm_ghm_trn_lp_valid}} & gm_lp_in_ovr & gm_lp_in_rvalid & gm_lp_in_cond;
  assign gm_lp_stat_wrong = gm_lp_stat_ovr & gm_lp_in_wrong;

  // branch address of each slot from the predecoded offset, formed before the register
  wire [2*GM_LP_SET_W-1:0] gm_lp_in_set;
  wire [2*GM_LP_TAG_W-1:0] gm_lp_in_tag;

  genvar g;
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_index
      gm_lp_index u_index (
          .gm_lp_pc (gm_ghm_trn_lp_rec[GM_TR_PC_LSB+:GM_VA_W]),
          .gm_lp_off(gm_ghm_trn_lp_rec[GM_TR_PDI_LSB+g*GM_SLOT_W+GM_SLOT_OFF_LSB+:GM_HW_OFF_W]),
          .gm_lp_set(gm_lp_in_set[g*GM_LP_SET_W+:GM_LP_SET_W]),
          .gm_lp_tag(gm_lp_in_tag[g*GM_LP_TAG_W+:GM_LP_TAG_W])
      );
    end
  endgenerate

  // the branch's own entry, searched when the record is taken
  // The set is compared as it will stand after this cycle's training, so an allocation made at
  // this edge is seen by the next record of the same branch.
  wire [GM_OWNER_W-1:0] gm_lp_in_owner;
  reg [1:0] gm_lp_in_own;
  reg [2*GM_LP_WAY_W-1:0] gm_lp_in_own_way;
  reg [ENTRY_W-1:0] gm_lp_in_e;
  reg gm_lp_in_new_e;
  reg gm_lp_in_match;

  assign gm_lp_in_owner = gm_ghm_trn_lp_rec[GM_TR_OWNER_LSB+:GM_OWNER_W];

  always @(*) begin
    for (s = 0; s < 2; s = s + 1) begin
      gm_lp_in_own[s] = 1'b0;
      gm_lp_in_own_way[s*GM_LP_WAY_W+:GM_LP_WAY_W] = {GM_LP_WAY_W{1'b0}};
      for (w = GM_LP_WAYS - 1; w >= 0; w = w - 1) begin
        gm_lp_in_e = {gm_lp_in_set[s*GM_LP_SET_W+:GM_LP_SET_W], w[GM_LP_WAY_W-1:0]};
        gm_lp_in_new_e = gm_lp_new_t && (gm_lp_new_entry_t == gm_lp_in_e);
        if (gm_lp_in_new_e) begin
          gm_lp_in_match = (gm_lp_new_tag_t == gm_lp_in_tag[s*GM_LP_TAG_W+:GM_LP_TAG_W]) &&
              (!gm_cfg_part_en || (gm_lp_new_owner_t == gm_lp_in_owner));
        end else begin
          gm_lp_in_match = gm_lp_valid_q[gm_lp_in_e] &&
              (gm_lp_tag_q[gm_lp_in_e*GM_LP_TAG_W+:GM_LP_TAG_W] ==
               gm_lp_in_tag[s*GM_LP_TAG_W+:GM_LP_TAG_W]) &&
              (!gm_cfg_part_en ||
               (gm_lp_owner_q[gm_lp_in_e*GM_OWNER_W+:GM_OWNER_W] == gm_lp_in_owner));
        end
        if (gm_lp_in_match) begin
          gm_lp_in_own[s] = 1'b1;
          gm_lp_in_own_way[s*GM_LP_WAY_W+:GM_LP_WAY_W] = w[GM_LP_WAY_W-1:0];
        end
      end
    end
  end

  // record register
  // The queue drives the record through its read mux, so the record is registered and trains
  // at the end of the next cycle. A record taken in a flush cycle is dropped here.
  localparam integer KEEP_W = 2 * (GM_LP_SET_W + GM_LP_TAG_W) + GM_DINFO_W + 1 + 4 * 2 + GM_OWNER_W +
      GM_LP_META_W + 2 + 2 * GM_LP_WAY_W;

  reg gm_lp_rec_valid_q;
  reg [KEEP_W-1:0] gm_lp_rec_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_lp_rec_valid_q <= 1'b0;
    end else begin
      gm_lp_rec_valid_q <= gm_ghm_trn_lp_valid && !gm_lp_flush;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_lp_rec_q <= {KEEP_W{1'b0}};
    end else if (gm_ghm_trn_lp_valid) begin
      gm_lp_rec_q <= {
        gm_lp_in_own_way,
        gm_lp_in_own,
        gm_ghm_trn_lp_rec[GM_TR_LPM_LSB+:GM_LP_META_W],
        gm_ghm_trn_lp_rec[GM_TR_CBPM_LSB+GM_CBP_META_TAKEN_LSB+:2],
        gm_ghm_trn_lp_rec[GM_TR_OWNER_LSB+:GM_OWNER_W],
        gm_ghm_trn_lp_rec[GM_TR_RVALID_LSB+:2],
        gm_ghm_trn_lp_rec[GM_TR_RTAKEN_LSB+:2],
        gm_ghm_trn_lp_rec[GM_TR_PTAKEN_LSB+:2],
        gm_ghm_trn_lp_rec[GM_TR_PDIV_BIT],
        gm_ghm_trn_lp_rec[GM_TR_PDI_LSB+:GM_DINFO_W],
        gm_lp_in_tag,
        gm_lp_in_set
      };
    end
  end

  // record fields
  wire [2*GM_LP_SET_W-1:0] gm_lp_set_t;
  wire [2*GM_LP_TAG_W-1:0] gm_lp_tag_t;
  wire [GM_DINFO_W-1:0] gm_lp_pdi_t;
  wire gm_lp_pdiv_t;
  wire [1:0] gm_lp_ptaken_t;
  wire [1:0] gm_lp_rtaken_t;
  wire [1:0] gm_lp_rvalid_t;
  wire [GM_OWNER_W-1:0] gm_lp_owner_t;
  wire [1:0] gm_lp_cbp_taken_t;
  wire [GM_LP_META_W-1:0] gm_lp_meta_t;
  wire [1:0] gm_lp_own_t;
  wire [2*GM_LP_WAY_W-1:0] gm_lp_own_way_t;
  wire gm_lp_take_t;

  assign {gm_lp_own_way_t, gm_lp_own_t, gm_lp_meta_t, gm_lp_cbp_taken_t, gm_lp_owner_t, gm_lp_rvalid_t, gm_lp_rtaken_t,
          gm_lp_ptaken_t, gm_lp_pdiv_t, gm_lp_pdi_t, gm_lp_tag_t, gm_lp_set_t} = gm_lp_rec_q;
  assign gm_lp_take_t = gm_lp_rec_valid_q && gm_lp_en && !gm_lp_flush;

  reg [1:0] gm_lp_ovr_t;

  always @(*) begin
    for (s = 0; s < 2; s = s + 1) begin
      gm_lp_ovr_t[s] = gm_lp_meta_t[s*GM_LP_MS_W+GM_LP_MS_OVR_BIT];
    end
  end

  // resolved conditional slots
  reg [1:0] gm_lp_cond_t;
  reg [1:0] gm_lp_hit_t;
  reg [1:0] gm_lp_same_off_t;
  reg [GM_SLOT_W-1:0] gm_lp_slot_t;

  always @(*) begin
    for (s = 0; s < 2; s = s + 1) begin
      gm_lp_slot_t = gm_lp_pdi_t[s*GM_SLOT_W+:GM_SLOT_W];
      gm_lp_cond_t[s] = gm_lp_pdiv_t && gm_lp_rvalid_t[s] && gm_lp_slot_t[GM_SLOT_VALID_BIT] &&
          (gm_lp_slot_t[GM_SLOT_TYPE_LSB+:GM_TYPE_W] == GM_TYPE_COND);
      gm_lp_hit_t[s] = gm_lp_meta_t[s*GM_LP_MS_W+GM_LP_MS_HIT_BIT];
      gm_lp_same_off_t[s] = gm_lp_meta_t[s*GM_LP_MS_W+GM_LP_MS_OFF_LSB+:GM_HW_OFF_W] ==
          gm_lp_slot_t[GM_SLOT_OFF_LSB+:GM_HW_OFF_W];
    end
  end

  // training of hit entries
  reg [ENTRY_W-1:0] gm_lp_entry_t[0:1];
  reg [GM_LP_ALLOC_W-1:0] gm_lp_seen_alloc_t;
  reg [GM_LP_CNT_W-1:0] gm_lp_seen_cnt_t;
  reg [GM_LP_CNT_W:0] gm_lp_trip_run_t;
  reg [GM_LP_CNT_W-1:0] gm_lp_cur_trip_t;
  reg [GM_LP_CONF_W-1:0] gm_lp_cur_conf_t;
  reg gm_lp_cur_synced_t;
  reg gm_lp_cur_dir_t;
  reg gm_lp_match_t;

  always @(*) begin
    for (s = 0; s < 2; s = s + 1) begin
      gm_lp_entry_t[s] = {
        gm_lp_meta_t[s*GM_LP_MS_W+GM_LP_MS_SET_LSB+:GM_LP_SET_W],
        gm_lp_meta_t[s*GM_LP_MS_W+GM_LP_MS_WAY_LSB+:GM_LP_WAY_W]
      };
      gm_lp_seen_alloc_t = gm_lp_meta_t[s*GM_LP_MS_W+GM_LP_MS_ALLOC_LSB+:GM_LP_ALLOC_W];
      gm_lp_seen_cnt_t = gm_lp_meta_t[s*GM_LP_MS_W+GM_LP_MS_CNT_LSB+:GM_LP_CNT_W];
      gm_lp_trip_run_t = {1'b0, gm_lp_seen_cnt_t} + 1'b1;
      gm_lp_cur_trip_t = gm_lp_trip_q[gm_lp_entry_t[s]*GM_LP_CNT_W+:GM_LP_CNT_W];
      gm_lp_cur_conf_t = gm_lp_conf_q[gm_lp_entry_t[s]*GM_LP_CONF_W+:GM_LP_CONF_W];
      gm_lp_cur_synced_t = gm_lp_synced_q[gm_lp_entry_t[s]];
      gm_lp_cur_dir_t = gm_lp_dir_q[gm_lp_entry_t[s]];
      gm_lp_match_t = gm_lp_valid_q[gm_lp_entry_t[s]] &&
          (gm_lp_alloc_q[gm_lp_entry_t[s]*GM_LP_ALLOC_W+:GM_LP_ALLOC_W] == gm_lp_seen_alloc_t) &&
          (!gm_cfg_part_en ||
           (gm_lp_owner_q[gm_lp_entry_t[s]*GM_OWNER_W+:GM_OWNER_W] == gm_lp_owner_t));
      gm_lp_trn_we_t[s] = gm_lp_take_t && gm_lp_cond_t[s] && gm_lp_hit_t[s] &&
          gm_lp_same_off_t[s] && gm_lp_match_t;

      gm_lp_trn_trip_t[s*GM_LP_CNT_W+:GM_LP_CNT_W] = gm_lp_cur_trip_t;
      gm_lp_trn_conf_t[s*GM_LP_CONF_W+:GM_LP_CONF_W] = gm_lp_cur_conf_t;
      gm_lp_trn_synced_t[s] = gm_lp_cur_synced_t;
      gm_lp_trn_learn_t[s] = 1'b0;
      gm_lp_trn_turn_t[s] = 1'b0;
      gm_lp_trn_seen_t[s*GM_LP_CNT_W+:GM_LP_CNT_W] = gm_lp_seen_cnt_t;
      if (gm_lp_rtaken_t[s] == gm_lp_cur_dir_t) begin
        // continued at or past the trip count
        if (gm_lp_cur_synced_t && (gm_lp_trip_run_t >= {1'b0, gm_lp_cur_trip_t})) begin
          gm_lp_trn_conf_t[s*GM_LP_CONF_W+:GM_LP_CONF_W] = {GM_LP_CONF_W{1'b0}};
        end
      end else if (!gm_lp_cur_synced_t) begin
        gm_lp_trn_synced_t[s] = 1'b1;
      end else if (gm_lp_seen_cnt_t == {GM_LP_CNT_W{1'b0}}) begin
        // A second exit in a row means the entry was allocated at a wrong continue, so it
        // turns to the resolved direction and starts over.
        gm_lp_trn_turn_t[s] = 1'b1;
        gm_lp_trn_trip_t[s*GM_LP_CNT_W+:GM_LP_CNT_W] = {GM_LP_CNT_W{1'b0}};
        gm_lp_trn_conf_t[s*GM_LP_CONF_W+:GM_LP_CONF_W] = {GM_LP_CONF_W{1'b0}};
        gm_lp_trn_synced_t[s] = 1'b0;
      end else if (gm_lp_seen_cnt_t == GM_LP_CNT_MAX) begin
        gm_lp_trn_conf_t[s*GM_LP_CONF_W+:GM_LP_CONF_W] = {GM_LP_CONF_W{1'b0}};
      end else if (gm_lp_trip_run_t == {1'b0, gm_lp_cur_trip_t}) begin
        if (gm_lp_cur_conf_t != GM_LP_CONF_MAX) begin
          gm_lp_trn_conf_t[s*GM_LP_CONF_W+:GM_LP_CONF_W] = gm_lp_cur_conf_t + 1'b1;
        end
      end else begin
        gm_lp_trn_trip_t[s*GM_LP_CNT_W+:GM_LP_CNT_W] = gm_lp_trip_run_t[GM_LP_CNT_W-1:0];
        gm_lp_trn_learn_t[s] = 1'b1;
        gm_lp_trn_conf_t[s*GM_LP_CONF_W+:GM_LP_CONF_W] = {GM_LP_CONF_W{1'b0}};
      end

      // the override was right where the conditional predictor was not
      gm_lp_trn_age_up_t[s] = gm_lp_ovr_t[s] && (gm_lp_ptaken_t[s] == gm_lp_rtaken_t[s]) &&
          (gm_lp_cbp_taken_t[s] != gm_lp_rtaken_t[s]);

      // an entry that stops predicting its loop is the first to go
      gm_lp_trn_age_zero_t[s] = (gm_lp_cur_conf_t == GM_LP_CONF_MAX) &&
          (gm_lp_trn_conf_t[s*GM_LP_CONF_W+:GM_LP_CONF_W] != GM_LP_CONF_MAX);
    end
  end

  assign gm_lp_trn_entry_t = {gm_lp_entry_t[1], gm_lp_entry_t[0]};

  // A branch that ran without its entry being counted (a block whose lookup did not find it)
  // leaves the entry's count short, so the entry stops overriding until its next exit.
  assign gm_lp_desync_t = {2{gm_lp_take_t}} & gm_lp_cond_t & gm_lp_own_t & ~gm_lp_trn_we_t;
  assign gm_lp_desync_entry_t = {
    gm_lp_set_t[GM_LP_SET_W+:GM_LP_SET_W],
    gm_lp_own_way_t[GM_LP_WAY_W+:GM_LP_WAY_W],
    gm_lp_set_t[0+:GM_LP_SET_W],
    gm_lp_own_way_t[0+:GM_LP_WAY_W]
  };

  // allocation for the first mispredicted slot whose branch has no entry
  wire [1:0] gm_lp_want_t;
  wire gm_lp_pick_t;
  wire gm_lp_alloc_req_t;
  wire [GM_LP_SET_W-1:0] gm_lp_new_set_t;

  assign gm_lp_want_t = gm_lp_cond_t & ~gm_lp_own_t & (gm_lp_rtaken_t ^ gm_lp_ptaken_t);
  assign gm_lp_pick_t = !gm_lp_want_t[0];
  assign gm_lp_alloc_req_t = gm_lp_take_t && (|gm_lp_want_t);
  assign gm_lp_new_set_t = gm_lp_pick_t ? gm_lp_set_t[GM_LP_SET_W+:GM_LP_SET_W] :
      gm_lp_set_t[0+:GM_LP_SET_W];

  // victim way: invalid, then another owner's, then age zero
  reg [GM_LP_WAYS-1:0] gm_lp_free_t;
  reg [GM_LP_WAYS-1:0] gm_lp_foreign_t;
  reg [GM_LP_WAYS-1:0] gm_lp_young_t;
  reg [GM_LP_WAYS-1:0] gm_lp_cand_t;
  reg [GM_LP_WAY_W-1:0] gm_lp_way_t;
  reg [ENTRY_W-1:0] gm_lp_e_t;

  always @(*) begin
    for (w = 0; w < GM_LP_WAYS; w = w + 1) begin
      gm_lp_e_t = {gm_lp_new_set_t, w[GM_LP_WAY_W-1:0]};
      gm_lp_free_t[w] = !gm_lp_valid_q[gm_lp_e_t];
      gm_lp_foreign_t[w] = gm_lp_valid_q[gm_lp_e_t] && gm_cfg_part_en &&
          (gm_lp_owner_q[gm_lp_e_t*GM_OWNER_W+:GM_OWNER_W] != gm_lp_owner_t);
      gm_lp_young_t[w] = gm_lp_valid_q[gm_lp_e_t] &&
          (gm_lp_age_q[gm_lp_e_t*GM_LP_AGE_W+:GM_LP_AGE_W] == {GM_LP_AGE_W{1'b0}});
    end
    gm_lp_cand_t = (|gm_lp_free_t) ? gm_lp_free_t :
        (|gm_lp_foreign_t) ? gm_lp_foreign_t : gm_lp_young_t;
    gm_lp_way_t = {GM_LP_WAY_W{1'b0}};
    for (w = GM_LP_WAYS - 1; w >= 0; w = w - 1) begin
      if (gm_lp_cand_t[w]) gm_lp_way_t = w[GM_LP_WAY_W-1:0];
    end
  end

  assign gm_lp_new_t = gm_lp_alloc_req_t && (|gm_lp_cand_t);
  assign gm_lp_new_entry_t = {gm_lp_new_set_t, gm_lp_way_t};
  assign gm_lp_new_owner_t = gm_lp_owner_t;
  assign gm_lp_new_tag_t = gm_lp_pick_t ? gm_lp_tag_t[GM_LP_TAG_W+:GM_LP_TAG_W] :
      gm_lp_tag_t[0+:GM_LP_TAG_W];
  assign gm_lp_new_dir_t = !gm_lp_rtaken_t[gm_lp_pick_t];
  assign gm_lp_decay_t = gm_lp_alloc_req_t && !(|gm_lp_cand_t);
  assign gm_lp_decay_set_t = gm_lp_new_set_t;

  // the rest of the record trains other tables
  wire [GM_TR_W-1:0] gm_lp_rec_unused;
  assign gm_lp_rec_unused = gm_ghm_trn_lp_rec;

endmodule
