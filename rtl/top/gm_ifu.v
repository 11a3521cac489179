module gm_ifu (
    clk,
    rst_n,
    gm_ifu_reset_pc,
    gm_ifu_psel,
    gm_ifu_penable,
    gm_ifu_pwrite,
    gm_ifu_paddr,
    gm_ifu_pwdata,
    gm_ifu_pstrb,
    gm_ifu_pprot,
    gm_ifu_prdata,
    gm_ifu_pready,
    gm_ifu_pslverr,
    gm_ifu_ser_valid,
    gm_ifu_ser_ftq_idx,
    gm_ifu_ser_offset,
    gm_ifu_ser_pc,
    gm_ifu_ser_priv,
    gm_ifu_ser_satp_mode,
    gm_ifu_ser_asid,
    gm_ifu_ser_cmd,
    gm_ifu_ser_sfence_addr_valid,
    gm_ifu_ser_sfence_asid_valid,
    gm_ifu_ser_sfence_addr,
    gm_ifu_ser_sfence_asid,
    gm_ifu_res_valid,
    gm_ifu_res_ftq_idx,
    gm_ifu_res_offset,
    gm_ifu_res_slot,
    gm_ifu_res_kind,
    gm_ifu_res_taken,
    gm_ifu_res_target,
    gm_ifu_cmt_valid,
    gm_ifu_cmt_ftq_idx,
    gm_ifu_cmt_count,
    gm_ifu_ar_valid,
    gm_ifu_ar_ready,
    gm_ifu_ar_id,
    gm_ifu_ar_addr,
    gm_ifu_ar_len,
    gm_ifu_ar_size,
    gm_ifu_ar_burst,
    gm_ifu_ar_prot,
    gm_ifu_ar_cache,
    gm_ifu_r_valid,
    gm_ifu_r_ready,
    gm_ifu_r_id,
    gm_ifu_r_data,
    gm_ifu_r_resp,
    gm_ifu_r_last,
    gm_ifu_r_user,
    gm_ifu_hint_valid,
    gm_ifu_hint_ready,
    gm_ifu_hint_addr,
    gm_ifu_ptw_req_valid,
    gm_ifu_ptw_req_ready,
    gm_ifu_ptw_req_vpn,
    gm_ifu_ptw_req_asid,
    gm_ifu_ptw_req_mode,
    gm_ifu_ptw_resp_valid,
    gm_ifu_ptw_resp_ppn,
    gm_ifu_ptw_resp_level,
    gm_ifu_ptw_resp_perm,
    gm_ifu_ptw_resp_page_fault,
    gm_ifu_ptw_resp_access_fault,
    gm_ifu_dec_valid,
    gm_ifu_dec_ready,
    gm_ifu_dec_pc,
    gm_ifu_dec_instr,
    gm_ifu_dec_rvc,
    gm_ifu_dec_ftq_idx,
    gm_ifu_dec_offset,
    gm_ifu_dec_slot_valid,
    gm_ifu_dec_slot,
    gm_ifu_dec_pred_taken,
    gm_ifu_dec_pred_target,
    gm_ifu_dec_exc,
    gm_ifu_dec_exc_cause,
    gm_ifu_dec_exc_tval
);

  `include "gm_defs.vh"

  parameter integer BTB_ENTRIES = 4096;
  parameter integer FTQ_ENTRIES = 32;
  parameter integer RAS_ENTRIES = 32;
  parameter integer IC_WAYS = 4;

  localparam integer FTQ_IDX_W = $clog2(FTQ_ENTRIES);

  input clk;
  input rst_n;
  input [GM_VA_W-1:0] gm_ifu_reset_pc;
  input gm_ifu_psel;
  input gm_ifu_penable;
  input gm_ifu_pwrite;
  input [11:0] gm_ifu_paddr;
  input [31:0] gm_ifu_pwdata;
  input [3:0] gm_ifu_pstrb;
  input [2:0] gm_ifu_pprot;
  output [31:0] gm_ifu_prdata;
  output gm_ifu_pready;
  output gm_ifu_pslverr;
  input gm_ifu_ser_valid;
  input [FTQ_IDX_W-1:0] gm_ifu_ser_ftq_idx;
  input [GM_HW_OFF_W-1:0] gm_ifu_ser_offset;
  input [GM_XLEN-1:0] gm_ifu_ser_pc;
  input [GM_PRIV_W-1:0] gm_ifu_ser_priv;
  input [3:0] gm_ifu_ser_satp_mode;
  input [GM_ASID_W-1:0] gm_ifu_ser_asid;
  input [GM_SER_W-1:0] gm_ifu_ser_cmd;
  input gm_ifu_ser_sfence_addr_valid;
  input gm_ifu_ser_sfence_asid_valid;
  input [GM_XLEN-1:0] gm_ifu_ser_sfence_addr;
  input [GM_ASID_W-1:0] gm_ifu_ser_sfence_asid;
  input [1:0] gm_ifu_res_valid;
  input [2*FTQ_IDX_W-1:0] gm_ifu_res_ftq_idx;
  input [2*GM_HW_OFF_W-1:0] gm_ifu_res_offset;
  input [1:0] gm_ifu_res_slot;
  input [2*GM_RES_W-1:0] gm_ifu_res_kind;
  input [1:0] gm_ifu_res_taken;
  input [2*GM_XLEN-1:0] gm_ifu_res_target;
  input [1:0] gm_ifu_cmt_valid;
  input [2*FTQ_IDX_W-1:0] gm_ifu_cmt_ftq_idx;
  input [9:0] gm_ifu_cmt_count;
  output gm_ifu_ar_valid;
  input gm_ifu_ar_ready;
  output [GM_AXI_ID_W-1:0] gm_ifu_ar_id;
  output [GM_PA_W-1:0] gm_ifu_ar_addr;
  output [7:0] gm_ifu_ar_len;
  output [2:0] gm_ifu_ar_size;
  output [1:0] gm_ifu_ar_burst;
  output [2:0] gm_ifu_ar_prot;
  output [3:0] gm_ifu_ar_cache;
  input gm_ifu_r_valid;
  output gm_ifu_r_ready;
  input [GM_AXI_ID_W-1:0] gm_ifu_r_id;
  input [GM_AXI_DATA_W-1:0] gm_ifu_r_data;
  input [1:0] gm_ifu_r_resp;
  input gm_ifu_r_last;
  input [GM_AXI_RUSER_W-1:0] gm_ifu_r_user;
  output gm_ifu_hint_valid;
  input gm_ifu_hint_ready;
  output [GM_PA_W-1:0] gm_ifu_hint_addr;
  output gm_ifu_ptw_req_valid;
  input gm_ifu_ptw_req_ready;
  output [GM_VPN_W-1:0] gm_ifu_ptw_req_vpn;
  output [GM_ASID_W-1:0] gm_ifu_ptw_req_asid;
  output [GM_MODE_W-1:0] gm_ifu_ptw_req_mode;
  input gm_ifu_ptw_resp_valid;
  input [GM_PPN_W-1:0] gm_ifu_ptw_resp_ppn;
  input [GM_LVL_W-1:0] gm_ifu_ptw_resp_level;
  input [GM_PERM_W-1:0] gm_ifu_ptw_resp_perm;
  input gm_ifu_ptw_resp_page_fault;
  input gm_ifu_ptw_resp_access_fault;
  output [7:0] gm_ifu_dec_valid;
  input gm_ifu_dec_ready;
  output [8*GM_XLEN-1:0] gm_ifu_dec_pc;
  output [8*32-1:0] gm_ifu_dec_instr;
  output [7:0] gm_ifu_dec_rvc;
  output [8*FTQ_IDX_W-1:0] gm_ifu_dec_ftq_idx;
  output [8*GM_HW_OFF_W-1:0] gm_ifu_dec_offset;
  output [7:0] gm_ifu_dec_slot_valid;
  output [7:0] gm_ifu_dec_slot;
  output [7:0] gm_ifu_dec_pred_taken;
  output [8*GM_XLEN-1:0] gm_ifu_dec_pred_target;
  output [7:0] gm_ifu_dec_exc;
  output [3:0] gm_ifu_dec_exc_cause;
  output [GM_XLEN-1:0] gm_ifu_dec_exc_tval;

  wire gm_ifu_rst_n;
  wire gm_cfg_ser_req;
  wire [FTQ_IDX_W-1:0] gm_cfg_ser_ftq_idx;
  wire [GM_HW_OFF_W-1:0] gm_cfg_ser_offset;
  wire [GM_XLEN-1:0] gm_cfg_ser_pc;
  wire gm_cfg_ser_cold;
  wire gm_cfg_ser_load;
  wire [GM_PRIV_W-1:0] gm_cfg_ser_priv;
  wire [GM_MODE_W-1:0] gm_cfg_ser_mode;
  wire [GM_ASID_W-1:0] gm_cfg_ser_asid;
  wire [GM_EN_W-1:0] gm_cfg_enable;
  wire gm_cfg_pf_en;
  wire gm_cfg_policy;
  wire gm_cfg_part_en;
  wire gm_cfg_lp_en;
  wire gm_cfg_tpf_en;
  wire gm_cfg_tpf_end;
  wire gm_tpf_stat_hint;
  wire gm_tpf_stat_hinted_fill;
  wire gm_tpf_stat_drop;
  wire gm_icache_tpf_trig_valid;
  wire [GM_PA_W-7:0] gm_icache_tpf_trig_line;
  wire gm_tpf_trig_hit;
  wire gm_icache_tpf_fill_valid;
  wire [GM_PA_W-7:0] gm_icache_tpf_fill_line;
  wire [GM_OWNER_W-1:0] gm_icache_tpf_fill_owner;
  wire gm_icache_tpf_fill_hinted;
  wire gm_icache_tpf_fill_rec_en;
  wire gm_icache_tpf_fill_l2miss;
  wire [GM_OWNER_W-1:0] gm_cfg_owner;
  wire [GM_PRIV_W-1:0] gm_cfg_priv;
  wire [GM_MODE_W-1:0] gm_cfg_mode;
  wire [GM_FL_W-1:0] gm_cfg_flush;
  wire gm_cfg_fencei;
  wire gm_cfg_sfence;
  wire gm_cfg_sfence_addr_valid;
  wire gm_cfg_sfence_asid_valid;
  wire [GM_VPN_W-1:0] gm_cfg_sfence_vpn;
  wire [GM_ASID_W-1:0] gm_cfg_sfence_asid;
  wire gm_iag_adv_p0;
  wire gm_iag_valid_p0;
  wire gm_iag_entry_p0;
  wire [GM_VA_W-1:0] gm_iag_pc_p0;
  wire [FTQ_IDX_W-1:0] gm_iag_ftq_idx_p0;
  wire [GM_EPOCH_W-1:0] gm_iag_epoch;
  wire [1:0] gm_iag_hist_cnt_p0;
  wire [1:0] gm_iag_hist_bits_p0;
  wire [GM_RAS_OP_W-1:0] gm_iag_ras_op_p0;
  wire [GM_VA_W-1:0] gm_iag_ras_push_pc_p0;
  wire gm_iag_ftq_wr_p0;
  wire [FTQ_IDX_W-1:0] gm_iag_ftq_wr_idx_p0;
  wire [GM_FR_W-1:0] gm_iag_ftq_rec_p0;
  wire gm_iag_rdr_valid;
  wire [GM_RDR_W-1:0] gm_iag_rdr_kind;
  wire [FTQ_IDX_W-1:0] gm_iag_rdr_ftq_idx;
  wire gm_iag_rdr_slot;
  wire [GM_HW_OFF_W-1:0] gm_iag_rdr_offset;
  wire gm_iag_rdr_cold;
  wire gm_iag_rdr_check;
  wire [1:0] gm_iag_rdr_hist_cnt;
  wire [1:0] gm_iag_rdr_hist_bits;
  wire [GM_RAS_OP_W-1:0] gm_iag_rdr_ras_op;
  wire [GM_VA_W-1:0] gm_iag_rdr_ras_push_pc;
  wire [FTQ_IDX_W-1:0] gm_iag_rdr_fetch_idx;
  wire [GM_HW_OFF_W-1:0] gm_iag_rdr_fetch_offset;
  wire [FTQ_IDX_W-1:0] gm_iag_alloc_idx;
  wire [GM_XLEN-1:0] gm_iag_bad_pc;
  wire gm_iag_ser_accept;
  wire gm_iag_ahead_p0;
  wire gm_iag_ret_early;
  wire [GM_VA_W-1:0] gm_iag_ret_early_pc;
  wire gm_iag_rdr_early;
  wire [GM_CBP_AHEAD_W-1:0] gm_iag_ahead_cbp;
  wire [GM_BTB_AHEAD_W-1:0] gm_iag_ahead_btb;
  wire [GM_IJP_AHEAD_W-1:0] gm_iag_ahead_ijp;
  wire [GM_DIP_AHEAD_W-1:0] gm_iag_ahead_dip;
  wire gm_iag_ras_early;
  wire [FTQ_IDX_W-1:0] gm_iag_ras_early_idx;
  wire [GM_RAS_OP_W-1:0] gm_iag_ras_early_op;
  wire [GM_VA_W-1:0] gm_iag_ras_early_push_pc;
  wire gm_iag_ftq_fix_wr;
  wire [FTQ_IDX_W-1:0] gm_iag_ftq_fix_idx;
  wire [GM_EXIT_W-1:0] gm_iag_ftq_fix_exit;
  wire [GM_VA_W-1:0] gm_iag_ftq_fix_next;
  wire [FTQ_IDX_W-1:0] gm_iag_ftq_pre_idx;
  wire [GM_SLOT_W-1:0] gm_ftq_pre_slot0;
  wire [GM_SLOT_W-1:0] gm_ftq_pre_slot1;
  wire [2:0] gm_ftq_pre_ways;
  wire gm_ftq_pre_ftdi_valid;
  wire [GM_DINFO_W-1:0] gm_ftq_pre_ftdi;
  wire gm_iag_restore_p0;
  wire [GM_CBP_SNAP_W-1:0] gm_iag_restore_cbp;
  wire [GM_BTB_SNAP_W-1:0] gm_iag_restore_btb;
  wire [GM_IJP_SNAP_W-1:0] gm_iag_restore_ijp;
  wire [GM_DIP_SNAP_W-1:0] gm_iag_restore_dip;
  wire [GM_VA_W-1:0] gm_iag_restart_pc;
  wire gm_iag_tbl_adv_p0;
  wire [FTQ_IDX_W-1:0] gm_iag_ftq_rd_idx;
  wire gm_iag_sq_valid;
  wire [GM_RDR_W-1:0] gm_iag_sq_kind;
  wire [FTQ_IDX_W-1:0] gm_iag_sq_ftq_idx;
  wire gm_iag_fast_valid;
  wire [GM_VA_W-1:0] gm_iag_fast_pc;
  wire [2*GM_VA_W-1:0] gm_ftq_res_pc;
  wire gm_ftq_al_settled;
  wire gm_cfg_ser_warm;
  wire gm_ftq_room_p0;
  wire [FTQ_IDX_W-1:0] gm_ftq_head_idx;
  wire [GM_FR_W-1:0] gm_ftq_rd_rec;
  wire [GM_DINFO_W-1:0] gm_ftq_rd_fix_dinfo;
  wire [GM_VA_W-1:0] gm_ftq_rd_fix_target0;
  wire [GM_VA_W-1:0] gm_ftq_rd_fix_target1;
  wire [1:0] gm_ftq_rd_fix_dir_valid;
  wire [1:0] gm_ftq_rd_res_taken;
  wire [1:0] gm_ftq_rd_res_valid;
  wire gm_ftq_fetch_valid_f0;
  wire [GM_VA_W-1:0] gm_ftq_fetch_pc_f0;
  wire [FTQ_IDX_W-1:0] gm_ftq_fetch_idx_f0;
  wire [GM_HW_OFF_W-1:0] gm_ftq_fetch_offset_f0;
  wire [GM_EPOCH_W-1:0] gm_ftq_fetch_epoch_f0;
  wire gm_ftq_fetch_fault_f0;
  wire gm_ftq_pf_valid;
  wire [GM_VA_W-1:0] gm_ftq_pf_pc;
  wire [GM_FR_W-1:0] gm_ftq_al_rec;
  wire gm_ftq_al_straddle_valid;
  wire [15:0] gm_ftq_al_straddle_hw;
  wire [1:0] gm_ftq_trn_valid;
  wire [2*GM_TR_W-1:0] gm_ftq_trn_rec;
  wire [GM_FOLDS_W-1:0] gm_ghm_fold;
  wire [GM_PATH_W-1:0] gm_ghm_path;
  wire gm_ghm_trn_urgent;
  wire gm_iag_trn_urgent;
  wire gm_ghm_trn_drop;
  wire gm_ghm_trn_cbp_valid;
  wire [GM_TR_W-1:0] gm_ghm_trn_cbp_rec;
  wire gm_ghm_trn_btb_valid;
  wire [GM_TR_W-1:0] gm_ghm_trn_btb_rec;
  wire gm_ghm_trn_ijp_valid;
  wire [GM_TR_W-1:0] gm_ghm_trn_ijp_rec;
  wire gm_ghm_trn_dip_valid;
  wire [GM_TR_W-1:0] gm_ghm_trn_dip_rec;
  wire gm_ras_valid_p0;
  wire [GM_VA_W-1:0] gm_ras_top_p0;
  wire gm_ras_rdr_valid;
  wire [1:0] gm_cbp_taken_p0;
  wire gm_cbp_stall_p0;
  wire [GM_CBP_META_W-1:0] gm_cbp_meta_p0;
  wire [GM_CBP_SNAP_W-1:0] gm_cbp_snap_p0;
  wire gm_cbp_trn_ready;
  wire [GM_BTBE_W-1:0] gm_btb_way0_p0;
  wire [GM_BTBE_W-1:0] gm_btb_way1_p0;
  wire [1:0] gm_btb_hit_p0;
  wire gm_btb_stall_p0;
  wire [GM_BTB_META_W-1:0] gm_btb_meta_p0;
  wire [GM_BTB_SNAP_W-1:0] gm_btb_snap_p0;
  wire gm_btb_trn_ready;
  wire gm_ijp_valid_p0;
  wire [GM_VA_W-1:0] gm_ijp_target_p0;
  wire gm_ijp_stall_p0;
  wire [GM_IJP_META_W-1:0] gm_ijp_meta_p0;
  wire [GM_IJP_SNAP_W-1:0] gm_ijp_snap_p0;
  wire gm_ijp_trn_ready;
  wire gm_dip_ret_valid_p0;
  wire [GM_DINFO_W-1:0] gm_dip_ret_dinfo_p0;
  wire gm_dip_two_valid_p0;
  wire [GM_DINFO_W-1:0] gm_dip_two_dinfo_p0;
  wire gm_dip_stall_p0;
  wire [GM_DIP_META_W-1:0] gm_dip_meta_p0;
  wire [GM_DIP_SNAP_W-1:0] gm_dip_snap_p0;
  wire gm_dip_trn_ready;
  wire gm_icache_fetch_ready_f0;
  wire gm_icache_fetch_fire_f0;
  wire [GM_VA_W-1:0] gm_icache_fetch_pc_f0;
  wire gm_icache_pf_ready;
  wire gm_icache_tlb_req_f0;
  wire [GM_VA_W-1:0] gm_icache_tlb_va_f0;
  wire gm_icache_pf_tlb_req;
  wire [GM_VA_W-1:0] gm_icache_pf_tlb_va;
  wire gm_icache_valid_f1;
  wire [255:0] gm_icache_data_f1;
  wire [GM_VA_W-1:0] gm_icache_pc_f1;
  wire [FTQ_IDX_W-1:0] gm_icache_ftq_idx_f1;
  wire [GM_HW_OFF_W-1:0] gm_icache_offset_f1;
  wire [GM_EPOCH_W-1:0] gm_icache_epoch_f1;
  wire [GM_EXC_W-1:0] gm_icache_exc_f1;
  wire gm_itlb_hit_f0;
  wire gm_itlb_miss_f0;
  wire [GM_PPN_W-1:0] gm_itlb_ppn_f0;
  wire [GM_EXC_W-1:0] gm_itlb_exc_f0;
  wire gm_itlb_pf_hit;
  wire [GM_PPN_W-1:0] gm_itlb_pf_ppn;
  wire gm_align_ready_f1;
  wire [FTQ_IDX_W-1:0] gm_align_ftq_rd_idx;
  wire gm_align_mf_valid;
  wire [FTQ_IDX_W-1:0] gm_align_mf_ftq_idx;
  wire [GM_HW_OFF_W-1:0] gm_align_mf_offset;
  wire [GM_DINFO_W-1:0] gm_align_mf_dinfo;
  wire [GM_VA_W-1:0] gm_align_mf_target0;
  wire [GM_VA_W-1:0] gm_align_mf_target1;
  wire gm_align_pd_valid;
  wire [FTQ_IDX_W-1:0] gm_align_pd_idx;
  wire [GM_DINFO_W-1:0] gm_align_pd_dinfo;
  wire [GM_VA_W-1:0] gm_align_pd_target0;
  wire [GM_VA_W-1:0] gm_align_pd_target1;
  wire gm_align_pd_straddle_valid;
  wire [15:0] gm_align_pd_straddle_hw;
  wire [GM_VA_W-1:0] gm_iag_lp_pc;
  wire [1:0] gm_iag_lp_way_dinfo_valid;
  wire [2*GM_DINFO_W-1:0] gm_iag_lp_way_dinfo;
  wire [3:0] gm_lp_way_hit_p0;
  wire [3:0] gm_lp_way_ovr_p0;
  wire [3:0] gm_lp_way_dir_p0;
  wire [2*GM_LP_META_W-1:0] gm_lp_way_meta_p0;
  wire [1:0] gm_iag_lp_sel;
  wire gm_iag_lp_adv;
  wire [1:0] gm_iag_lp_reach;
  wire [1:0] gm_iag_lp_taken;
  wire [GM_LP_SNAP_W-1:0] gm_lp_snap_p0;
  wire gm_iag_lp_load;
  wire [GM_LP_SNAP_W-1:0] gm_iag_lp_counts;
  wire gm_iag_lp_fix;
  wire [GM_LP_META_W-1:0] gm_iag_lp_fix_meta;
  wire [GM_OWNER_W-1:0] gm_iag_lp_fix_owner;
  wire [1:0] gm_iag_lp_fix_reach;
  wire [1:0] gm_iag_lp_fix_taken;
  wire [GM_VA_W-1:0] gm_iag_lp_fix_pc;
  wire [1:0] gm_iag_lp_fix_look;
  wire [2*GM_HW_OFF_W-1:0] gm_iag_lp_fix_look_off;
  wire [1:0] gm_iag_lp_fix_look_reach;
  wire [1:0] gm_iag_lp_fix_look_taken;
  wire [GM_LP_META_W-1:0] gm_lp_fix_found_meta;
  wire [1:0] gm_lp_fix_found_ovr;
  wire [1:0] gm_lp_fix_found_dir;
  wire gm_ghm_trn_lp_valid;
  wire [GM_TR_W-1:0] gm_ghm_trn_lp_rec;
  wire gm_lp_trn_ready;
  wire [1:0] gm_lp_stat_ovr;
  wire [1:0] gm_lp_stat_wrong;

  // reset release
  gm_reset_sync u_reset_sync (
      .clk(clk),
      .rst_n(rst_n),
      .gm_rst_n_sync(gm_ifu_rst_n)
  );

  // configuration and sequencer
  gm_cfg #(
      .FTQ_ENTRIES(FTQ_ENTRIES),
      .FTQ_IDX_W(FTQ_IDX_W),
      .BTB_ENTRIES(BTB_ENTRIES),
      .RAS_ENTRIES(RAS_ENTRIES),
      .IC_WAYS(IC_WAYS)
  ) u_cfg (
      .clk(clk),
      .rst_n(gm_ifu_rst_n),
      .gm_ifu_psel(gm_ifu_psel),
      .gm_ifu_penable(gm_ifu_penable),
      .gm_ifu_pwrite(gm_ifu_pwrite),
      .gm_ifu_paddr(gm_ifu_paddr),
      .gm_ifu_pwdata(gm_ifu_pwdata),
      .gm_ifu_pstrb(gm_ifu_pstrb),
      .gm_ifu_pprot(gm_ifu_pprot),
      .gm_ifu_prdata(gm_ifu_prdata),
      .gm_ifu_pready(gm_ifu_pready),
      .gm_ifu_pslverr(gm_ifu_pslverr),
      .gm_ifu_ser_valid(gm_ifu_ser_valid),
      .gm_ifu_ser_ftq_idx(gm_ifu_ser_ftq_idx),
      .gm_ifu_ser_offset(gm_ifu_ser_offset),
      .gm_ifu_ser_pc(gm_ifu_ser_pc),
      .gm_ifu_ser_priv(gm_ifu_ser_priv),
      .gm_ifu_ser_satp_mode(gm_ifu_ser_satp_mode),
      .gm_ifu_ser_asid(gm_ifu_ser_asid),
      .gm_ifu_ser_cmd(gm_ifu_ser_cmd),
      .gm_ifu_ser_sfence_addr_valid(gm_ifu_ser_sfence_addr_valid),
      .gm_ifu_ser_sfence_asid_valid(gm_ifu_ser_sfence_asid_valid),
      .gm_ifu_ser_sfence_addr(gm_ifu_ser_sfence_addr),
      .gm_ifu_ser_sfence_asid(gm_ifu_ser_sfence_asid),
      .gm_cfg_ser_req(gm_cfg_ser_req),
      .gm_cfg_ser_ftq_idx(gm_cfg_ser_ftq_idx),
      .gm_cfg_ser_offset(gm_cfg_ser_offset),
      .gm_cfg_ser_pc(gm_cfg_ser_pc),
      .gm_cfg_ser_cold(gm_cfg_ser_cold),
      .gm_cfg_ser_warm(gm_cfg_ser_warm),
      .gm_iag_ser_accept(gm_iag_ser_accept),
      .gm_iag_rdr_valid(gm_iag_rdr_valid),
      .gm_iag_rdr_kind(gm_iag_rdr_kind),
      .gm_cfg_enable(gm_cfg_enable),
      .gm_cfg_pf_en(gm_cfg_pf_en),
      .gm_cfg_policy(gm_cfg_policy),
      .gm_cfg_part_en(gm_cfg_part_en),
      .gm_cfg_lp_en(gm_cfg_lp_en),
      .gm_cfg_tpf_en(gm_cfg_tpf_en),
      .gm_cfg_tpf_end(gm_cfg_tpf_end),
      .gm_cfg_owner(gm_cfg_owner),
      .gm_cfg_priv(gm_cfg_priv),
      .gm_cfg_mode(gm_cfg_mode),
      .gm_cfg_ser_load(gm_cfg_ser_load),
      .gm_cfg_ser_priv(gm_cfg_ser_priv),
      .gm_cfg_ser_mode(gm_cfg_ser_mode),
      .gm_cfg_ser_asid(gm_cfg_ser_asid),
      .gm_cfg_flush(gm_cfg_flush),
      .gm_cfg_fencei(gm_cfg_fencei),
      .gm_cfg_sfence(gm_cfg_sfence),
      .gm_cfg_sfence_addr_valid(gm_cfg_sfence_addr_valid),
      .gm_cfg_sfence_asid_valid(gm_cfg_sfence_asid_valid),
      .gm_cfg_sfence_vpn(gm_cfg_sfence_vpn),
      .gm_cfg_sfence_asid(gm_cfg_sfence_asid),
      .gm_ghm_trn_drop(gm_ghm_trn_drop),
      .gm_lp_stat_ovr(gm_lp_stat_ovr),
      .gm_lp_stat_wrong(gm_lp_stat_wrong),
      .gm_tpf_stat_hint(gm_tpf_stat_hint),
      .gm_tpf_stat_hinted_fill(gm_tpf_stat_hinted_fill),
      .gm_tpf_stat_drop(gm_tpf_stat_drop),
      .gm_icache_fetch_fire_f0(gm_icache_fetch_fire_f0),
      .gm_icache_fetch_pc_f0(gm_icache_fetch_pc_f0),
      .gm_align_mf_valid(gm_align_mf_valid)
  );

  // final selection
  gm_iag #(
      .FTQ_ENTRIES(FTQ_ENTRIES),
      .FTQ_IDX_W  (FTQ_IDX_W)
  ) u_iag (
      .clk(clk),
      .rst_n(gm_ifu_rst_n),
      .gm_ifu_reset_pc(gm_ifu_reset_pc),
      .gm_iag_adv_p0(gm_iag_adv_p0),
      .gm_iag_tbl_adv_p0(gm_iag_tbl_adv_p0),
      .gm_iag_valid_p0(gm_iag_valid_p0),
      .gm_iag_entry_p0(gm_iag_entry_p0),
      .gm_iag_pc_p0(gm_iag_pc_p0),
      .gm_iag_ftq_idx_p0(gm_iag_ftq_idx_p0),
      .gm_iag_epoch(gm_iag_epoch),
      .gm_iag_hist_cnt_p0(gm_iag_hist_cnt_p0),
      .gm_iag_hist_bits_p0(gm_iag_hist_bits_p0),
      .gm_iag_ras_op_p0(gm_iag_ras_op_p0),
      .gm_iag_ras_push_pc_p0(gm_iag_ras_push_pc_p0),
      .gm_iag_ftq_wr_p0(gm_iag_ftq_wr_p0),
      .gm_iag_ftq_wr_idx_p0(gm_iag_ftq_wr_idx_p0),
      .gm_iag_ftq_rec_p0(gm_iag_ftq_rec_p0),
      .gm_iag_rdr_valid(gm_iag_rdr_valid),
      .gm_iag_rdr_kind(gm_iag_rdr_kind),
      .gm_iag_rdr_ftq_idx(gm_iag_rdr_ftq_idx),
      .gm_iag_rdr_slot(gm_iag_rdr_slot),
      .gm_iag_rdr_offset(gm_iag_rdr_offset),
      .gm_iag_rdr_cold(gm_iag_rdr_cold),
      .gm_iag_rdr_check(gm_iag_rdr_check),
      .gm_iag_rdr_hist_cnt(gm_iag_rdr_hist_cnt),
      .gm_iag_rdr_hist_bits(gm_iag_rdr_hist_bits),
      .gm_iag_rdr_ras_op(gm_iag_rdr_ras_op),
      .gm_iag_rdr_ras_push_pc(gm_iag_rdr_ras_push_pc),
      .gm_iag_rdr_fetch_idx(gm_iag_rdr_fetch_idx),
      .gm_iag_rdr_fetch_offset(gm_iag_rdr_fetch_offset),
      .gm_iag_alloc_idx(gm_iag_alloc_idx),
      .gm_iag_bad_pc(gm_iag_bad_pc),
      .gm_iag_ser_accept(gm_iag_ser_accept),
      .gm_iag_ahead_p0(gm_iag_ahead_p0),
      .gm_iag_ahead_cbp(gm_iag_ahead_cbp),
      .gm_iag_ahead_btb(gm_iag_ahead_btb),
      .gm_iag_ahead_ijp(gm_iag_ahead_ijp),
      .gm_iag_ahead_dip(gm_iag_ahead_dip),
      .gm_iag_restore_p0(gm_iag_restore_p0),
      .gm_iag_restore_cbp(gm_iag_restore_cbp),
      .gm_iag_restore_btb(gm_iag_restore_btb),
      .gm_iag_restore_ijp(gm_iag_restore_ijp),
      .gm_iag_restore_dip(gm_iag_restore_dip),
      .gm_iag_restart_pc(gm_iag_restart_pc),
      .gm_iag_ret_early(gm_iag_ret_early),
      .gm_iag_ret_early_pc(gm_iag_ret_early_pc),
      .gm_iag_rdr_early(gm_iag_rdr_early),
      .gm_iag_sq_valid(gm_iag_sq_valid),
      .gm_iag_sq_kind(gm_iag_sq_kind),
      .gm_iag_sq_ftq_idx(gm_iag_sq_ftq_idx),
      .gm_iag_fast_valid(gm_iag_fast_valid),
      .gm_iag_fast_pc(gm_iag_fast_pc),
      .gm_iag_trn_urgent(gm_iag_trn_urgent),
      .gm_ghm_trn_urgent(gm_ghm_trn_urgent),
      .gm_ifu_res_valid(gm_ifu_res_valid),
      .gm_ifu_res_ftq_idx(gm_ifu_res_ftq_idx),
      .gm_ifu_res_offset(gm_ifu_res_offset),
      .gm_ifu_res_slot(gm_ifu_res_slot),
      .gm_ifu_res_kind(gm_ifu_res_kind),
      .gm_ifu_res_taken(gm_ifu_res_taken),
      .gm_ifu_res_target(gm_ifu_res_target),
      .gm_ftq_res_pc(gm_ftq_res_pc),
      .gm_ifu_ser_valid(gm_ifu_ser_valid),
      .gm_ifu_ser_ftq_idx(gm_ifu_ser_ftq_idx),
      .gm_ifu_ser_offset(gm_ifu_ser_offset),
      .gm_ifu_ser_pc(gm_ifu_ser_pc),
      .gm_ifu_dec_valid(gm_ifu_dec_valid[0]),
      .gm_ifu_dec_ready(gm_ifu_dec_ready),
      .gm_align_mf_valid(gm_align_mf_valid),
      .gm_align_mf_ftq_idx(gm_align_mf_ftq_idx),
      .gm_align_mf_offset(gm_align_mf_offset),
      .gm_align_mf_dinfo(gm_align_mf_dinfo),
      .gm_align_mf_target0(gm_align_mf_target0),
      .gm_align_mf_target1(gm_align_mf_target1),
      .gm_cfg_ser_offset(gm_cfg_ser_offset),
      .gm_cfg_ser_pc(gm_cfg_ser_pc),
      .gm_cfg_ser_warm(gm_cfg_ser_warm),
      .gm_cfg_ser_cold(gm_cfg_ser_cold),
      .gm_cfg_enable(gm_cfg_enable),
      .gm_cfg_policy(gm_cfg_policy),
      .gm_cfg_owner(gm_cfg_owner),
      .gm_cfg_mode(gm_cfg_mode),
      .gm_ftq_room_p0(gm_ftq_room_p0),
      .gm_ftq_head_idx(gm_ftq_head_idx),
      .gm_iag_ftq_fix_wr(gm_iag_ftq_fix_wr),
      .gm_iag_ftq_fix_idx(gm_iag_ftq_fix_idx),
      .gm_iag_ftq_fix_exit(gm_iag_ftq_fix_exit),
      .gm_iag_ftq_fix_next(gm_iag_ftq_fix_next),
      .gm_iag_ftq_pre_idx(gm_iag_ftq_pre_idx),
      .gm_ftq_pre_slot0(gm_ftq_pre_slot0),
      .gm_ftq_pre_slot1(gm_ftq_pre_slot1),
      .gm_ftq_pre_ways(gm_ftq_pre_ways),
      .gm_ftq_pre_ftdi_valid(gm_ftq_pre_ftdi_valid),
      .gm_ftq_pre_ftdi(gm_ftq_pre_ftdi),
      .gm_iag_ftq_rd_idx(gm_iag_ftq_rd_idx),
      .gm_ftq_rd_rec(gm_ftq_rd_rec),
      .gm_ftq_rd_fix_dinfo(gm_ftq_rd_fix_dinfo),
      .gm_ftq_rd_fix_target0(gm_ftq_rd_fix_target0),
      .gm_ftq_rd_fix_target1(gm_ftq_rd_fix_target1),
      .gm_ftq_rd_fix_dir_valid(gm_ftq_rd_fix_dir_valid),
      .gm_ftq_rd_res_taken(gm_ftq_rd_res_taken),
      .gm_ftq_rd_res_valid(gm_ftq_rd_res_valid),
      .gm_cbp_taken_p0(gm_cbp_taken_p0),
      .gm_cbp_meta_p0(gm_cbp_meta_p0),
      .gm_cbp_snap_p0(gm_cbp_snap_p0),
      .gm_cbp_stall_p0(gm_cbp_stall_p0),
      .gm_btb_way0_p0(gm_btb_way0_p0),
      .gm_btb_way1_p0(gm_btb_way1_p0),
      .gm_btb_hit_p0(gm_btb_hit_p0),
      .gm_btb_meta_p0(gm_btb_meta_p0),
      .gm_btb_snap_p0(gm_btb_snap_p0),
      .gm_btb_stall_p0(gm_btb_stall_p0),
      .gm_ijp_valid_p0(gm_ijp_valid_p0),
      .gm_ijp_target_p0(gm_ijp_target_p0),
      .gm_ijp_meta_p0(gm_ijp_meta_p0),
      .gm_ijp_snap_p0(gm_ijp_snap_p0),
      .gm_ijp_stall_p0(gm_ijp_stall_p0),
      .gm_dip_ret_valid_p0(gm_dip_ret_valid_p0),
      .gm_dip_ret_dinfo_p0(gm_dip_ret_dinfo_p0),
      .gm_dip_two_valid_p0(gm_dip_two_valid_p0),
      .gm_dip_two_dinfo_p0(gm_dip_two_dinfo_p0),
      .gm_dip_meta_p0(gm_dip_meta_p0),
      .gm_dip_snap_p0(gm_dip_snap_p0),
      .gm_dip_stall_p0(gm_dip_stall_p0),
      .gm_ras_valid_p0(gm_ras_valid_p0),
      .gm_ras_top_p0(gm_ras_top_p0),
      .gm_ras_rdr_valid(gm_ras_rdr_valid),
      .gm_iag_ras_early(gm_iag_ras_early),
      .gm_iag_ras_early_idx(gm_iag_ras_early_idx),
      .gm_iag_ras_early_op(gm_iag_ras_early_op),
      .gm_iag_ras_early_push_pc(gm_iag_ras_early_push_pc),
      .gm_iag_lp_pc(gm_iag_lp_pc),
      .gm_iag_lp_way_dinfo_valid(gm_iag_lp_way_dinfo_valid),
      .gm_iag_lp_way_dinfo(gm_iag_lp_way_dinfo),
      .gm_lp_way_hit_p0(gm_lp_way_hit_p0),
      .gm_lp_way_ovr_p0(gm_lp_way_ovr_p0),
      .gm_lp_way_dir_p0(gm_lp_way_dir_p0),
      .gm_lp_way_meta_p0(gm_lp_way_meta_p0),
      .gm_iag_lp_sel(gm_iag_lp_sel),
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
      .gm_lp_fix_found_ovr(gm_lp_fix_found_ovr),
      .gm_lp_fix_found_dir(gm_lp_fix_found_dir)
  );

  // fetch target queue
  gm_ftq #(
      .FTQ_ENTRIES(FTQ_ENTRIES),
      .FTQ_IDX_W  (FTQ_IDX_W)
  ) u_ftq (
      .clk(clk),
      .rst_n(gm_ifu_rst_n),
      .gm_iag_adv_p0(gm_iag_adv_p0),
      .gm_iag_valid_p0(gm_iag_valid_p0),
      .gm_iag_pc_p0(gm_iag_pc_p0),
      .gm_iag_ftq_idx_p0(gm_iag_ftq_idx_p0),
      .gm_iag_rdr_valid(gm_iag_rdr_valid),
      .gm_iag_rdr_kind(gm_iag_rdr_kind),
      .gm_iag_rdr_ftq_idx(gm_iag_rdr_ftq_idx),
      .gm_iag_rdr_slot(gm_iag_rdr_slot),
      .gm_iag_rdr_offset(gm_iag_rdr_offset),
      .gm_iag_rdr_cold(gm_iag_rdr_cold),
      .gm_iag_ftq_wr_p0(gm_iag_ftq_wr_p0),
      .gm_iag_ftq_wr_idx_p0(gm_iag_ftq_wr_idx_p0),
      .gm_iag_ftq_rec_p0(gm_iag_ftq_rec_p0),
      .gm_iag_alloc_idx(gm_iag_alloc_idx),
      .gm_iag_rdr_fetch_idx(gm_iag_rdr_fetch_idx),
      .gm_iag_rdr_fetch_offset(gm_iag_rdr_fetch_offset),
      .gm_iag_epoch(gm_iag_epoch),
      .gm_iag_fast_valid(gm_iag_fast_valid),
      .gm_iag_fast_pc(gm_iag_fast_pc),
      .gm_iag_sq_valid(gm_iag_sq_valid),
      .gm_iag_sq_kind(gm_iag_sq_kind),
      .gm_iag_sq_ftq_idx(gm_iag_sq_ftq_idx),
      .gm_ftq_room_p0(gm_ftq_room_p0),
      .gm_ftq_head_idx(gm_ftq_head_idx),
      .gm_iag_ftq_fix_wr(gm_iag_ftq_fix_wr),
      .gm_iag_ftq_fix_idx(gm_iag_ftq_fix_idx),
      .gm_iag_ftq_fix_exit(gm_iag_ftq_fix_exit),
      .gm_iag_ftq_fix_next(gm_iag_ftq_fix_next),
      .gm_iag_ftq_pre_idx(gm_iag_ftq_pre_idx),
      .gm_ftq_pre_slot0(gm_ftq_pre_slot0),
      .gm_ftq_pre_slot1(gm_ftq_pre_slot1),
      .gm_ftq_pre_ways(gm_ftq_pre_ways),
      .gm_ftq_pre_ftdi_valid(gm_ftq_pre_ftdi_valid),
      .gm_ftq_pre_ftdi(gm_ftq_pre_ftdi),
      .gm_iag_ftq_rd_idx(gm_iag_ftq_rd_idx),
      .gm_ftq_rd_rec(gm_ftq_rd_rec),
      .gm_ftq_rd_fix_dinfo(gm_ftq_rd_fix_dinfo),
      .gm_ftq_rd_fix_target0(gm_ftq_rd_fix_target0),
      .gm_ftq_rd_fix_target1(gm_ftq_rd_fix_target1),
      .gm_ftq_rd_fix_dir_valid(gm_ftq_rd_fix_dir_valid),
      .gm_ftq_rd_res_taken(gm_ftq_rd_res_taken),
      .gm_ftq_rd_res_valid(gm_ftq_rd_res_valid),
      .gm_ftq_fetch_valid_f0(gm_ftq_fetch_valid_f0),
      .gm_ftq_fetch_pc_f0(gm_ftq_fetch_pc_f0),
      .gm_ftq_fetch_idx_f0(gm_ftq_fetch_idx_f0),
      .gm_ftq_fetch_offset_f0(gm_ftq_fetch_offset_f0),
      .gm_ftq_fetch_epoch_f0(gm_ftq_fetch_epoch_f0),
      .gm_ftq_fetch_fault_f0(gm_ftq_fetch_fault_f0),
      .gm_icache_fetch_ready_f0(gm_icache_fetch_ready_f0),
      .gm_ftq_pf_valid(gm_ftq_pf_valid),
      .gm_ftq_pf_pc(gm_ftq_pf_pc),
      .gm_icache_pf_ready(gm_icache_pf_ready),
      .gm_align_ftq_rd_idx(gm_align_ftq_rd_idx),
      .gm_ftq_al_rec(gm_ftq_al_rec),
      .gm_ftq_al_straddle_valid(gm_ftq_al_straddle_valid),
      .gm_ftq_al_straddle_hw(gm_ftq_al_straddle_hw),
      .gm_ftq_al_settled(gm_ftq_al_settled),
      .gm_align_pd_valid(gm_align_pd_valid),
      .gm_align_pd_idx(gm_align_pd_idx),
      .gm_align_pd_dinfo(gm_align_pd_dinfo),
      .gm_align_pd_target0(gm_align_pd_target0),
      .gm_align_pd_target1(gm_align_pd_target1),
      .gm_align_pd_straddle_valid(gm_align_pd_straddle_valid),
      .gm_align_pd_straddle_hw(gm_align_pd_straddle_hw),
      .gm_ifu_res_valid(gm_ifu_res_valid),
      .gm_ifu_res_ftq_idx(gm_ifu_res_ftq_idx),
      .gm_ifu_res_offset(gm_ifu_res_offset),
      .gm_ifu_res_slot(gm_ifu_res_slot),
      .gm_ifu_res_kind(gm_ifu_res_kind),
      .gm_ifu_res_taken(gm_ifu_res_taken),
      .gm_ifu_res_target(gm_ifu_res_target),
      .gm_ftq_res_pc(gm_ftq_res_pc),
      .gm_ifu_cmt_valid(gm_ifu_cmt_valid),
      .gm_ifu_cmt_ftq_idx(gm_ifu_cmt_ftq_idx),
      .gm_ifu_cmt_count(gm_ifu_cmt_count),
      .gm_cfg_ser_req(gm_cfg_ser_req),
      .gm_cfg_ser_ftq_idx(gm_cfg_ser_ftq_idx),
      .gm_iag_ser_accept(gm_iag_ser_accept),
      .gm_ftq_trn_valid(gm_ftq_trn_valid),
      .gm_ftq_trn_rec(gm_ftq_trn_rec)
  );

  // history and training queue
  gm_ghm #(
      .FTQ_ENTRIES(FTQ_ENTRIES),
      .FTQ_IDX_W  (FTQ_IDX_W)
  ) u_ghm (
      .clk(clk),
      .rst_n(gm_ifu_rst_n),
      .gm_iag_adv_p0(gm_iag_adv_p0),
      .gm_iag_valid_p0(gm_iag_valid_p0),
      .gm_iag_entry_p0(gm_iag_entry_p0),
      .gm_iag_pc_p0(gm_iag_pc_p0),
      .gm_iag_ftq_idx_p0(gm_iag_ftq_idx_p0),
      .gm_iag_rdr_valid(gm_iag_rdr_valid),
      .gm_iag_rdr_kind(gm_iag_rdr_kind),
      .gm_iag_rdr_ftq_idx(gm_iag_rdr_ftq_idx),
      .gm_iag_rdr_slot(gm_iag_rdr_slot),
      .gm_iag_rdr_offset(gm_iag_rdr_offset),
      .gm_iag_rdr_cold(gm_iag_rdr_cold),
      .gm_iag_hist_cnt_p0(gm_iag_hist_cnt_p0),
      .gm_iag_hist_bits_p0(gm_iag_hist_bits_p0),
      .gm_iag_rdr_hist_cnt(gm_iag_rdr_hist_cnt),
      .gm_iag_rdr_hist_bits(gm_iag_rdr_hist_bits),
      .gm_cfg_flush(gm_cfg_flush),
      .gm_cfg_policy(gm_cfg_policy),
      .gm_ghm_fold(gm_ghm_fold),
      .gm_ghm_path(gm_ghm_path),
      .gm_ftq_trn_valid(gm_ftq_trn_valid),
      .gm_ftq_trn_rec(gm_ftq_trn_rec),
      .gm_ghm_trn_urgent(gm_ghm_trn_urgent),
      .gm_ghm_trn_drop(gm_ghm_trn_drop),
      .gm_ghm_trn_cbp_valid(gm_ghm_trn_cbp_valid),
      .gm_ghm_trn_cbp_rec(gm_ghm_trn_cbp_rec),
      .gm_cbp_trn_ready(gm_cbp_trn_ready),
      .gm_ghm_trn_btb_valid(gm_ghm_trn_btb_valid),
      .gm_ghm_trn_btb_rec(gm_ghm_trn_btb_rec),
      .gm_btb_trn_ready(gm_btb_trn_ready),
      .gm_ghm_trn_ijp_valid(gm_ghm_trn_ijp_valid),
      .gm_ghm_trn_ijp_rec(gm_ghm_trn_ijp_rec),
      .gm_ijp_trn_ready(gm_ijp_trn_ready),
      .gm_ghm_trn_dip_valid(gm_ghm_trn_dip_valid),
      .gm_ghm_trn_dip_rec(gm_ghm_trn_dip_rec),
      .gm_dip_trn_ready(gm_dip_trn_ready),
      .gm_ghm_trn_lp_valid(gm_ghm_trn_lp_valid),
      .gm_ghm_trn_lp_rec(gm_ghm_trn_lp_rec),
      .gm_lp_trn_ready(gm_lp_trn_ready)
  );

  // return stack
  gm_ras #(
      .FTQ_ENTRIES(FTQ_ENTRIES),
      .FTQ_IDX_W  (FTQ_IDX_W),
      .RAS_ENTRIES(RAS_ENTRIES)
  ) u_ras (
      .clk(clk),
      .rst_n(gm_ifu_rst_n),
      .gm_iag_adv_p0(gm_iag_adv_p0),
      .gm_iag_valid_p0(gm_iag_valid_p0),
      .gm_iag_entry_p0(gm_iag_entry_p0),
      .gm_iag_pc_p0(gm_iag_pc_p0),
      .gm_iag_ftq_idx_p0(gm_iag_ftq_idx_p0),
      .gm_iag_rdr_valid(gm_iag_rdr_valid),
      .gm_iag_rdr_kind(gm_iag_rdr_kind),
      .gm_iag_rdr_ftq_idx(gm_iag_rdr_ftq_idx),
      .gm_iag_rdr_slot(gm_iag_rdr_slot),
      .gm_iag_rdr_offset(gm_iag_rdr_offset),
      .gm_iag_rdr_cold(gm_iag_rdr_cold),
      .gm_iag_ras_op_p0(gm_iag_ras_op_p0),
      .gm_iag_ras_push_pc_p0(gm_iag_ras_push_pc_p0),
      .gm_iag_rdr_ras_op(gm_iag_rdr_ras_op),
      .gm_iag_rdr_ras_push_pc(gm_iag_rdr_ras_push_pc),
      .gm_iag_ras_early(gm_iag_ras_early),
      .gm_iag_ras_early_idx(gm_iag_ras_early_idx),
      .gm_iag_ras_early_op(gm_iag_ras_early_op),
      .gm_iag_ras_early_push_pc(gm_iag_ras_early_push_pc),
      .gm_cfg_enable(gm_cfg_enable),
      .gm_cfg_flush(gm_cfg_flush),
      .gm_ras_valid_p0(gm_ras_valid_p0),
      .gm_ras_top_p0(gm_ras_top_p0),
      .gm_ras_rdr_valid(gm_ras_rdr_valid)
  );

  // conditional predictor
  gm_cbp #(
      .FTQ_ENTRIES(FTQ_ENTRIES),
      .FTQ_IDX_W  (FTQ_IDX_W)
  ) u_cbp (
      .clk(clk),
      .rst_n(gm_ifu_rst_n),
      .gm_iag_adv_p0(gm_iag_tbl_adv_p0),
      .gm_iag_valid_p0(gm_iag_valid_p0),
      .gm_iag_pc_p0(gm_iag_pc_p0),
      .gm_iag_rdr_valid(gm_iag_rdr_valid),
      .gm_iag_rdr_kind(gm_iag_rdr_kind),
      .gm_iag_rdr_cold(gm_iag_rdr_cold),
      .gm_cfg_enable(gm_cfg_enable),
      .gm_cfg_flush(gm_cfg_flush),
      .gm_cfg_part_en(gm_cfg_part_en),
      .gm_cfg_owner(gm_cfg_owner),
      .gm_ghm_fold(gm_ghm_fold),
      .gm_cbp_taken_p0(gm_cbp_taken_p0),
      .gm_cbp_stall_p0(gm_cbp_stall_p0),
      .gm_cbp_meta_p0(gm_cbp_meta_p0),
      .gm_cbp_snap_p0(gm_cbp_snap_p0),
      .gm_iag_ahead_p0(gm_iag_ahead_p0),
      .gm_iag_ahead_cbp(gm_iag_ahead_cbp),
      .gm_iag_restore_p0(gm_iag_restore_p0),
      .gm_iag_restore_cbp(gm_iag_restore_cbp),
      .gm_iag_ftq_idx_p0(gm_iag_ftq_idx_p0),
      .gm_iag_rdr_ftq_idx(gm_iag_rdr_ftq_idx),
      .gm_ghm_trn_cbp_valid(gm_ghm_trn_cbp_valid),
      .gm_ghm_trn_cbp_rec(gm_ghm_trn_cbp_rec),
      .gm_ghm_trn_urgent(gm_iag_trn_urgent),
      .gm_cbp_trn_ready(gm_cbp_trn_ready)
  );

  // branch target buffer
  gm_btb #(
      .FTQ_ENTRIES(FTQ_ENTRIES),
      .FTQ_IDX_W  (FTQ_IDX_W),
      .BTB_ENTRIES(BTB_ENTRIES)
  ) u_btb (
      .clk(clk),
      .rst_n(gm_ifu_rst_n),
      .gm_iag_adv_p0(gm_iag_tbl_adv_p0),
      .gm_iag_valid_p0(gm_iag_valid_p0),
      .gm_iag_pc_p0(gm_iag_pc_p0),
      .gm_iag_rdr_valid(gm_iag_rdr_valid),
      .gm_iag_rdr_kind(gm_iag_rdr_kind),
      .gm_iag_rdr_cold(gm_iag_rdr_cold),
      .gm_cfg_enable(gm_cfg_enable),
      .gm_cfg_flush(gm_cfg_flush),
      .gm_cfg_part_en(gm_cfg_part_en),
      .gm_cfg_owner(gm_cfg_owner),
      .gm_ghm_path(gm_ghm_path),
      .gm_btb_way0_p0(gm_btb_way0_p0),
      .gm_btb_way1_p0(gm_btb_way1_p0),
      .gm_btb_hit_p0(gm_btb_hit_p0),
      .gm_btb_stall_p0(gm_btb_stall_p0),
      .gm_btb_meta_p0(gm_btb_meta_p0),
      .gm_btb_snap_p0(gm_btb_snap_p0),
      .gm_iag_ahead_p0(gm_iag_ahead_p0),
      .gm_iag_ahead_btb(gm_iag_ahead_btb),
      .gm_iag_restore_p0(gm_iag_restore_p0),
      .gm_iag_restore_btb(gm_iag_restore_btb),
      .gm_ghm_trn_btb_valid(gm_ghm_trn_btb_valid),
      .gm_ghm_trn_btb_rec(gm_ghm_trn_btb_rec),
      .gm_ghm_trn_urgent(gm_iag_trn_urgent),
      .gm_btb_trn_ready(gm_btb_trn_ready)
  );

  // indirect predictor
  gm_ijp #(
      .FTQ_ENTRIES(FTQ_ENTRIES),
      .FTQ_IDX_W  (FTQ_IDX_W)
  ) u_ijp (
      .clk(clk),
      .rst_n(gm_ifu_rst_n),
      .gm_iag_adv_p0(gm_iag_tbl_adv_p0),
      .gm_iag_valid_p0(gm_iag_valid_p0),
      .gm_iag_pc_p0(gm_iag_pc_p0),
      .gm_iag_rdr_valid(gm_iag_rdr_valid),
      .gm_iag_rdr_kind(gm_iag_rdr_kind),
      .gm_iag_rdr_cold(gm_iag_rdr_cold),
      .gm_cfg_enable(gm_cfg_enable),
      .gm_cfg_flush(gm_cfg_flush),
      .gm_cfg_part_en(gm_cfg_part_en),
      .gm_cfg_owner(gm_cfg_owner),
      .gm_ghm_path(gm_ghm_path),
      .gm_ijp_valid_p0(gm_ijp_valid_p0),
      .gm_ijp_target_p0(gm_ijp_target_p0),
      .gm_ijp_stall_p0(gm_ijp_stall_p0),
      .gm_ijp_meta_p0(gm_ijp_meta_p0),
      .gm_ijp_snap_p0(gm_ijp_snap_p0),
      .gm_iag_ahead_p0(gm_iag_ahead_p0),
      .gm_iag_ahead_ijp(gm_iag_ahead_ijp),
      .gm_iag_restore_p0(gm_iag_restore_p0),
      .gm_iag_restore_ijp(gm_iag_restore_ijp),
      .gm_ghm_trn_ijp_valid(gm_ghm_trn_ijp_valid),
      .gm_ghm_trn_ijp_rec(gm_ghm_trn_ijp_rec),
      .gm_ghm_trn_urgent(gm_iag_trn_urgent),
      .gm_ijp_trn_ready(gm_ijp_trn_ready)
  );

  // decode-information prediction
  gm_dip #(
      .FTQ_ENTRIES(FTQ_ENTRIES),
      .FTQ_IDX_W  (FTQ_IDX_W)
  ) u_dip (
      .clk(clk),
      .rst_n(gm_ifu_rst_n),
      .gm_iag_adv_p0(gm_iag_tbl_adv_p0),
      .gm_iag_valid_p0(gm_iag_valid_p0),
      .gm_iag_pc_p0(gm_iag_pc_p0),
      .gm_iag_rdr_valid(gm_iag_rdr_valid),
      .gm_iag_rdr_kind(gm_iag_rdr_kind),
      .gm_iag_rdr_cold(gm_iag_rdr_cold),
      .gm_cfg_enable(gm_cfg_enable),
      .gm_cfg_flush(gm_cfg_flush),
      .gm_cfg_part_en(gm_cfg_part_en),
      .gm_cfg_owner(gm_cfg_owner),
      .gm_ras_top_p0(gm_ras_top_p0),
      .gm_dip_ret_valid_p0(gm_dip_ret_valid_p0),
      .gm_dip_ret_dinfo_p0(gm_dip_ret_dinfo_p0),
      .gm_dip_two_valid_p0(gm_dip_two_valid_p0),
      .gm_dip_two_dinfo_p0(gm_dip_two_dinfo_p0),
      .gm_dip_stall_p0(gm_dip_stall_p0),
      .gm_dip_meta_p0(gm_dip_meta_p0),
      .gm_dip_snap_p0(gm_dip_snap_p0),
      .gm_iag_ahead_p0(gm_iag_ahead_p0),
      .gm_iag_ahead_dip(gm_iag_ahead_dip),
      .gm_iag_restore_p0(gm_iag_restore_p0),
      .gm_iag_restore_dip(gm_iag_restore_dip),
      .gm_iag_restart_pc(gm_iag_restart_pc),
      .gm_iag_ret_early(gm_iag_ret_early),
      .gm_iag_ret_early_pc(gm_iag_ret_early_pc),
      .gm_iag_rdr_early(gm_iag_rdr_early),
      .gm_ghm_trn_dip_valid(gm_ghm_trn_dip_valid),
      .gm_ghm_trn_dip_rec(gm_ghm_trn_dip_rec),
      .gm_ghm_trn_urgent(gm_iag_trn_urgent),
      .gm_dip_trn_ready(gm_dip_trn_ready)
  );

  // loop predictor
  gm_lp u_lp (
      .clk(clk),
      .rst_n(gm_ifu_rst_n),
      .gm_cfg_lp_en(gm_cfg_lp_en),
      .gm_cfg_part_en(gm_cfg_part_en),
      .gm_cfg_owner(gm_cfg_owner),
      .gm_cfg_flush(gm_cfg_flush),
      .gm_iag_lp_pc(gm_iag_lp_pc),
      .gm_iag_lp_way_dinfo_valid(gm_iag_lp_way_dinfo_valid),
      .gm_iag_lp_way_dinfo(gm_iag_lp_way_dinfo),
      .gm_lp_way_hit_p0(gm_lp_way_hit_p0),
      .gm_lp_way_ovr_p0(gm_lp_way_ovr_p0),
      .gm_lp_way_dir_p0(gm_lp_way_dir_p0),
      .gm_lp_way_meta_p0(gm_lp_way_meta_p0),
      .gm_iag_lp_sel(gm_iag_lp_sel),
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
      .gm_lp_fix_found_ovr(gm_lp_fix_found_ovr),
      .gm_lp_fix_found_dir(gm_lp_fix_found_dir),
      .gm_ghm_trn_lp_valid(gm_ghm_trn_lp_valid),
      .gm_ghm_trn_lp_rec(gm_ghm_trn_lp_rec),
      .gm_lp_trn_ready(gm_lp_trn_ready),
      .gm_lp_stat_ovr(gm_lp_stat_ovr),
      .gm_lp_stat_wrong(gm_lp_stat_wrong)
  );

  // instruction cache
  gm_icache #(
      .FTQ_ENTRIES(FTQ_ENTRIES),
      .FTQ_IDX_W(FTQ_IDX_W),
      .IC_WAYS(IC_WAYS)
  ) u_icache (
      .clk(clk),
      .rst_n(gm_ifu_rst_n),
      .gm_ftq_fetch_valid_f0(gm_ftq_fetch_valid_f0),
      .gm_ftq_fetch_pc_f0(gm_ftq_fetch_pc_f0),
      .gm_ftq_fetch_idx_f0(gm_ftq_fetch_idx_f0),
      .gm_ftq_fetch_offset_f0(gm_ftq_fetch_offset_f0),
      .gm_ftq_fetch_epoch_f0(gm_ftq_fetch_epoch_f0),
      .gm_ftq_fetch_fault_f0(gm_ftq_fetch_fault_f0),
      .gm_icache_fetch_ready_f0(gm_icache_fetch_ready_f0),
      .gm_icache_fetch_fire_f0(gm_icache_fetch_fire_f0),
      .gm_icache_fetch_pc_f0(gm_icache_fetch_pc_f0),
      .gm_ftq_pf_valid(gm_ftq_pf_valid),
      .gm_ftq_pf_pc(gm_ftq_pf_pc),
      .gm_icache_pf_ready(gm_icache_pf_ready),
      .gm_iag_rdr_valid(gm_iag_sq_valid),
      .gm_iag_rdr_kind(gm_iag_sq_kind),
      .gm_iag_epoch(gm_iag_epoch),
      .gm_icache_tlb_req_f0(gm_icache_tlb_req_f0),
      .gm_icache_tlb_va_f0(gm_icache_tlb_va_f0),
      .gm_itlb_hit_f0(gm_itlb_hit_f0),
      .gm_itlb_miss_f0(gm_itlb_miss_f0),
      .gm_itlb_ppn_f0(gm_itlb_ppn_f0),
      .gm_itlb_exc_f0(gm_itlb_exc_f0),
      .gm_icache_pf_tlb_req(gm_icache_pf_tlb_req),
      .gm_icache_pf_tlb_va(gm_icache_pf_tlb_va),
      .gm_itlb_pf_hit(gm_itlb_pf_hit),
      .gm_itlb_pf_ppn(gm_itlb_pf_ppn),
      .gm_cfg_enable(gm_cfg_enable),
      .gm_cfg_pf_en(gm_cfg_pf_en),
      .gm_cfg_fencei(gm_cfg_fencei),
      .gm_cfg_priv(gm_cfg_priv),
      .gm_cfg_owner(gm_cfg_owner),
      .gm_cfg_tpf_flush(gm_cfg_flush[GM_FL_TPF]),
      .gm_icache_valid_f1(gm_icache_valid_f1),
      .gm_icache_data_f1(gm_icache_data_f1),
      .gm_icache_pc_f1(gm_icache_pc_f1),
      .gm_icache_ftq_idx_f1(gm_icache_ftq_idx_f1),
      .gm_icache_offset_f1(gm_icache_offset_f1),
      .gm_icache_epoch_f1(gm_icache_epoch_f1),
      .gm_icache_exc_f1(gm_icache_exc_f1),
      .gm_align_ready_f1(gm_align_ready_f1),
      .gm_ifu_ar_valid(gm_ifu_ar_valid),
      .gm_ifu_ar_ready(gm_ifu_ar_ready),
      .gm_ifu_ar_id(gm_ifu_ar_id),
      .gm_ifu_ar_addr(gm_ifu_ar_addr),
      .gm_ifu_ar_len(gm_ifu_ar_len),
      .gm_ifu_ar_size(gm_ifu_ar_size),
      .gm_ifu_ar_burst(gm_ifu_ar_burst),
      .gm_ifu_ar_prot(gm_ifu_ar_prot),
      .gm_ifu_ar_cache(gm_ifu_ar_cache),
      .gm_ifu_r_valid(gm_ifu_r_valid),
      .gm_ifu_r_ready(gm_ifu_r_ready),
      .gm_ifu_r_id(gm_ifu_r_id),
      .gm_ifu_r_data(gm_ifu_r_data),
      .gm_ifu_r_resp(gm_ifu_r_resp),
      .gm_ifu_r_last(gm_ifu_r_last),
      .gm_ifu_r_user(gm_ifu_r_user),
      .gm_icache_tpf_trig_valid(gm_icache_tpf_trig_valid),
      .gm_icache_tpf_trig_line(gm_icache_tpf_trig_line),
      .gm_tpf_trig_hit(gm_tpf_trig_hit),
      .gm_icache_tpf_fill_valid(gm_icache_tpf_fill_valid),
      .gm_icache_tpf_fill_line(gm_icache_tpf_fill_line),
      .gm_icache_tpf_fill_owner(gm_icache_tpf_fill_owner),
      .gm_icache_tpf_fill_hinted(gm_icache_tpf_fill_hinted),
      .gm_icache_tpf_fill_rec_en(gm_icache_tpf_fill_rec_en),
      .gm_icache_tpf_fill_l2miss(gm_icache_tpf_fill_l2miss)
  );

  // temporal instruction prefetcher
  gm_tpf u_tpf (
      .clk(clk),
      .rst_n(gm_ifu_rst_n),
      .gm_cfg_tpf_en(gm_cfg_tpf_en),
      .gm_cfg_tpf_flush(gm_cfg_flush[GM_FL_TPF]),
      .gm_cfg_tpf_end(gm_cfg_tpf_end),
      .gm_cfg_part_en(gm_cfg_part_en),
      .gm_cfg_owner(gm_cfg_owner),
      .gm_icache_tpf_trig_valid(gm_icache_tpf_trig_valid),
      .gm_icache_tpf_trig_line(gm_icache_tpf_trig_line),
      .gm_tpf_trig_hit(gm_tpf_trig_hit),
      .gm_icache_tpf_fill_valid(gm_icache_tpf_fill_valid),
      .gm_icache_tpf_fill_line(gm_icache_tpf_fill_line),
      .gm_icache_tpf_fill_owner(gm_icache_tpf_fill_owner),
      .gm_icache_tpf_fill_hinted(gm_icache_tpf_fill_hinted),
      .gm_icache_tpf_fill_rec_en(gm_icache_tpf_fill_rec_en),
      .gm_icache_tpf_fill_l2miss(gm_icache_tpf_fill_l2miss),
      .gm_ifu_hint_valid(gm_ifu_hint_valid),
      .gm_ifu_hint_ready(gm_ifu_hint_ready),
      .gm_ifu_hint_addr(gm_ifu_hint_addr),
      .gm_tpf_stat_hint(gm_tpf_stat_hint),
      .gm_tpf_stat_hinted_fill(gm_tpf_stat_hinted_fill),
      .gm_tpf_stat_drop(gm_tpf_stat_drop)
  );

  // instruction tlb
  gm_itlb #(
      .FTQ_ENTRIES(FTQ_ENTRIES),
      .FTQ_IDX_W  (FTQ_IDX_W)
  ) u_itlb (
      .clk(clk),
      .rst_n(gm_ifu_rst_n),
      .gm_icache_tlb_req_f0(gm_icache_tlb_req_f0),
      .gm_icache_tlb_va_f0(gm_icache_tlb_va_f0),
      .gm_itlb_hit_f0(gm_itlb_hit_f0),
      .gm_itlb_miss_f0(gm_itlb_miss_f0),
      .gm_itlb_ppn_f0(gm_itlb_ppn_f0),
      .gm_itlb_exc_f0(gm_itlb_exc_f0),
      .gm_icache_pf_tlb_req(gm_icache_pf_tlb_req),
      .gm_icache_pf_tlb_va(gm_icache_pf_tlb_va),
      .gm_itlb_pf_hit(gm_itlb_pf_hit),
      .gm_itlb_pf_ppn(gm_itlb_pf_ppn),
      .gm_cfg_ser_load(gm_cfg_ser_load),
      .gm_cfg_ser_priv(gm_cfg_ser_priv),
      .gm_cfg_ser_mode(gm_cfg_ser_mode),
      .gm_cfg_ser_asid(gm_cfg_ser_asid),
      .gm_cfg_flush(gm_cfg_flush),
      .gm_cfg_sfence(gm_cfg_sfence),
      .gm_cfg_sfence_addr_valid(gm_cfg_sfence_addr_valid),
      .gm_cfg_sfence_asid_valid(gm_cfg_sfence_asid_valid),
      .gm_cfg_sfence_vpn(gm_cfg_sfence_vpn),
      .gm_cfg_sfence_asid(gm_cfg_sfence_asid),
      .gm_iag_rdr_valid(gm_iag_sq_valid),
      .gm_iag_rdr_kind(gm_iag_sq_kind),
      .gm_ifu_ptw_req_valid(gm_ifu_ptw_req_valid),
      .gm_ifu_ptw_req_ready(gm_ifu_ptw_req_ready),
      .gm_ifu_ptw_req_vpn(gm_ifu_ptw_req_vpn),
      .gm_ifu_ptw_req_asid(gm_ifu_ptw_req_asid),
      .gm_ifu_ptw_req_mode(gm_ifu_ptw_req_mode),
      .gm_ifu_ptw_resp_valid(gm_ifu_ptw_resp_valid),
      .gm_ifu_ptw_resp_ppn(gm_ifu_ptw_resp_ppn),
      .gm_ifu_ptw_resp_level(gm_ifu_ptw_resp_level),
      .gm_ifu_ptw_resp_perm(gm_ifu_ptw_resp_perm),
      .gm_ifu_ptw_resp_page_fault(gm_ifu_ptw_resp_page_fault),
      .gm_ifu_ptw_resp_access_fault(gm_ifu_ptw_resp_access_fault)
  );

  // predecode and alignment
  gm_align #(
      .FTQ_ENTRIES(FTQ_ENTRIES),
      .FTQ_IDX_W  (FTQ_IDX_W)
  ) u_align (
      .clk(clk),
      .rst_n(gm_ifu_rst_n),
      .gm_icache_valid_f1(gm_icache_valid_f1),
      .gm_icache_data_f1(gm_icache_data_f1),
      .gm_icache_pc_f1(gm_icache_pc_f1),
      .gm_icache_ftq_idx_f1(gm_icache_ftq_idx_f1),
      .gm_icache_offset_f1(gm_icache_offset_f1),
      .gm_icache_epoch_f1(gm_icache_epoch_f1),
      .gm_icache_exc_f1(gm_icache_exc_f1),
      .gm_align_ready_f1(gm_align_ready_f1),
      .gm_align_ftq_rd_idx(gm_align_ftq_rd_idx),
      .gm_ftq_al_rec(gm_ftq_al_rec),
      .gm_ftq_al_straddle_valid(gm_ftq_al_straddle_valid),
      .gm_ftq_al_straddle_hw(gm_ftq_al_straddle_hw),
      .gm_ftq_al_settled(gm_ftq_al_settled),
      .gm_iag_rdr_valid(gm_iag_sq_valid),
      .gm_iag_rdr_kind(gm_iag_sq_kind),
      .gm_iag_rdr_ftq_idx(gm_iag_sq_ftq_idx),
      .gm_iag_epoch(gm_iag_epoch),
      .gm_iag_rdr_check(gm_iag_rdr_check),
      .gm_iag_bad_pc(gm_iag_bad_pc),
      .gm_cfg_policy(gm_cfg_policy),
      .gm_cfg_mode(gm_cfg_mode),
      .gm_align_mf_valid(gm_align_mf_valid),
      .gm_align_mf_ftq_idx(gm_align_mf_ftq_idx),
      .gm_align_mf_offset(gm_align_mf_offset),
      .gm_align_mf_dinfo(gm_align_mf_dinfo),
      .gm_align_mf_target0(gm_align_mf_target0),
      .gm_align_mf_target1(gm_align_mf_target1),
      .gm_align_pd_valid(gm_align_pd_valid),
      .gm_align_pd_idx(gm_align_pd_idx),
      .gm_align_pd_dinfo(gm_align_pd_dinfo),
      .gm_align_pd_target0(gm_align_pd_target0),
      .gm_align_pd_target1(gm_align_pd_target1),
      .gm_align_pd_straddle_valid(gm_align_pd_straddle_valid),
      .gm_align_pd_straddle_hw(gm_align_pd_straddle_hw),
      .gm_ifu_dec_valid(gm_ifu_dec_valid),
      .gm_ifu_dec_ready(gm_ifu_dec_ready),
      .gm_ifu_dec_pc(gm_ifu_dec_pc),
      .gm_ifu_dec_instr(gm_ifu_dec_instr),
      .gm_ifu_dec_rvc(gm_ifu_dec_rvc),
      .gm_ifu_dec_ftq_idx(gm_ifu_dec_ftq_idx),
      .gm_ifu_dec_offset(gm_ifu_dec_offset),
      .gm_ifu_dec_slot_valid(gm_ifu_dec_slot_valid),
      .gm_ifu_dec_slot(gm_ifu_dec_slot),
      .gm_ifu_dec_pred_taken(gm_ifu_dec_pred_taken),
      .gm_ifu_dec_pred_target(gm_ifu_dec_pred_target),
      .gm_ifu_dec_exc(gm_ifu_dec_exc),
      .gm_ifu_dec_exc_cause(gm_ifu_dec_exc_cause),
      .gm_ifu_dec_exc_tval(gm_ifu_dec_exc_tval)
  );

endmodule
