module gm_iag (
    clk,
    rst_n,
    gm_ifu_reset_pc,
    gm_iag_adv_p0,
    gm_iag_valid_p0,
    gm_iag_pc_p0,
    gm_iag_ftq_idx_p0,
    gm_iag_epoch,
    gm_iag_hist_cnt_p0,
    gm_iag_hist_bits_p0,
    gm_iag_ras_op_p0,
    gm_iag_ras_push_pc_p0,
    gm_iag_ftq_wr_p0,
    gm_iag_ftq_wr_idx_p0,
    gm_iag_ftq_rec_p0,
    gm_iag_rdr_valid,
    gm_iag_rdr_kind,
    gm_iag_rdr_ftq_idx,
    gm_iag_rdr_slot,
    gm_iag_rdr_offset,
    gm_iag_rdr_cold,
    gm_iag_rdr_hist_cnt,
    gm_iag_rdr_hist_bits,
    gm_iag_rdr_ras_op,
    gm_iag_rdr_ras_push_pc,
    gm_iag_rdr_fetch_idx,
    gm_iag_rdr_fetch_offset,
    gm_iag_alloc_idx,
    gm_iag_bad_pc,
    gm_iag_ser_accept,
    gm_iag_restore_p0,
    gm_iag_restore_cbp,
    gm_iag_restore_btb,
    gm_iag_restore_ijp,
    gm_iag_restore_dip,
    gm_ifu_res_valid,
    gm_ifu_res_ftq_idx,
    gm_ifu_res_offset,
    gm_ifu_res_slot,
    gm_ifu_res_kind,
    gm_ifu_res_taken,
    gm_ifu_res_target,
    gm_align_mf_valid,
    gm_align_mf_ftq_idx,
    gm_align_mf_dinfo,
    gm_align_mf_target0,
    gm_align_mf_target1,
    gm_cfg_ser_req,
    gm_cfg_ser_ftq_idx,
    gm_cfg_ser_offset,
    gm_cfg_ser_pc,
    gm_cfg_ser_cold,
    gm_cfg_enable,
    gm_cfg_policy,
    gm_cfg_owner,
    gm_cfg_mode,
    gm_ftq_room_p0,
    gm_ftq_head_idx,
    gm_iag_ftq_rd_idx,
    gm_ftq_rd_rec,
    gm_ftq_rd_pdi_valid,
    gm_ftq_rd_pdi,
    gm_ftq_rd_pd_target0,
    gm_ftq_rd_pd_target1,
    gm_ftq_rd_res_taken,
    gm_ftq_rd_res_valid,
    gm_cbp_taken_p0,
    gm_cbp_meta_p0,
    gm_cbp_snap_p0,
    gm_cbp_stall_p0,
    gm_btb_way0_p0,
    gm_btb_way1_p0,
    gm_btb_hit_p0,
    gm_btb_meta_p0,
    gm_btb_snap_p0,
    gm_btb_stall_p0,
    gm_ijp_valid_p0,
    gm_ijp_target_p0,
    gm_ijp_meta_p0,
    gm_ijp_snap_p0,
    gm_ijp_stall_p0,
    gm_dip_ret_valid_p0,
    gm_dip_ret_dinfo_p0,
    gm_dip_two_valid_p0,
    gm_dip_two_dinfo_p0,
    gm_dip_meta_p0,
    gm_dip_snap_p0,
    gm_dip_stall_p0,
    gm_ras_valid_p0,
    gm_ras_top_p0
);

