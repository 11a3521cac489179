// unit harness shell: splits wide buses into fields the C++ side can drive
module tb_iag_top (
    input  logic        clk,
    input  logic        rst_n,
    input  logic [55:0] reset_pc,
    // resolve lanes
    input  logic [ 1:0] res_valid,
    input  logic [ 7:0] res_idx0,
    input  logic [ 7:0] res_idx1,
    input  logic [ 3:0] res_off0,
    input  logic [ 3:0] res_off1,
    input  logic [ 1:0] res_slot,
    input  logic [ 1:0] res_kind0,
    input  logic [ 1:0] res_kind1,
    input  logic [ 1:0] res_taken,
    input  logic [63:0] res_target0,
    input  logic [63:0] res_target1,
    input  logic [55:0] res_pc0,
    input  logic [55:0] res_pc1,
    input  logic        dec_valid,
    input  logic        dec_ready,
    input  logic        urgent,
    // misfetch
    input  logic        mf_valid,
    input  logic [ 7:0] mf_idx,
    input  logic [ 3:0] mf_offset,
    input  logic [20:0] mf_dinfo,
    input  logic [55:0] mf_target0,
    input  logic [55:0] mf_target1,
    // serializing commit on the port, its registered copy, and mode
    input  logic        ser_req,
    input  logic [ 7:0] ser_idx,
    input  logic [ 3:0] ser_off,
    input  logic [63:0] ser_pc,
    input  logic        ser_cold,
    input  logic        ser_warm,
    input  logic [ 3:0] ser_q_off,
    input  logic [63:0] ser_q_pc,
    input  logic [ 6:0] cfg_enable,
    input  logic        cfg_policy,
    input  logic [ 5:0] cfg_owner,
    input  logic [ 1:0] cfg_mode,
    // fetch target queue
    input  logic        room,
    input  logic [ 7:0] head,
    input  logic [55:0] rd_pc,
    input  logic [20:0] rd_dinfo,
    input  logic [ 2:0] rd_dsrc,
    input  logic [ 1:0] rd_taken,
    input  logic [55:0] rd_tgt0,
    input  logic [55:0] rd_tgt1,
    input  logic [ 1:0] rd_tgtv,
    input  logic [55:0] rd_ijp,
    input  logic        rd_ijpv,
    input  logic [55:0] rd_ras,
    input  logic [ 2:0] rd_ways,
    input  logic [ 1:0] rd_btbhit,
    input  logic [20:0] rd_ftdi,
    input  logic        rd_ftdiv,
    input  logic [ 1:0] rd_exit,
    input  logic [55:0] rd_next,
    input  logic [ 1:0] rd_reach,
    input  logic        rd_fault,
    input  logic [63:0] rd_meta,
    input  logic        pdi_valid,
    input  logic [20:0] pdi,
    input  logic [55:0] pd_target0,
    input  logic [55:0] pd_target1,
    input  logic [ 1:0] rd_res_taken,
    input  logic [ 1:0] rd_res_valid,
    input  logic [ 7:0] pre_slot0,
    input  logic [ 7:0] pre_slot1,
    input  logic [ 2:0] pre_ways,
    input  logic        pre_ftdiv,
    input  logic [20:0] pre_ftdi,
    // tables
    input  logic [ 1:0] cbp_taken,
    input  logic [63:0] cbp_seed,
    input  logic        cbp_stall,
    input  logic [20:0] w0_dinfo,
    input  logic [20:0] w0_ftdi,
    input  logic        w0_ftdiv,
    input  logic [21:0] w0_tgt0,
    input  logic [21:0] w0_tgt1,
    input  logic [ 2:0] w0_ways,
    input  logic [20:0] w1_dinfo,
    input  logic [20:0] w1_ftdi,
    input  logic        w1_ftdiv,
    input  logic [21:0] w1_tgt0,
    input  logic [21:0] w1_tgt1,
    input  logic [ 2:0] w1_ways,
    input  logic [ 1:0] btb_hit,
    input  logic [63:0] btb_seed,
    input  logic        btb_stall,
    input  logic        ijp_valid,
    input  logic [55:0] ijp_target,
    input  logic [63:0] ijp_seed,
    input  logic        ijp_stall,
    input  logic        ret_valid,
    input  logic [20:0] ret_dinfo,
    input  logic        two_valid,
    input  logic [20:0] two_dinfo,
    input  logic [63:0] dip_seed,
    input  logic        dip_stall,
    input  logic        ras_valid,
    input  logic [55:0] ras_top,
    input  logic        ras_rdr_valid,
    // loop predictor
    input  logic [ 3:0] lp_hit,
    input  logic [ 3:0] lp_ovr,
    input  logic [ 3:0] lp_dir,
    input  logic [63:0] lp_meta0,
    input  logic [63:0] lp_meta1,
    input  logic [63:0] lp_seed,
    input  logic [63:0] lp_found_meta,
    input  logic [ 1:0] lp_found_ovr,
    input  logic [ 1:0] lp_found_dir,
    input  logic [63:0] rd_lpm,
    // outputs
    output logic        adv,
    output logic        tbl_adv,
    output logic        valid,
    output logic        entry,
    output logic [55:0] pc,
    output logic [ 7:0] idx,
    output logic [ 3:0] epoch,
    output logic [ 1:0] hist_cnt,
    output logic [ 1:0] hist_bits,
    output logic [ 1:0] ras_op,
    output logic [55:0] ras_push,
    output logic        wr,
    output logic [ 7:0] wr_idx,
    output logic [55:0] w_pc,
    output logic [20:0] w_dinfo,
    output logic [ 2:0] w_dsrc,
    output logic [ 1:0] w_taken,
    output logic [55:0] w_tgt0,
    output logic [55:0] w_tgt1,
    output logic [ 1:0] w_tgtv,
    output logic [55:0] w_ijp,
    output logic        w_ijpv,
    output logic [55:0] w_ras,
    output logic [ 2:0] w_ways,
    output logic [ 1:0] w_btbhit,
    output logic [20:0] w_ftdi,
    output logic        w_ftdiv,
    output logic [ 1:0] w_exit,
    output logic [55:0] w_next,
    output logic [ 5:0] w_owner,
    output logic        w_fault,
    output logic [ 1:0] w_reach,
    output logic        w_policy,
    output logic        w_meta_live,
    output logic        w_meta_rd,
    output logic        rdr_valid,
    output logic [ 1:0] rdr_kind,
    output logic [ 7:0] rdr_idx,
    output logic        rdr_slot,
    output logic [ 3:0] rdr_offset,
    output logic        rdr_cold,
    output logic [ 1:0] rdr_hist_cnt,
    output logic [ 1:0] rdr_hist_bits,
    output logic [ 1:0] rdr_ras_op,
    output logic [55:0] rdr_ras_push,
    output logic [ 7:0] rdr_fetch_idx,
    output logic [ 3:0] rdr_fetch_off,
    output logic [ 7:0] alloc_idx,
    output logic [63:0] bad_pc,
    output logic        ser_accept,
    output logic        restore,
    output logic [63:0] rs_cbp,
    output logic [63:0] rs_btb,
    output logic [63:0] rs_ijp,
    output logic [63:0] rs_dip,
    output logic        rs_whole,
    output logic [15:0] snap_w_cbp,
    output logic [15:0] snap_w_btb,
    output logic [15:0] snap_w_ijp,
    output logic [15:0] snap_w_dip,
    output logic [ 7:0] rd_idx,
    output logic [ 7:0] pre_idx,
    output logic        fix_wr,
    output logic [ 7:0] fix_idx,
    output logic [ 1:0] fix_exit,
    output logic [55:0] fix_next,
    output logic        sq_valid,
    output logic [ 1:0] sq_kind,
    output logic [ 7:0] sq_idx,
    output logic        fast_valid,
    output logic [55:0] fast_pc,
    output logic        trn_urgent,
    output logic [63:0] w_lpm,
    output logic [55:0] lp_pc,
    output logic [ 1:0] lp_dinfo_valid,
    output logic [20:0] lp_dinfo0,
    output logic [20:0] lp_dinfo1,
    output logic [ 1:0] lp_sel,
    output logic        lp_adv,
    output logic [ 1:0] lp_reach,
    output logic [ 1:0] lp_taken,
    output logic        lp_load,
    output logic [63:0] lp_counts,
    output logic        lp_counts_whole,
    output logic        lp_fix,
    output logic [63:0] lp_fix_meta,
    output logic [ 5:0] lp_fix_owner,
    output logic [ 1:0] lp_fix_reach,
    output logic [ 1:0] lp_fix_taken,
    output logic [55:0] lp_fix_pc,
    output logic [ 1:0] lp_fix_look,
    output logic [ 7:0] lp_fix_look_off,
    output logic [ 1:0] lp_fix_look_reach,
    output logic [ 1:0] lp_fix_look_taken,
    output logic [15:0] lp_ms_w,
    output logic [15:0] lp_ms_off_lsb,
    output logic [15:0] lp_ms_way_lsb
);

  `include "gm_defs.vh"

  parameter integer FTQ_ENTRIES = 32;
  localparam integer FTQ_IDX_W = $clog2(FTQ_ENTRIES);

  function automatic [GM_BTBE_W-1:0] pack_entry(input [20:0] dinfo, input [20:0] ftdi, input ftdiv,
                                                input [21:0] tgt0, input [21:0] tgt1,
                                                input [2:0] ways);
    pack_entry = '0;
    pack_entry[GM_BTBE_DINFO_LSB+:GM_DINFO_W] = dinfo;
    pack_entry[GM_BTBE_FTDI_LSB+:GM_DINFO_W] = ftdi;
    pack_entry[GM_BTBE_FTDI_VALID_BIT] = ftdiv;
    pack_entry[GM_BTBE_TGT0_LSB+:GM_BTBT_W] = tgt0;
    pack_entry[GM_BTBE_TGT1_LSB+:GM_BTBT_W] = tgt1;
    pack_entry[GM_BTBE_WAYS_LSB+:3] = ways;
  endfunction

  // seeds fill metadata and snapshots by repetition
  function automatic [2047:0] fill(input [63:0] seed);
    for (int i = 0; i < 32; i++) fill[i*64+:64] = seed;
  endfunction

  logic [2*FTQ_IDX_W-1:0] res_idx;
  logic [GM_FR_W-1:0] rd_rec;
  logic [GM_FR_W-1:0] wr_rec;
  logic [GM_CBP_SNAP_W-1:0] restore_cbp;
  logic [GM_BTB_SNAP_W-1:0] restore_btb;
  logic [GM_IJP_SNAP_W-1:0] restore_ijp;
  logic [GM_DIP_SNAP_W-1:0] restore_dip;
  logic [GM_VA_W-1:0] restart_pc;
  logic [FTQ_IDX_W-1:0] idx_w;
  logic [FTQ_IDX_W-1:0] wr_idx_w;
  logic [FTQ_IDX_W-1:0] rdr_idx_w;
  logic [FTQ_IDX_W-1:0] fetch_idx_w;
  logic [FTQ_IDX_W-1:0] alloc_w;
  logic [FTQ_IDX_W-1:0] rd_idx_w;
  logic [FTQ_IDX_W-1:0] sq_idx_w;
  logic [FTQ_IDX_W-1:0] pre_idx_w;
  logic [FTQ_IDX_W-1:0] fix_idx_w;

  assign res_idx = {res_idx1[FTQ_IDX_W-1:0], res_idx0[FTQ_IDX_W-1:0]};

  always_comb begin
    rd_rec = '0;
    rd_rec[GM_FR_PC_LSB+:GM_VA_W] = rd_pc;
    rd_rec[GM_FR_DINFO_LSB+:GM_DINFO_W] = rd_dinfo;
    rd_rec[GM_FR_DSRC_LSB+:GM_DSRC_W] = rd_dsrc;
    rd_rec[GM_FR_TAKEN_LSB+:2] = rd_taken;
    rd_rec[GM_FR_TGT0_LSB+:GM_VA_W] = rd_tgt0;
    rd_rec[GM_FR_TGT1_LSB+:GM_VA_W] = rd_tgt1;
    rd_rec[GM_FR_TGTV_LSB+:2] = rd_tgtv;
    rd_rec[GM_FR_IJP_LSB+:GM_VA_W] = rd_ijp;
    rd_rec[GM_FR_IJPV_BIT] = rd_ijpv;
    rd_rec[GM_FR_RAS_LSB+:GM_VA_W] = rd_ras;
    rd_rec[GM_FR_WAYS_LSB+:3] = rd_ways;
    rd_rec[GM_FR_BTBHIT_LSB+:2] = rd_btbhit;
    rd_rec[GM_FR_FTDI_LSB+:GM_DINFO_W] = rd_ftdi;
    rd_rec[GM_FR_FTDIV_BIT] = rd_ftdiv;
    rd_rec[GM_FR_EXIT_LSB+:GM_EXIT_W] = rd_exit;
    rd_rec[GM_FR_NEXT_LSB+:GM_VA_W] = rd_next;
    rd_rec[GM_FR_OWNER_LSB+:GM_OWNER_W] = cfg_owner;
    rd_rec[GM_FR_REACH_LSB+:GM_REACH_W] = rd_reach;
    rd_rec[GM_FR_FAULT_BIT] = rd_fault;
    rd_rec[GM_FR_POLICY_BIT] = cfg_policy;
    rd_rec[GM_FR_CBPM_LSB+:GM_CBP_META_W] = fill(rd_meta) >> 1;
    rd_rec[GM_FR_BTBM_LSB+:GM_BTB_META_W] = fill(rd_meta) >> 2;
    rd_rec[GM_FR_IJPM_LSB+:GM_IJP_META_W] = fill(rd_meta) >> 3;
    rd_rec[GM_FR_DIPM_LSB+:GM_DIP_META_W] = fill(rd_meta) >> 4;
    rd_rec[GM_FR_LPM_LSB+:GM_LP_META_W] = GM_LP_META_W'(rd_lpm);
  end

  logic [GM_LP_SNAP_W-1:0] lp_counts_w;
  logic [GM_LP_META_W-1:0] lp_fix_meta_w;

  gm_iag #(
      .FTQ_ENTRIES(FTQ_ENTRIES),
      .FTQ_IDX_W  (FTQ_IDX_W)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .gm_ifu_reset_pc(reset_pc),
      .gm_iag_adv_p0(adv),
      .gm_iag_tbl_adv_p0(tbl_adv),
      .gm_iag_valid_p0(valid),
      .gm_iag_entry_p0(entry),
      .gm_iag_pc_p0(pc),
      .gm_iag_ftq_idx_p0(idx_w),
      .gm_iag_epoch(epoch),
      .gm_iag_hist_cnt_p0(hist_cnt),
      .gm_iag_hist_bits_p0(hist_bits),
      .gm_iag_ras_op_p0(ras_op),
      .gm_iag_ras_push_pc_p0(ras_push),
      .gm_iag_ftq_wr_p0(wr),
      .gm_iag_ftq_wr_idx_p0(wr_idx_w),
      .gm_iag_ftq_rec_p0(wr_rec),
      .gm_iag_rdr_valid(rdr_valid),
      .gm_iag_rdr_kind(rdr_kind),
      .gm_iag_rdr_ftq_idx(rdr_idx_w),
      .gm_iag_rdr_slot(rdr_slot),
      .gm_iag_rdr_offset(rdr_offset),
      .gm_iag_rdr_cold(rdr_cold),
      .gm_iag_rdr_hist_cnt(rdr_hist_cnt),
      .gm_iag_rdr_hist_bits(rdr_hist_bits),
      .gm_iag_rdr_ras_op(rdr_ras_op),
      .gm_iag_rdr_ras_push_pc(rdr_ras_push),
      .gm_iag_rdr_fetch_idx(fetch_idx_w),
      .gm_iag_rdr_fetch_offset(rdr_fetch_off),
      .gm_iag_alloc_idx(alloc_w),
      .gm_iag_bad_pc(bad_pc),
      .gm_iag_ser_accept(ser_accept),
      .gm_iag_ahead_p0(),
      .gm_iag_ahead_cbp(),
      .gm_iag_ahead_btb(),
      .gm_iag_ahead_ijp(),
      .gm_iag_ahead_dip(),
      .gm_iag_restore_p0(restore),
      .gm_iag_restore_cbp(restore_cbp),
      .gm_iag_restore_btb(restore_btb),
      .gm_iag_restore_ijp(restore_ijp),
      .gm_iag_restore_dip(restore_dip),
      .gm_iag_restart_pc(restart_pc),
      .gm_iag_ret_early(),
      .gm_iag_ret_early_pc(),
      .gm_iag_rdr_early(),
      .gm_iag_sq_valid(sq_valid),
      .gm_iag_sq_kind(sq_kind),
      .gm_iag_sq_ftq_idx(sq_idx_w),
      .gm_iag_fast_valid(fast_valid),
      .gm_iag_fast_pc(fast_pc),
      .gm_iag_trn_urgent(trn_urgent),
      .gm_ghm_trn_urgent(urgent),
      .gm_ifu_res_valid(res_valid),
      .gm_ifu_res_ftq_idx(res_idx),
      .gm_ifu_res_offset({res_off1, res_off0}),
      .gm_ifu_res_slot(res_slot),
      .gm_ifu_res_kind({res_kind1, res_kind0}),
      .gm_ifu_res_taken(res_taken),
      .gm_ifu_res_target({res_target1, res_target0}),
      .gm_ftq_res_pc({res_pc1, res_pc0}),
      .gm_ifu_ser_valid(ser_req),
      .gm_ifu_ser_ftq_idx(ser_idx[FTQ_IDX_W-1:0]),
      .gm_ifu_ser_offset(ser_off),
      .gm_ifu_ser_pc(ser_pc),
      .gm_ifu_dec_valid(dec_valid),
      .gm_ifu_dec_ready(dec_ready),
      .gm_align_mf_valid(mf_valid),
      .gm_align_mf_ftq_idx(mf_idx[FTQ_IDX_W-1:0]),
      .gm_align_mf_offset(mf_offset[GM_HW_OFF_W-1:0]),
      .gm_align_mf_dinfo(mf_dinfo),
      .gm_align_mf_target0(mf_target0),
      .gm_align_mf_target1(mf_target1),
      .gm_cfg_ser_offset(ser_q_off),
      .gm_cfg_ser_pc(ser_q_pc),
      .gm_cfg_ser_warm(ser_warm),
      .gm_cfg_ser_cold(ser_cold),
      .gm_cfg_enable(cfg_enable),
      .gm_cfg_policy(cfg_policy),
      .gm_cfg_owner(cfg_owner),
      .gm_cfg_mode(cfg_mode),
      .gm_ftq_room_p0(room),
      .gm_ftq_head_idx(head[FTQ_IDX_W-1:0]),
      .gm_iag_ftq_rd_idx(rd_idx_w),
      .gm_iag_ftq_fix_wr(fix_wr),
      .gm_iag_ftq_fix_idx(fix_idx_w),
      .gm_iag_ftq_fix_exit(fix_exit),
      .gm_iag_ftq_fix_next(fix_next),
      .gm_iag_ftq_pre_idx(pre_idx_w),
      .gm_ftq_pre_slot0(pre_slot0),
      .gm_ftq_pre_slot1(pre_slot1),
      .gm_ftq_pre_ways(pre_ways),
      .gm_ftq_pre_ftdi_valid(pre_ftdiv),
      .gm_ftq_pre_ftdi(pre_ftdi),
      .gm_ftq_rd_rec(rd_rec),
      .gm_ftq_rd_fix_dinfo(pdi_valid ? pdi : rd_rec[GM_FR_DINFO_LSB+:GM_DINFO_W]),
      .gm_ftq_rd_fix_target0(pdi_valid ? pd_target0 : rd_rec[GM_FR_TGT0_LSB+:GM_VA_W]),
      .gm_ftq_rd_fix_target1(pdi_valid ? pd_target1 : rd_rec[GM_FR_TGT1_LSB+:GM_VA_W]),
      .gm_ftq_rd_fix_dir_valid(pdi_valid ? 2'b11 : rd_rec[GM_FR_TGTV_LSB+:2]),
      .gm_ftq_rd_res_taken(rd_res_taken),
      .gm_ftq_rd_res_valid(rd_res_valid),
      .gm_cbp_taken_p0(cbp_taken),
      .gm_cbp_meta_p0(GM_CBP_META_W'(fill(cbp_seed))),
      .gm_cbp_snap_p0(GM_CBP_SNAP_W'(fill(cbp_seed))),
      .gm_cbp_stall_p0(cbp_stall),
      .gm_btb_way0_p0(pack_entry(w0_dinfo, w0_ftdi, w0_ftdiv, w0_tgt0, w0_tgt1, w0_ways)),
      .gm_btb_way1_p0(pack_entry(w1_dinfo, w1_ftdi, w1_ftdiv, w1_tgt0, w1_tgt1, w1_ways)),
      .gm_btb_hit_p0(btb_hit),
      .gm_btb_meta_p0(GM_BTB_META_W'(fill(btb_seed))),
      .gm_btb_snap_p0(GM_BTB_SNAP_W'(fill(btb_seed))),
      .gm_btb_stall_p0(btb_stall),
      .gm_ijp_valid_p0(ijp_valid),
      .gm_ijp_target_p0(ijp_target),
      .gm_ijp_meta_p0(GM_IJP_META_W'(fill(ijp_seed))),
      .gm_ijp_snap_p0(GM_IJP_SNAP_W'(fill(ijp_seed))),
      .gm_ijp_stall_p0(ijp_stall),
      .gm_dip_ret_valid_p0(ret_valid),
      .gm_dip_ret_dinfo_p0(ret_dinfo),
      .gm_dip_two_valid_p0(two_valid),
      .gm_dip_two_dinfo_p0(two_dinfo),
      .gm_dip_meta_p0(GM_DIP_META_W'(fill(dip_seed))),
      .gm_dip_snap_p0(GM_DIP_SNAP_W'(fill(dip_seed))),
      .gm_dip_stall_p0(dip_stall),
      .gm_ras_valid_p0(ras_valid),
      .gm_ras_top_p0(ras_top),
      .gm_iag_ras_early(),
      .gm_iag_ras_early_idx(),
      .gm_iag_ras_early_op(),
      .gm_iag_ras_early_push_pc(),
      .gm_ras_rdr_valid(ras_rdr_valid),
      .gm_iag_lp_pc(lp_pc),
      .gm_iag_lp_way_dinfo_valid(lp_dinfo_valid),
      .gm_iag_lp_way_dinfo({lp_dinfo1, lp_dinfo0}),
      .gm_lp_way_hit_p0(lp_hit),
      .gm_lp_way_ovr_p0(lp_ovr),
      .gm_lp_way_dir_p0(lp_dir),
      .gm_lp_way_meta_p0({GM_LP_META_W'(lp_meta1), GM_LP_META_W'(lp_meta0)}),
      .gm_iag_lp_sel(lp_sel),
      .gm_iag_lp_adv(lp_adv),
      .gm_iag_lp_reach(lp_reach),
      .gm_iag_lp_taken(lp_taken),
      .gm_lp_snap_p0(GM_LP_SNAP_W'(fill(lp_seed))),
      .gm_iag_lp_load(lp_load),
      .gm_iag_lp_counts(lp_counts_w),
      .gm_iag_lp_fix(lp_fix),
      .gm_iag_lp_fix_meta(lp_fix_meta_w),
      .gm_iag_lp_fix_owner(lp_fix_owner),
      .gm_iag_lp_fix_reach(lp_fix_reach),
      .gm_iag_lp_fix_taken(lp_fix_taken),
      .gm_iag_lp_fix_pc(lp_fix_pc),
      .gm_iag_lp_fix_look(lp_fix_look),
      .gm_iag_lp_fix_look_off(lp_fix_look_off),
      .gm_iag_lp_fix_look_reach(lp_fix_look_reach),
      .gm_iag_lp_fix_look_taken(lp_fix_look_taken),
      .gm_lp_fix_found_meta(GM_LP_META_W'(lp_found_meta)),
      .gm_lp_fix_found_ovr(lp_found_ovr),
      .gm_lp_fix_found_dir(lp_found_dir)
  );

  assign w_lpm = 64'(wr_rec[GM_FR_LPM_LSB+:GM_LP_META_W]);
  assign lp_counts = lp_counts_w[63:0];
  assign lp_counts_whole = lp_counts_w == GM_LP_SNAP_W'(fill(lp_counts_w[63:0]));
  assign lp_fix_meta = 64'(lp_fix_meta_w);
  assign lp_ms_w = 16'(GM_LP_MS_W);
  assign lp_ms_off_lsb = 16'(GM_LP_MS_OFF_LSB);
  assign lp_ms_way_lsb = 16'(GM_LP_MS_WAY_LSB);

  assign idx = 8'(idx_w);
  assign wr_idx = 8'(wr_idx_w);
  assign rdr_idx = 8'(rdr_idx_w);
  assign rdr_fetch_idx = 8'(fetch_idx_w);
  assign alloc_idx = 8'(alloc_w);
  assign rd_idx = 8'(rd_idx_w);
  assign sq_idx = 8'(sq_idx_w);
  assign pre_idx = 8'(pre_idx_w);
  assign fix_idx = 8'(fix_idx_w);

  assign w_pc = wr_rec[GM_FR_PC_LSB+:GM_VA_W];
  assign w_dinfo = wr_rec[GM_FR_DINFO_LSB+:GM_DINFO_W];
  assign w_dsrc = wr_rec[GM_FR_DSRC_LSB+:GM_DSRC_W];
  assign w_taken = wr_rec[GM_FR_TAKEN_LSB+:2];
  assign w_tgt0 = wr_rec[GM_FR_TGT0_LSB+:GM_VA_W];
  assign w_tgt1 = wr_rec[GM_FR_TGT1_LSB+:GM_VA_W];
  assign w_tgtv = wr_rec[GM_FR_TGTV_LSB+:2];
  assign w_ijp = wr_rec[GM_FR_IJP_LSB+:GM_VA_W];
  assign w_ijpv = wr_rec[GM_FR_IJPV_BIT];
  assign w_ras = wr_rec[GM_FR_RAS_LSB+:GM_VA_W];
  assign w_ways = wr_rec[GM_FR_WAYS_LSB+:3];
  assign w_btbhit = wr_rec[GM_FR_BTBHIT_LSB+:2];
  assign w_ftdi = wr_rec[GM_FR_FTDI_LSB+:GM_DINFO_W];
  assign w_ftdiv = wr_rec[GM_FR_FTDIV_BIT];
  assign w_exit = wr_rec[GM_FR_EXIT_LSB+:GM_EXIT_W];
  assign w_next = wr_rec[GM_FR_NEXT_LSB+:GM_VA_W];
  assign w_owner = wr_rec[GM_FR_OWNER_LSB+:GM_OWNER_W];
  assign w_fault = wr_rec[GM_FR_FAULT_BIT];
  assign w_reach = wr_rec[GM_FR_REACH_LSB+:GM_REACH_W];
  assign w_policy = wr_rec[GM_FR_POLICY_BIT];
  assign w_meta_live = (wr_rec[GM_FR_CBPM_LSB+:GM_CBP_META_W] == GM_CBP_META_W'(fill(
      cbp_seed
  ))) && (wr_rec[GM_FR_BTBM_LSB+:GM_BTB_META_W] == GM_BTB_META_W'(fill(
      btb_seed
  ))) && (wr_rec[GM_FR_IJPM_LSB+:GM_IJP_META_W] == GM_IJP_META_W'(fill(
      ijp_seed
  ))) && (wr_rec[GM_FR_DIPM_LSB+:GM_DIP_META_W] == GM_DIP_META_W'(fill(
      dip_seed
  )));
  assign w_meta_rd = (wr_rec[GM_FR_CBPM_LSB+:GM_CBP_META_W] == GM_CBP_META_W'(fill(
      rd_meta
  ) >> 1)) && (wr_rec[GM_FR_BTBM_LSB+:GM_BTB_META_W] == GM_BTB_META_W'(fill(
      rd_meta
  ) >> 2)) && (wr_rec[GM_FR_IJPM_LSB+:GM_IJP_META_W] == GM_IJP_META_W'(fill(
      rd_meta
  ) >> 3)) && (wr_rec[GM_FR_DIPM_LSB+:GM_DIP_META_W] == GM_DIP_META_W'(fill(
      rd_meta
  ) >> 4));

  // a snapshot narrower than 64 bits comes back zero-extended
  assign rs_cbp = 64'(restore_cbp);
  assign rs_btb = 64'(restore_btb);
  assign rs_ijp = 64'(restore_ijp);
  assign rs_dip = 64'(restore_dip);
  // layout of the BTB output stage inside its checkpoint field
  assign snap_w_cbp = 16'(GM_CBP_SNAP_W);
  assign snap_w_btb = 16'(GM_BTB_SNAP_W);
  assign snap_w_ijp = 16'(GM_IJP_SNAP_W);
  assign snap_w_dip = 16'(GM_DIP_SNAP_W);
  assign rs_whole = (restore_cbp == GM_CBP_SNAP_W'(fill(
      rs_cbp
  ))) && (restore_btb == GM_BTB_SNAP_W'(fill(
      rs_btb
  ))) && (restore_ijp == GM_IJP_SNAP_W'(fill(
      rs_ijp
  ))) && (restore_dip == GM_DIP_SNAP_W'(fill(
      rs_dip
  )));

endmodule
