module gm_ifu_cov #(
    parameter integer FTQ_ENTRIES = 32,
    parameter integer FTQ_IDX_W   = 5
) (
    input logic clk,
    input logic rst_n,
    input logic gm_iag_adv_p0,
    input logic gm_iag_rdr_valid,
    input logic [1:0] gm_iag_rdr_kind,
    input logic [FTQ_IDX_W-1:0] gm_iag_rdr_ftq_idx,
    input logic gm_iag_rdr_cold,
    input logic [FTQ_IDX_W-1:0] gm_iag_alloc_idx,
    input logic [FTQ_IDX_W-1:0] gm_iag_idx_q,
    input logic gm_iag_ser_accept,
    input logic gm_iag_req_valid_q,
    input logic gm_iag_is_mispred,
    input logic gm_iag_req_rest,
    input logic gm_iag_wait_q,
    input logic gm_iag_bad_now,
    input logic gm_iag_req_applied,
    input logic [1:0] gm_iag_lane_raw,
    input logic [1:0] gm_iag_lane_req,
    input logic gm_iag_ser_raw,
    input logic gm_iag_ser_req,
    input logic [2:0] gm_iag_dsrc_eff,
    input logic gm_iag_entry_valid,
    input logic [20:0] gm_iag_dinfo,
    input logic gm_cfg_ser_req,
    input logic gm_cfg_ser_cold,
    input logic gm_cfg_owner_change,
    input logic [1:0] gm_cfg_ser_priv_q,
    input logic [1:0] gm_cfg_priv,
    input logic [1:0] gm_cfg_ser_cmd_q,
    input logic gm_cfg_part_en,
    input logic gm_cfg_fencei,
    input logic gm_cfg_sfence,
    input logic gm_cfg_sfence_addr_valid,
    input logic [FTQ_IDX_W-1:0] gm_ftq_head_idx,
    input logic [FTQ_IDX_W:0] gm_ftq_used,
    input logic gm_ftq_src_iag_f0,
    input logic gm_ftq_fetch_valid_f0,
    input logic [FTQ_IDX_W-1:0] gm_ftq_fetch_idx_f0,
    input logic gm_icache_fetch_fire_f0,
    input logic gm_icache_tlb_req_f0,
    input logic gm_itlb_miss_f0,
    input logic [3:0] gm_cbp_valid_q,
    input logic gm_btb_rd_vld_p2_q,
    input logic gm_btb_mid_vld_p1_q,
    input logic gm_btb_out_vld_p0_q,
    input logic [2:0] gm_ijp_valid_q,
    input logic gm_cbp_steal_q,
    input logic [1:0] gm_btb_stole,
    input logic gm_ijp_steal_q,
    input logic gm_dip_steal_go,
    input logic gm_align_mf_valid,
    input logic [FTQ_IDX_W-1:0] gm_align_mf_ftq_idx,
    input logic gm_align_hv,
    input logic gm_align_sin,
    input logic gm_align_h_fault,
    input logic gm_align_hd_latched_q,
    input logic [55:0] gm_align_h_pc,
    input logic [FTQ_IDX_W-1:0] gm_align_h_idx,
    input logic gm_align_hd_wait_q,
    input logic [5:0] gm_align_buf_count_q,
    input logic [3:0] gm_icache_mshr_live,
    input logic gm_ifu_r_valid,
    input logic [1:0] gm_ifu_r_id,
    input logic gm_ifu_r_last,
    input logic [4:0] gm_ghm_discard_t,
    input logic [4:0] gm_ghm_used_t,
    input logic gm_itlb_sfence_big_hit,
    input logic gm_lp_adv,
    input logic [1:0] gm_lp_reach,
    input logic [1:0] gm_lp_hit,
    input logic [1:0] gm_lp_ovr,
    input logic [1:0] gm_lp_stat_wrong,
    input logic [31:0] gm_lp_valid_q,
    input logic gm_lp_load,
    input logic gm_lp_fix,
    // wider than the metadata, which is zero-extended into it
    input logic [127:0] gm_lp_fix_meta,
    input logic [383:0] gm_lp_snap
);

  `include "gm_defs.vh"

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // redirect kinds by FTQ occupancy
  localparam logic [2:0] EVENT_NONE = 3'd0;
  localparam logic [2:0] EVENT_MISPREDICT = 3'd1;
  localparam logic [2:0] EVENT_REFETCH = 3'd2;
  localparam logic [2:0] EVENT_MISFETCH = 3'd3;
  localparam logic [2:0] EVENT_SERIAL = 3'd4;

  logic [2:0] redirect_event;
  logic [1:0] ftq_level;

  always_comb begin
    redirect_event = EVENT_NONE;
    if (gm_iag_rdr_valid) begin
      case (gm_iag_rdr_kind)
        GM_RDR_MISPRED: redirect_event = EVENT_MISPREDICT;
        GM_RDR_REFETCH: redirect_event = EVENT_REFETCH;
        GM_RDR_MISFETCH: redirect_event = EVENT_MISFETCH;
        default: redirect_event = EVENT_SERIAL;
      endcase
    end
  end

  // occupancy in the cycle before, because a restart already counts its own corrected block;
  // the redirected entry and the block in the final-selection register are always counted
  logic [FTQ_IDX_W:0] used_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q <= '0;
    end else begin
      used_q <= gm_ftq_used;
    end
  end

  assign ftq_level = (32'(used_q) <= 2) ? 2'd0 : (32'(used_q) >= FTQ_ENTRIES - 1) ? 2'd2 : 2'd1;

  covergroup cg_redirect_ftq @(posedge clk);
    kind: coverpoint redirect_event iff (rst_n && redirect_event != EVENT_NONE) {
      bins mispredict = {EVENT_MISPREDICT};
      bins refetch = {EVENT_REFETCH};
      bins misfetch = {EVENT_MISFETCH};
      bins serializing = {EVENT_SERIAL};
    }
    level: coverpoint ftq_level iff (rst_n && redirect_event != EVENT_NONE) {
      bins empty = {2'd0}; bins full = {2'd2};
    }
    kind_by_level : cross kind, level;
  endgroup

  cg_redirect_ftq u_redirect_ftq = new();

  // redirect with every ahead read of the predictors in flight
  c_redirect_reads_in_flight :
  cover property (gm_iag_rdr_valid && gm_iag_rdr_kind != GM_RDR_REFETCH &&
                  gm_cbp_valid_q == 4'b1111 && gm_btb_rd_vld_p2_q && gm_btb_mid_vld_p1_q &&
                  gm_btb_out_vld_p0_q && gm_ijp_valid_q == 3'b111);

  // decode information source of each advancing block
  covergroup cg_dinfo_source @(posedge clk);
    source: coverpoint gm_iag_dsrc_eff iff (rst_n && gm_iag_adv_p0) {
      bins own_entry = {GM_DSRC_OWN};
      bins return_table = {GM_DSRC_RET};
      bins fallthrough_entry = {GM_DSRC_FTSUCC};
      bins two_ahead_table = {GM_DSRC_TWO};
      bins no_transfer = {GM_DSRC_NONE};
    }
  endgroup

  cg_dinfo_source u_dinfo_source = new();

  // a block reached by a taken exit whose own entry shows no control transfer
  c_entry_without_transfer :
  cover property (gm_iag_adv_p0 && gm_iag_dsrc_eff == GM_DSRC_OWN && gm_iag_entry_valid &&
                  !gm_iag_dinfo[GM_DI_SLOT0_LSB+GM_SLOT_VALID_BIT] &&
                  !gm_iag_dinfo[GM_DI_SLOT1_LSB+GM_SLOT_VALID_BIT]);

  // straddles at a line end and at a page end, with and without an ITLB miss on the later block
  logic [FTQ_ENTRIES-1:0] tlb_missed_q;
  logic [1:0] straddle_place;
  wire [FTQ_IDX_W-1:0] after_rdr_idx = gm_iag_rdr_ftq_idx + 1'b1;

  // an entry's miss flag is cleared before its new block can be fetched, because a block can be
  // fetched from the final-selection register before it advances: when the block before it
  // advances, or when a restart gives the entry to the corrected block
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tlb_missed_q <= '0;
    end else begin
      if (gm_iag_adv_p0) begin
        tlb_missed_q[gm_iag_alloc_idx] <= 1'b0;
      end
      if (gm_iag_rdr_valid && gm_iag_rdr_kind != GM_RDR_REFETCH) begin
        tlb_missed_q[after_rdr_idx] <= 1'b0;
      end
      if (gm_ftq_fetch_valid_f0 && gm_icache_tlb_req_f0 && gm_itlb_miss_f0) begin
        tlb_missed_q[gm_ftq_fetch_idx_f0] <= 1'b1;
      end
    end
  end

  wire straddle_seen = gm_align_hv && !gm_align_hd_latched_q && gm_align_sin;

  assign straddle_place = (gm_align_h_pc[11:0] == 12'd0) ? 2'd2 :
      (gm_align_h_pc[5:0] == 6'd0) ? 2'd1 : 2'd0;

  covergroup cg_straddle @(posedge clk);
    place: coverpoint straddle_place iff (rst_n && straddle_seen) {
      bins line_end = {2'd1}; bins page_end = {2'd2};
    }
    itlb: coverpoint tlb_missed_q[gm_align_h_idx] iff (rst_n && straddle_seen) {
      bins hit = {1'b0}; bins miss = {1'b1};
    }
    place_by_itlb : cross place, itlb;
  endgroup

  cg_straddle u_straddle = new();

  c_straddle_page_fault :
  cover property (straddle_seen && straddle_place == 2'd2 && gm_align_h_fault);

  // fence.i with a miss outstanding
  c_fencei_miss_outstanding :
  cover property (gm_cfg_fencei && (|gm_icache_mshr_live));

  // serializing commit against a redirect in the same cycle
  wire mode_change = gm_cfg_ser_cold || (gm_cfg_ser_priv_q != gm_cfg_priv);

  c_mode_change_older_redirect :
  cover property (gm_cfg_ser_req && mode_change && gm_iag_rdr_valid && !gm_iag_ser_accept);
  c_serial_younger_redirect :
  cover property (gm_iag_ser_accept && gm_iag_req_valid_q);
  c_serial_command :
  cover property (gm_iag_ser_accept && gm_cfg_ser_cmd_q != GM_SER_NONE);
  c_owner_change_partitioned :
  cover property (gm_iag_rdr_cold && gm_cfg_owner_change && gm_cfg_part_en);

  // training takes the prediction port
  c_train_steal_cbp :
  cover property (gm_cbp_steal_q);
  c_train_steal_btb :
  cover property (|gm_btb_stole);
  c_train_steal_ijp :
  cover property (gm_ijp_steal_q);
  c_train_steal_dip :
  cover property (gm_dip_steal_go);

  // misfetches
  c_misfetch_buffer_full :
  cover property (gm_align_mf_valid && gm_align_buf_count_q >= 6'd24);
  c_misfetch_oldest_entry :
  cover property (gm_align_mf_valid && gm_align_mf_ftq_idx == gm_ftq_head_idx);

  // redirects at the FTQ limits
  // the block in the final-selection register holds the entry after the newest record
  wire [FTQ_IDX_W-1:0] newest_idx = gm_iag_idx_q - 1'b1;

  c_redirect_newest_ftq_full :
  cover property (gm_iag_rdr_valid && gm_iag_rdr_kind != GM_RDR_REFETCH &&
                  gm_iag_rdr_ftq_idx == newest_idx && ftq_level == 2'd2);
  c_redirect_no_free_entry :
  cover property (gm_iag_rdr_valid && gm_iag_rdr_kind != GM_RDR_REFETCH &&
                  after_rdr_idx == gm_ftq_head_idx);
  c_restart_waits_for_entry :
  cover property (!$past(gm_iag_wait_q) && gm_iag_wait_q);
  c_mispredict_rest_of_block :
  cover property (gm_iag_is_mispred && gm_iag_req_rest);
  // a resolve or serializing request behind the redirect applied in its cycle is dropped
  c_request_squashed :
  cover property (gm_iag_req_applied &&
                  ((|(gm_iag_lane_raw & ~gm_iag_lane_req)) || (gm_iag_ser_raw && !gm_iag_ser_req)));
  c_noncanonical_target :
  cover property (gm_iag_bad_now);

  // fetch side
  c_fetch_from_final_selection :
  cover property (gm_ftq_src_iag_f0 && gm_icache_fetch_fire_f0);
  c_align_waits_record :
  cover property (gm_align_hd_wait_q);

  // a read beat of one ID while a burst of another ID is open
  logic [3:0] burst_open_q;
  logic [3:0] beat_id;

  assign beat_id = 4'b0001 << gm_ifu_r_id;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_open_q <= '0;
    end else if (gm_ifu_r_valid) begin
      burst_open_q <= gm_ifu_r_last ? (burst_open_q & ~beat_id) : (burst_open_q | beat_id);
    end
  end

  c_axi_interleave :
  cover property (gm_ifu_r_valid && (|(burst_open_q & ~beat_id)));

  // flushes
  c_flush_discards_training :
  cover property ((|gm_ghm_discard_t) && gm_ghm_used_t != 5'd0);
  c_sfence_512g_by_address :
  cover property (gm_cfg_sfence && gm_cfg_sfence_addr_valid && gm_itlb_sfence_big_hit);

  // loop predictor
  logic lp_saturated;
  logic [31:0] lp_valid_prev_q;

  always_comb begin
    lp_saturated = 1'b0;
    for (int entry = 0; entry < GM_LP_ENTRIES; entry++)
      if (gm_lp_snap[entry*GM_LP_CNT_W+:GM_LP_CNT_W] == GM_LP_CNT_MAX && gm_lp_valid_q[entry])
        lp_saturated = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lp_valid_prev_q <= '0;
    end else begin
      lp_valid_prev_q <= gm_lp_valid_q;
    end
  end

  c_lp_override_used :
  cover property (gm_lp_adv && (|(gm_lp_ovr & gm_lp_reach)));
  c_lp_override_wrong :
  cover property (|gm_lp_stat_wrong);
  c_lp_allocation :
  cover property (|(gm_lp_valid_q & ~lp_valid_prev_q));
  c_lp_restore :
  cover property (gm_lp_load);
  c_lp_correction :
  cover property (gm_lp_fix && (gm_lp_fix_meta[GM_LP_MS_HIT_BIT] ||
                                gm_lp_fix_meta[GM_LP_MS_W+GM_LP_MS_HIT_BIT]));
  c_lp_saturation :
  cover property (lp_saturated);
  c_lp_both_slots_hit :
  cover property (gm_lp_adv && gm_lp_hit == 2'b11);

endmodule

`default_nettype none
bind gm_ifu gm_ifu_cov #(
    .FTQ_ENTRIES(FTQ_ENTRIES),
    .FTQ_IDX_W  (FTQ_IDX_W)
) u_gm_ifu_cov (
    .clk(clk),
    .rst_n(gm_ifu_rst_n),
    .gm_iag_adv_p0(gm_iag_adv_p0),
    .gm_iag_rdr_valid(gm_iag_rdr_valid),
    .gm_iag_rdr_kind(gm_iag_rdr_kind),
    .gm_iag_rdr_ftq_idx(gm_iag_rdr_ftq_idx),
    .gm_iag_rdr_cold(gm_iag_rdr_cold),
    .gm_iag_alloc_idx(gm_iag_alloc_idx),
    .gm_iag_idx_q(u_iag.gm_iag_idx_q),
    .gm_iag_ser_accept(gm_iag_ser_accept),
    .gm_iag_req_valid_q(u_iag.gm_iag_req_valid_q),
    .gm_iag_is_mispred(u_iag.gm_iag_is_mispred),
    .gm_iag_req_rest(u_iag.gm_iag_req_rest_q),
    .gm_iag_wait_q(u_iag.gm_iag_wait_q),
    .gm_iag_bad_now(u_iag.gm_iag_bad_now),
    .gm_iag_req_applied(u_iag.u_rdrq.gm_iag_req_valid_q),
    .gm_iag_lane_raw(u_iag.u_rdrq.gm_iag_lane_raw),
    .gm_iag_lane_req(u_iag.u_rdrq.gm_iag_lane_req),
    .gm_iag_ser_raw(u_iag.u_rdrq.gm_ifu_ser_valid),
    .gm_iag_ser_req(u_iag.u_rdrq.gm_iag_ser_req),
    .gm_iag_dsrc_eff(u_iag.gm_iag_dsrc_eff),
    .gm_iag_entry_valid(u_iag.gm_iag_entry_valid),
    .gm_iag_dinfo(u_iag.gm_iag_sel_dinfo),
    .gm_cfg_ser_req(gm_cfg_ser_req),
    .gm_cfg_ser_cold(gm_cfg_ser_cold),
    .gm_cfg_owner_change(u_cfg.gm_cfg_owner_change),
    .gm_cfg_ser_priv_q(u_cfg.gm_cfg_ser_priv_q),
    .gm_cfg_priv(gm_cfg_priv),
    .gm_cfg_ser_cmd_q(u_cfg.gm_cfg_ser_cmd_q),
    .gm_cfg_part_en(gm_cfg_part_en),
    .gm_cfg_fencei(gm_cfg_fencei),
    .gm_cfg_sfence(gm_cfg_sfence),
    .gm_cfg_sfence_addr_valid(gm_cfg_sfence_addr_valid),
    .gm_ftq_head_idx(gm_ftq_head_idx),
    .gm_ftq_used(u_ftq.gm_ftq_used),
    .gm_ftq_src_iag_f0(u_ftq.gm_ftq_src_iag_f0),
    .gm_ftq_fetch_valid_f0(gm_ftq_fetch_valid_f0),
    .gm_ftq_fetch_idx_f0(gm_ftq_fetch_idx_f0),
    .gm_icache_fetch_fire_f0(gm_icache_fetch_fire_f0),
    .gm_icache_tlb_req_f0(gm_icache_tlb_req_f0),
    .gm_itlb_miss_f0(gm_itlb_miss_f0),
    .gm_cbp_valid_q(u_cbp.gm_cbp_valid_q),
    .gm_btb_rd_vld_p2_q(u_btb.gm_btb_rd_vld_p2_q),
    .gm_btb_mid_vld_p1_q(u_btb.gm_btb_mid_vld_p1_q),
    .gm_btb_out_vld_p0_q(u_btb.gm_btb_out_vld_p0_q),
    .gm_ijp_valid_q(u_ijp.gm_ijp_valid_q),
    .gm_cbp_steal_q(u_cbp.gm_cbp_steal_q),
    .gm_btb_stole(u_btb.gm_btb_stole),
    .gm_ijp_steal_q(u_ijp.gm_ijp_steal_q),
    .gm_dip_steal_go(u_dip.gm_dip_steal && u_dip.gm_dip_pred_read &&
                     (u_dip.gm_dip_rd_go || u_dip.gm_dip_wr_go)),
    .gm_align_mf_valid(gm_align_mf_valid),
    .gm_align_mf_ftq_idx(gm_align_mf_ftq_idx),
    .gm_align_hv(u_align.gm_align_hv),
    .gm_align_sin(u_align.gm_align_sin),
    .gm_align_h_fault(u_align.gm_align_h_fault),
    .gm_align_hd_latched_q(u_align.gm_align_hd_latched_q),
    .gm_align_h_pc(u_align.gm_align_h_pc),
    .gm_align_h_idx(u_align.gm_align_h_idx),
    .gm_align_hd_wait_q(u_align.gm_align_hd_wait_q),
    .gm_align_buf_count_q(u_align.u_ibuf.gm_align_count_q),
    .gm_icache_mshr_live(u_icache.gm_icache_mshr_valid),
    .gm_ifu_r_valid(gm_ifu_r_valid),
    .gm_ifu_r_id(gm_ifu_r_id),
    .gm_ifu_r_last(gm_ifu_r_last),
    .gm_ghm_discard_t(u_ghm.u_trnq.gm_ghm_discard_t),
    .gm_ghm_used_t(u_ghm.u_trnq.gm_ghm_used_t),
    .gm_itlb_sfence_big_hit(|(u_itlb.gm_itlb_fence_hit & u_itlb.gm_itlb_big_q & u_itlb.gm_itlb_valid_q)),
    .gm_lp_adv(u_lp.gm_iag_lp_adv),
    .gm_lp_reach(u_lp.gm_iag_lp_reach),
    .gm_lp_hit(u_lp.gm_lp_hit_p0),
    .gm_lp_ovr(u_lp.gm_lp_ovr_p0),
    .gm_lp_stat_wrong(u_lp.gm_lp_stat_wrong),
    .gm_lp_valid_q(u_lp.gm_lp_valid_q),
    .gm_lp_load(u_lp.gm_iag_lp_load),
    .gm_lp_fix(u_lp.gm_iag_lp_fix),
    .gm_lp_fix_meta(u_lp.gm_iag_lp_fix_meta),
    .gm_lp_snap(u_lp.gm_lp_snap_p0)
);
`default_nettype wire