`include "gm_defs.vh"

  parameter integer FTQ_ENTRIES = 32;
  parameter integer FTQ_IDX_W = 5;

  input clk;
  input rst_n;
  input [GM_VA_W-1:0] gm_ifu_reset_pc;
  output gm_iag_adv_p0;
  output gm_iag_valid_p0;
  output [GM_VA_W-1:0] gm_iag_pc_p0;
  output [FTQ_IDX_W-1:0] gm_iag_ftq_idx_p0;
  output [GM_EPOCH_W-1:0] gm_iag_epoch;
  output [1:0] gm_iag_hist_cnt_p0;
  output [1:0] gm_iag_hist_bits_p0;
  output [GM_RAS_OP_W-1:0] gm_iag_ras_op_p0;
  output [GM_VA_W-1:0] gm_iag_ras_push_pc_p0;
  output gm_iag_ftq_wr_p0;
  output [FTQ_IDX_W-1:0] gm_iag_ftq_wr_idx_p0;
  output [GM_FR_W-1:0] gm_iag_ftq_rec_p0;
  output gm_iag_rdr_valid;
  output [GM_RDR_W-1:0] gm_iag_rdr_kind;
  output [FTQ_IDX_W-1:0] gm_iag_rdr_ftq_idx;
  output gm_iag_rdr_slot;
  output [GM_HW_OFF_W-1:0] gm_iag_rdr_offset;
  output gm_iag_rdr_cold;
  output [1:0] gm_iag_rdr_hist_cnt;
  output [1:0] gm_iag_rdr_hist_bits;
  output [GM_RAS_OP_W-1:0] gm_iag_rdr_ras_op;
  output [GM_VA_W-1:0] gm_iag_rdr_ras_push_pc;
  output [FTQ_IDX_W-1:0] gm_iag_rdr_fetch_idx;
  output [GM_HW_OFF_W-1:0] gm_iag_rdr_fetch_offset;
  output [FTQ_IDX_W-1:0] gm_iag_alloc_idx;
  output [GM_XLEN-1:0] gm_iag_bad_pc;
  output gm_iag_ser_accept;
  output gm_iag_restore_p0;
  output [GM_CBP_SNAP_W-1:0] gm_iag_restore_cbp;
  output [GM_BTB_SNAP_W-1:0] gm_iag_restore_btb;
  output [GM_IJP_SNAP_W-1:0] gm_iag_restore_ijp;
  output [GM_DIP_SNAP_W-1:0] gm_iag_restore_dip;
  input [1:0] gm_ifu_res_valid;
  input [2*FTQ_IDX_W-1:0] gm_ifu_res_ftq_idx;
  input [2*GM_HW_OFF_W-1:0] gm_ifu_res_offset;
  input [1:0] gm_ifu_res_slot;
  input [2*GM_RES_W-1:0] gm_ifu_res_kind;
  input [1:0] gm_ifu_res_taken;
  input [2*GM_XLEN-1:0] gm_ifu_res_target;
  input gm_align_mf_valid;
  input [FTQ_IDX_W-1:0] gm_align_mf_ftq_idx;
  input [GM_DINFO_W-1:0] gm_align_mf_dinfo;
  input [GM_VA_W-1:0] gm_align_mf_target0;
  input [GM_VA_W-1:0] gm_align_mf_target1;
  input gm_cfg_ser_req;
  input [FTQ_IDX_W-1:0] gm_cfg_ser_ftq_idx;
  input [GM_HW_OFF_W-1:0] gm_cfg_ser_offset;
  input [GM_XLEN-1:0] gm_cfg_ser_pc;
  input gm_cfg_ser_cold;
  input [GM_EN_W-1:0] gm_cfg_enable;
  input gm_cfg_policy;
  input [GM_OWNER_W-1:0] gm_cfg_owner;
  input [GM_MODE_W-1:0] gm_cfg_mode;
  input gm_ftq_room_p0;
  input [FTQ_IDX_W-1:0] gm_ftq_head_idx;
  output [FTQ_IDX_W-1:0] gm_iag_ftq_rd_idx;
  input [GM_FR_W-1:0] gm_ftq_rd_rec;
  input gm_ftq_rd_pdi_valid;
  input [GM_DINFO_W-1:0] gm_ftq_rd_pdi;
  input [GM_VA_W-1:0] gm_ftq_rd_pd_target0;
  input [GM_VA_W-1:0] gm_ftq_rd_pd_target1;
  input [1:0] gm_ftq_rd_res_taken;
  input [1:0] gm_ftq_rd_res_valid;
  input [1:0] gm_cbp_taken_p0;
  input [GM_CBP_META_W-1:0] gm_cbp_meta_p0;
  input [GM_CBP_SNAP_W-1:0] gm_cbp_snap_p0;
  input gm_cbp_stall_p0;
  input [GM_BTBE_W-1:0] gm_btb_way0_p0;
  input [GM_BTBE_W-1:0] gm_btb_way1_p0;
  input [1:0] gm_btb_hit_p0;
  input [GM_BTB_META_W-1:0] gm_btb_meta_p0;
  input [GM_BTB_SNAP_W-1:0] gm_btb_snap_p0;
  input gm_btb_stall_p0;
  input gm_ijp_valid_p0;
  input [GM_VA_W-1:0] gm_ijp_target_p0;
  input [GM_IJP_META_W-1:0] gm_ijp_meta_p0;
  input [GM_IJP_SNAP_W-1:0] gm_ijp_snap_p0;
  input gm_ijp_stall_p0;
  input gm_dip_ret_valid_p0;
  input [GM_DINFO_W-1:0] gm_dip_ret_dinfo_p0;
  input gm_dip_two_valid_p0;
  input [GM_DINFO_W-1:0] gm_dip_two_dinfo_p0;
  input [GM_DIP_META_W-1:0] gm_dip_meta_p0;
  input [GM_DIP_SNAP_W-1:0] gm_dip_snap_p0;
  input gm_dip_stall_p0;
  input gm_ras_valid_p0;
  input [GM_VA_W-1:0] gm_ras_top_p0;

endmodule
