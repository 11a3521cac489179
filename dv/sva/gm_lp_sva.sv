module gm_lp_sva (
    input logic clk,
    input logic rst_n,
    input logic gm_cfg_lp_en,
    input logic gm_cfg_part_en,
    input logic [5:0] gm_cfg_owner,
    input logic [10:0] gm_cfg_flush,
    input logic [55:0] gm_iag_lp_pc,
    input logic gm_iag_lp_dinfo_valid,
    input logic [20:0] gm_iag_lp_dinfo,
    input logic [1:0] gm_lp_hit_p0,
    input logic [1:0] gm_lp_ovr_p0,
    input logic [1:0] gm_lp_dir_p0,
    input logic [61:0] gm_lp_meta_p0,
    input logic gm_iag_lp_adv,
    input logic [1:0] gm_iag_lp_reach,
    input logic [1:0] gm_iag_lp_taken,
    input logic [383:0] gm_lp_snap_p0,
    input logic gm_iag_lp_load,
    input logic [383:0] gm_iag_lp_counts,
    input logic gm_iag_lp_fix,
    input logic [61:0] gm_iag_lp_fix_meta,
    input logic [5:0] gm_iag_lp_fix_owner,
    input logic [1:0] gm_iag_lp_fix_reach,
    input logic [1:0] gm_iag_lp_fix_taken,
    input logic [55:0] gm_iag_lp_fix_pc,
    input logic [1:0] gm_iag_lp_fix_look,
    input logic [7:0] gm_iag_lp_fix_look_off,
    input logic [1:0] gm_iag_lp_fix_look_reach,
    input logic [1:0] gm_iag_lp_fix_look_taken,
    input logic [61:0] gm_lp_fix_found_meta,
    input logic gm_ghm_trn_lp_valid,
    input logic gm_lp_trn_ready,
    input logic [1:0] gm_lp_stat_ovr,
    input logic [1:0] gm_lp_stat_wrong,
    input logic [31:0] gm_lp_valid_q,
    input logic [191:0] gm_lp_owner_q,
    input logic [383:0] gm_lp_tag_q,
    input logic [31:0] gm_lp_dir_q,
    input logic [383:0] gm_lp_trip_q,
    input logic [63:0] gm_lp_conf_q,
    input logic [63:0] gm_lp_age_q,
    input logic [31:0] gm_lp_synced_q,
    input logic [255:0] gm_lp_alloc_q,
    input logic [31:0] gm_lp_exit_q,
    input logic [31:0] gm_lp_sure_q,
    input logic [7:0] gm_lp_next_alloc_q,
    input logic gm_lp_new_t,
    input logic [4:0] gm_lp_new_entry_t,
    input logic gm_lp_decay_t,
    input logic gm_lp_take_t,
    input logic [1:0] gm_lp_trn_we_t,
    input logic [9:0] gm_lp_trn_entry_t,
    input logic [1:0] gm_lp_trn_turn_t,
    input logic [1:0] gm_lp_desync_t
);

  `include "gm_defs.vh"

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam int CW = GM_LP_CNT_W;

  function automatic logic [2:0] set_of(input logic [55:0] pc, input logic [3:0] off);
    logic [4:0] hw;
    logic [8:1] addr;
    hw   = pc[5:1] + 5'(off);
    addr = {pc[8:6], hw};
    return addr[3:1] ^ addr[8:6];
  endfunction

  function automatic logic [11:0] tag_of(input logic [55:0] pc, input logic [3:0] off);
    logic [ 4:0] hw;
    logic [27:4] addr;
    hw   = pc[5:1] + 5'(off);
    addr = {pc[27:6], hw[4:3]};
    return addr[15:4] ^ addr[27:16];
  endfunction

  function automatic logic [CW-1:0] sat_inc(input logic [CW-1:0] count);
    return (count == GM_LP_CNT_MAX) ? count : count + 1'b1;
  endfunction

  // entry that each slot's lookup names: set from the address, way from the metadata
  logic [4:0] look_e[2];
  logic [1:0] look_cond;
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      look_e[s] = {
        set_of(gm_iag_lp_pc, gm_iag_lp_dinfo[s*8+:4]),
        gm_lp_meta_p0[s*GM_LP_MS_W+GM_LP_MS_WAY_LSB+:2]
      };
      look_cond[s] = gm_iag_lp_dinfo_valid && gm_iag_lp_dinfo[s*8+7] &&
          (gm_iag_lp_dinfo[s*8+4+:3] == GM_TYPE_COND);
    end
  end

  // lookup
  for (genvar s = 0; s < 2; s++) begin : g_slot
    a_hit_valid :
    assert property (gm_lp_hit_p0[s] |-> gm_lp_valid_q[look_e[s]]);
    a_hit_owner :
    assert property (gm_lp_hit_p0[s] && gm_cfg_part_en |->
                     gm_lp_owner_q[look_e[s]*6+:6] == gm_cfg_owner);
    a_hit_tag :
    assert property (gm_lp_hit_p0[s] |-> gm_lp_tag_q[look_e[s]*12+:12] == tag_of(
        gm_iag_lp_pc, gm_iag_lp_dinfo[s*8+:4]
    ));
    a_hit_cond :
    assert property (gm_lp_hit_p0[s] |-> gm_cfg_lp_en && look_cond[s]);
    a_hit_meta :
    assert property (gm_lp_meta_p0[s*GM_LP_MS_W+GM_LP_MS_HIT_BIT] == gm_lp_hit_p0[s]);
    a_hit_set :
    assert property (gm_lp_hit_p0[s] |-> gm_lp_meta_p0[s*GM_LP_MS_W+GM_LP_MS_SET_LSB+:3] == set_of(
        gm_iag_lp_pc, gm_iag_lp_dinfo[s*8+:4]
    ));
    a_ovr_rule :
    assert property (gm_lp_hit_p0[s] |-> gm_lp_ovr_p0[s] ==
                     ((gm_lp_conf_q[look_e[s]*2+:2] == GM_LP_CONF_MAX) && gm_lp_synced_q[look_e[s]] &&
                      (gm_lp_snap_p0[(look_e[s])*CW+:CW] != GM_LP_CNT_MAX)));
    a_ovr_needs_hit :
    assert property (gm_lp_ovr_p0[s] |-> gm_lp_hit_p0[s]);
    a_dir_rule :
    assert property (gm_lp_hit_p0[s] |-> gm_lp_dir_p0[s] == (gm_lp_dir_q[look_e[s]] ^
                     (({1'b0, gm_lp_snap_p0[(look_e[s])*CW+:CW]} + 1'b1) == {1'b0, gm_lp_trip_q[look_e[s]*CW+:CW]})));
  end

  a_slots_distinct :
  assert property (&gm_lp_hit_p0 |-> look_e[0] != look_e[1]);
  a_disabled_no_hit :
  assert property (!gm_cfg_lp_en |-> gm_lp_hit_p0 == 2'b00);

  // corrections recomputed from the metadata: the entry of the set and way, by its number
  logic [1:0][31:0] fixed;
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      for (int e = 0; e < 32; e++) begin
        fixed[s][e] = gm_iag_lp_fix && gm_iag_lp_fix_meta[s*GM_LP_MS_W+GM_LP_MS_HIT_BIT] &&
            (5'(e) == {gm_iag_lp_fix_meta[s*GM_LP_MS_W+GM_LP_MS_SET_LSB+:3],
                       gm_iag_lp_fix_meta[s*GM_LP_MS_W+GM_LP_MS_WAY_LSB+:2]}) && gm_lp_valid_q[e] &&
            (gm_lp_alloc_q[e*8+:8] == gm_iag_lp_fix_meta[s*GM_LP_MS_W+GM_LP_MS_ALLOC_LSB+:8]) &&
            (!gm_cfg_part_en || (gm_lp_owner_q[e*6+:6] == gm_iag_lp_fix_owner));
      end
    end
  end

  // entries found by a misfetch lookup, corrected below the hit slots and above the load
  logic [1:0][31:0] found;
  logic [4:0] found_e[2];
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      found_e[s] = {
        gm_lp_fix_found_meta[s*GM_LP_MS_W+GM_LP_MS_SET_LSB+:3],
        gm_lp_fix_found_meta[s*GM_LP_MS_W+GM_LP_MS_WAY_LSB+:2]
      };
      for (int e = 0; e < 32; e++) begin
        found[s][e] = gm_iag_lp_fix && gm_lp_fix_found_meta[s*GM_LP_MS_W+GM_LP_MS_HIT_BIT] &&
            (5'(e) == found_e[s]);
      end
    end
  end

  for (genvar s = 0; s < 2; s++) begin : g_found
    logic hit;
    logic [3:0] off;
    assign hit = gm_lp_fix_found_meta[s*GM_LP_MS_W+GM_LP_MS_HIT_BIT];
    assign off = gm_iag_lp_fix_look_off[s*4+:4];
    a_found_asked :
    assert property (hit |-> gm_iag_lp_fix_look[s] && gm_cfg_lp_en);
    a_found_entry :
    assert property (hit |-> gm_lp_valid_q[found_e[s]] &&
                     (found_e[s][4:2] == set_of(gm_iag_lp_fix_pc, off)) &&
                     (gm_lp_tag_q[found_e[s]*12+:12] == tag_of(gm_iag_lp_fix_pc, off)) &&
                     (!gm_cfg_part_en || (gm_lp_owner_q[found_e[s]*6+:6] == gm_iag_lp_fix_owner)));
    a_found_number :
    assert property (hit |-> gm_lp_fix_found_meta[s*GM_LP_MS_W+GM_LP_MS_ALLOC_LSB+:8] ==
                     gm_lp_alloc_q[found_e[s]*8+:8]);
    a_found_override :
    assert property (gm_lp_fix_found_meta[s*GM_LP_MS_W+GM_LP_MS_OVR_BIT] |-> hit &&
                     (gm_lp_conf_q[found_e[s]*2+:2] == GM_LP_CONF_MAX) && gm_lp_synced_q[found_e[s]]);
    c_found :
    cover property (gm_iag_lp_fix && hit);
  end

  function automatic logic [CW-1:0] found_value(input int s, input logic dir);
    logic [CW-1:0] seen;
    seen = gm_lp_fix_found_meta[s*GM_LP_MS_W+GM_LP_MS_CNT_LSB+:CW];
    if (!gm_iag_lp_fix_look_reach[s]) return seen;
    if (gm_iag_lp_fix_look_taken[s] == dir) return sat_inc(seen);
    return '0;
  endfunction

  function automatic logic [CW-1:0] fix_value(input int s, input logic dir);
    logic [CW-1:0] seen;
    seen = gm_iag_lp_fix_meta[s*GM_LP_MS_W+GM_LP_MS_CNT_LSB+:CW];
    if (!gm_iag_lp_fix_reach[s]) return seen;
    if (gm_iag_lp_fix_taken[s] == dir) return sat_inc(seen);
    return '0;
  endfunction

  logic [1:0] upd;
  assign upd = {2{gm_iag_lp_adv}} & gm_lp_hit_p0 & gm_iag_lp_reach;

  // counts: each entry's next count is predicted from its sources and checked a cycle later,
  // with registers of the checker's own instead of $past inside the generate loop
  localparam logic [2:0] SRC_HOLD = 3'd0;
  localparam logic [2:0] SRC_UPDATE = 3'd1;
  localparam logic [2:0] SRC_LOAD = 3'd2;
  localparam logic [2:0] SRC_FIX = 3'd3;
  localparam logic [2:0] SRC_ALLOC = 3'd4;

  for (genvar e = 0; e < 32; e++) begin : g_entry
    logic alloc_here;
    logic fixed_here;
    logic [1:0] upd_here;
    logic [CW-1:0] count;
    logic [CW-1:0] trip;
    logic [2:0] source;
    logic [CW-1:0] want;
    logic [2:0] source_q;
    logic [CW-1:0] want_q;

    assign alloc_here = gm_lp_new_t && (gm_lp_new_entry_t == 5'(e));
    assign fixed_here = fixed[0][e] || fixed[1][e];
    assign upd_here = upd & {look_e[1] == 5'(e), look_e[0] == 5'(e)};
    assign count = gm_lp_snap_p0[e*CW+:CW];
    assign trip = gm_lp_trip_q[e*CW+:CW];

    // a standing selection updates on top of a load or a correction of the same edge
    logic [CW-1:0] base;
    logic [2:0] base_source;

    always_comb begin
      if (fixed_here) begin
        base_source = SRC_FIX;
        base = fixed[0][e] ? fix_value(0, gm_lp_dir_q[e]) : fix_value(1, gm_lp_dir_q[e]);
      end else if (found[0][e] || found[1][e]) begin
        base_source = SRC_FIX;
        base = found[0][e] ? found_value(0, gm_lp_dir_q[e]) : found_value(1, gm_lp_dir_q[e]);
      end else if (gm_iag_lp_load) begin
        base_source = SRC_LOAD;
        base = gm_iag_lp_counts[e*CW+:CW];
      end else begin
        base_source = SRC_HOLD;
        base = count;
      end
      if (alloc_here) begin
        source = SRC_ALLOC;
        want   = '0;
      end else if (|upd_here) begin
        source = SRC_UPDATE;
        want   = (gm_iag_lp_taken[upd_here[0]?0 : 1] == gm_lp_dir_q[e]) ? sat_inc(base) : '0;
      end else begin
        source = base_source;
        want   = base;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        source_q <= SRC_HOLD;
        want_q   <= '0;
      end else begin
        source_q <= source;
        want_q   <= want;
      end
    end

    // the registered lookup bits follow the entry
    a_exit_bit :
    assert property (gm_lp_exit_q[e] == (({1'b0, count} + 1'b1) == {1'b0, trip}));
    a_sure_bit :
    assert property (gm_lp_sure_q[e] ==
                     ((gm_lp_conf_q[e*2+:2] == GM_LP_CONF_MAX) && gm_lp_synced_q[e] &&
                      (count != GM_LP_CNT_MAX)));

    // a refused allocation never lowers the age of a confident entry, which loses its age only
    // with its confidence
    logic confident_q;
    logic trained_here;

    assign trained_here = (gm_lp_trn_we_t[0] && (gm_lp_trn_entry_t[0+:5] == 5'(e))) ||
        (gm_lp_trn_we_t[1] && (gm_lp_trn_entry_t[5+:5] == 5'(e)));
    logic [1:0] age_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        confident_q <= 1'b0;
        age_q <= '0;
      end else begin
        confident_q <= gm_lp_valid_q[e] && gm_lp_synced_q[e] &&
            (gm_lp_conf_q[e*2+:2] == GM_LP_CONF_MAX) && !alloc_here && !trained_here;
        age_q <= gm_lp_age_q[e*2+:2];
      end
    end

    a_confident_age_kept :
    assert property (confident_q |-> gm_lp_age_q[e*2+:2] >= age_q);

    // a count moves only by its sources, and a standing selection moves it at most once
    a_slots_one_update :
    assert property (upd_here != 2'b11);
    a_count_hold :
    assert property (source_q == SRC_HOLD |-> count == want_q);
    a_count_update :
    assert property (source_q == SRC_UPDATE |-> count == want_q);

    // after a load every count holds the loaded value unless corrected or replaced
    a_count_load :
    assert property (source_q == SRC_LOAD |-> count == want_q);
    a_count_fix :
    assert property (source_q == SRC_FIX |-> count == want_q);
    a_count_alloc :
    assert property (source_q == SRC_ALLOC |-> count == want_q);

    // the continuing direction moves only by allocation or a turn, and a turn starts over
    logic turn_here;
    assign turn_here = (gm_lp_trn_we_t[0] && gm_lp_trn_turn_t[0] && (gm_lp_trn_entry_t[4:0] == 5'(e))) ||
        (gm_lp_trn_we_t[1] && gm_lp_trn_turn_t[1] && (gm_lp_trn_entry_t[9:5] == 5'(e)));
    logic dir_prev_q;
    logic may_move_q;
    logic turned_q;
    logic seen_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        seen_q <= 1'b0;
        dir_prev_q <= 1'b0;
        may_move_q <= 1'b0;
        turned_q <= 1'b0;
      end else begin
        seen_q <= 1'b1;
        dir_prev_q <= gm_lp_dir_q[e];
        may_move_q <= alloc_here || turn_here;
        turned_q <= turn_here && !alloc_here;
      end
    end

    a_dir_moves :
    assert property (seen_q && (gm_lp_dir_q[e] != dir_prev_q) |-> may_move_q);
    a_turn_clears :
    assert property (turned_q |-> gm_lp_dir_q[e] != dir_prev_q && trip == '0 &&
                     gm_lp_conf_q[e*2+:2] == '0 && !gm_lp_exit_q[e]);

    // An update in the cycle of a turn compares with the continuing direction its lookup used,
    // recovered here from the looked-up direction and the exit bit rather than from gm_lp_dir_q.
    logic turn_upd;
    logic turn_upd_slot;
    logic looked_dir;
    logic [CW-1:0] turn_want;
    logic turn_upd_q;
    logic [CW-1:0] turn_want_q;

    assign turn_upd = turn_here && (source == SRC_UPDATE);
    assign turn_upd_slot = !upd_here[0];
    assign looked_dir = gm_lp_dir_p0[turn_upd_slot] ^ gm_lp_exit_q[e];
    assign turn_want = (gm_iag_lp_taken[turn_upd_slot] == looked_dir) ? sat_inc(base) : '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        turn_upd_q  <= 1'b0;
        turn_want_q <= '0;
      end else begin
        turn_upd_q  <= turn_upd;
        turn_want_q <= turn_want;
      end
    end

    a_turn_update_old_dir :
    assert property (turn_upd_q |-> count == turn_want_q);
    c_turn_update :
    cover property (turn_upd);
  end

  // allocation, flush, enable
  a_alloc_numbered :
  assert property (gm_lp_new_t && !gm_cfg_flush[GM_FL_LP] |=> gm_lp_valid_q[$past(
      gm_lp_new_entry_t
  )] && gm_lp_alloc_q[$past(
      gm_lp_new_entry_t
  )*8+:8] == $past(
      gm_lp_next_alloc_q
  ));
  a_alloc_counter :
  assert property (gm_lp_next_alloc_q != $past(gm_lp_next_alloc_q) |-> $past(gm_lp_new_t));
  a_flush_clears :
  assert property (gm_cfg_flush[GM_FL_LP] |=> gm_lp_valid_q == '0);
  a_disabled_no_alloc :
  assert property (!gm_cfg_lp_en |=> gm_lp_next_alloc_q == $past(gm_lp_next_alloc_q));
  a_no_alloc_and_decay :
  assert property (!(gm_lp_new_t && gm_lp_decay_t));
  a_train_needs_record :
  assert property (gm_lp_new_t || gm_lp_decay_t |-> gm_lp_take_t);
  a_train_enabled :
  assert property (gm_lp_take_t |-> gm_cfg_lp_en && !gm_cfg_flush[GM_FL_LP]);

  // training port and status
  a_ready :
  assert property (gm_lp_trn_ready);
  a_stat_valid :
  assert property (|gm_lp_stat_ovr |-> gm_ghm_trn_lp_valid);
  a_stat_subset :
  assert property ((gm_lp_stat_wrong & ~gm_lp_stat_ovr) == 2'b00);

  a_known :
  assert property (!$isunknown(
      {gm_lp_hit_p0, gm_lp_ovr_p0, gm_lp_dir_p0, gm_lp_meta_p0, gm_lp_snap_p0, gm_lp_trn_ready}
  ));
  a_known_stat :
  assert property (gm_ghm_trn_lp_valid |-> !$isunknown({gm_lp_stat_ovr, gm_lp_stat_wrong}));

  // cover points
  logic saturated;
  always_comb begin
    saturated = 1'b0;
    for (int e = 0; e < 32; e++) begin
      saturated |= gm_lp_valid_q[e] && (gm_lp_snap_p0[(e)*CW+:CW] == GM_LP_CNT_MAX);
    end
  end

  c_override_used :
  cover property (gm_iag_lp_adv && |(gm_lp_ovr_p0 & gm_iag_lp_reach));
  c_override_wrong :
  cover property (|gm_lp_stat_wrong);
  c_allocation :
  cover property (gm_lp_new_t);
  c_restore :
  cover property (gm_iag_lp_load && gm_iag_lp_fix && |(fixed[0] | fixed[1]));
  c_saturation :
  cover property (saturated);
  c_both_slots_hit :
  cover property (&gm_lp_hit_p0);
  c_turn :
  cover property (|(gm_lp_trn_we_t & gm_lp_trn_turn_t));
  c_desync :
  cover property (|gm_lp_desync_t);

endmodule

`default_nettype none
bind gm_lp gm_lp_sva u_gm_lp_sva (
    .clk(clk),
    .rst_n(rst_n),
    .gm_cfg_lp_en(gm_cfg_lp_en),
    .gm_cfg_part_en(gm_cfg_part_en),
    .gm_cfg_owner(gm_cfg_owner),
    .gm_cfg_flush(gm_cfg_flush),
    .gm_iag_lp_pc(gm_iag_lp_pc),
    .gm_iag_lp_dinfo_valid(gm_iag_lp_dinfo_valid),
    .gm_iag_lp_dinfo(gm_iag_lp_dinfo),
    .gm_lp_hit_p0(gm_lp_hit_p0),
    .gm_lp_ovr_p0(gm_lp_ovr_p0),
    .gm_lp_dir_p0(gm_lp_dir_p0),
    .gm_lp_meta_p0(gm_lp_meta_p0),
    .gm_iag_lp_adv(gm_iag_lp_adv),
    .gm_iag_lp_reach(gm_iag_lp_reach),
    .gm_iag_lp_taken(gm_iag_lp_taken),
    .gm_lp_snap_p0(gm_lp_snap_p0),
    .gm_iag_lp_load(gm_iag_lp_load),
    .gm_iag_lp_counts(gm_iag_lp_counts),
    .gm_iag_lp_fix(gm_iag_lp_fix),
    .gm_iag_lp_fix_meta(gm_iag_lp_fix_meta),
    .gm_iag_lp_fix_owner(gm_iag_lp_fix_owner),
    .gm_iag_lp_fix_reach(gm_iag_lp_fix_reach),
    .gm_iag_lp_fix_taken(gm_iag_lp_fix_taken),
    .gm_iag_lp_fix_pc(gm_iag_lp_fix_pc),
    .gm_iag_lp_fix_look(gm_iag_lp_fix_look),
    .gm_iag_lp_fix_look_off(gm_iag_lp_fix_look_off),
    .gm_iag_lp_fix_look_reach(gm_iag_lp_fix_look_reach),
    .gm_iag_lp_fix_look_taken(gm_iag_lp_fix_look_taken),
    .gm_lp_fix_found_meta(gm_lp_fix_found_meta),
    .gm_ghm_trn_lp_valid(gm_ghm_trn_lp_valid),
    .gm_lp_trn_ready(gm_lp_trn_ready),
    .gm_lp_stat_ovr(gm_lp_stat_ovr),
    .gm_lp_stat_wrong(gm_lp_stat_wrong),
    .gm_lp_valid_q(gm_lp_valid_q),
    .gm_lp_owner_q(gm_lp_owner_q),
    .gm_lp_tag_q(gm_lp_tag_q),
    .gm_lp_dir_q(gm_lp_dir_q),
    .gm_lp_trip_q(gm_lp_trip_q),
    .gm_lp_conf_q(gm_lp_conf_q),
    .gm_lp_age_q(gm_lp_age_q),
    .gm_lp_synced_q(gm_lp_synced_q),
    .gm_lp_alloc_q(gm_lp_alloc_q),
    .gm_lp_exit_q(gm_lp_exit_q),
    .gm_lp_sure_q(gm_lp_sure_q),
    .gm_lp_next_alloc_q(gm_lp_next_alloc_q),
    .gm_lp_new_t(gm_lp_new_t),
    .gm_lp_new_entry_t(gm_lp_new_entry_t),
    .gm_lp_decay_t(gm_lp_decay_t),
    .gm_lp_take_t(gm_lp_take_t),
    .gm_lp_trn_we_t(gm_lp_trn_we_t),
    .gm_lp_trn_entry_t(gm_lp_trn_entry_t),
    .gm_lp_trn_turn_t(gm_lp_trn_turn_t),
    .gm_lp_desync_t(gm_lp_desync_t)
);
`default_nettype wire
