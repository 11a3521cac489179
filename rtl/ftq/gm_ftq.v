module gm_ftq (
    clk,
    rst_n,
    gm_iag_adv_p0,
    gm_iag_valid_p0,
    gm_iag_pc_p0,
    gm_iag_ftq_idx_p0,
    gm_iag_rdr_valid,
    gm_iag_rdr_kind,
    gm_iag_rdr_ftq_idx,
    gm_iag_rdr_slot,
    gm_iag_rdr_offset,
    gm_iag_rdr_cold,
    gm_iag_ftq_wr_p0,
    gm_iag_ftq_wr_idx_p0,
    gm_iag_ftq_rec_p0,
    gm_iag_alloc_idx,
    gm_iag_rdr_fetch_idx,
    gm_iag_rdr_fetch_offset,
    gm_iag_epoch,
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
    gm_ftq_fetch_valid_f0,
    gm_ftq_fetch_pc_f0,
    gm_ftq_fetch_idx_f0,
    gm_ftq_fetch_offset_f0,
    gm_ftq_fetch_epoch_f0,
    gm_ftq_fetch_fault_f0,
    gm_icache_fetch_ready_f0,
    gm_ftq_pf_valid,
    gm_ftq_pf_pc,
    gm_icache_pf_ready,
    gm_align_ftq_rd_idx,
    gm_ftq_al_rec,
    gm_ftq_al_straddle_valid,
    gm_ftq_al_straddle_hw,
    gm_align_pd_valid,
    gm_align_pd_idx,
    gm_align_pd_dinfo,
    gm_align_pd_target0,
    gm_align_pd_target1,
    gm_align_pd_straddle_valid,
    gm_align_pd_straddle_hw,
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
    gm_cfg_ser_req,
    gm_cfg_ser_ftq_idx,
    gm_iag_ser_accept,
    gm_ftq_trn_valid,
    gm_ftq_trn_rec
);

`include "gm_defs.vh"

  parameter integer FTQ_ENTRIES = 32;
  parameter integer FTQ_IDX_W = 5;

  input clk;
  input rst_n;
  input gm_iag_adv_p0;
  input gm_iag_valid_p0;
  input [GM_VA_W-1:0] gm_iag_pc_p0;
  input [FTQ_IDX_W-1:0] gm_iag_ftq_idx_p0;
  input gm_iag_rdr_valid;
  input [GM_RDR_W-1:0] gm_iag_rdr_kind;
  input [FTQ_IDX_W-1:0] gm_iag_rdr_ftq_idx;
  input gm_iag_rdr_slot;
  input [GM_HW_OFF_W-1:0] gm_iag_rdr_offset;
  input gm_iag_rdr_cold;
  input gm_iag_ftq_wr_p0;
  input [FTQ_IDX_W-1:0] gm_iag_ftq_wr_idx_p0;
  input [GM_FR_W-1:0] gm_iag_ftq_rec_p0;
  input [FTQ_IDX_W-1:0] gm_iag_alloc_idx;
  input [FTQ_IDX_W-1:0] gm_iag_rdr_fetch_idx;
  input [GM_HW_OFF_W-1:0] gm_iag_rdr_fetch_offset;
  input [GM_EPOCH_W-1:0] gm_iag_epoch;
  output gm_ftq_room_p0;
  output [FTQ_IDX_W-1:0] gm_ftq_head_idx;
  input [FTQ_IDX_W-1:0] gm_iag_ftq_rd_idx;
  output [GM_FR_W-1:0] gm_ftq_rd_rec;
  output gm_ftq_rd_pdi_valid;
  output [GM_DINFO_W-1:0] gm_ftq_rd_pdi;
  output [GM_VA_W-1:0] gm_ftq_rd_pd_target0;
  output [GM_VA_W-1:0] gm_ftq_rd_pd_target1;
  output [1:0] gm_ftq_rd_res_taken;
  output [1:0] gm_ftq_rd_res_valid;
  output gm_ftq_fetch_valid_f0;
  output [GM_VA_W-1:0] gm_ftq_fetch_pc_f0;
  output [FTQ_IDX_W-1:0] gm_ftq_fetch_idx_f0;
  output [GM_HW_OFF_W-1:0] gm_ftq_fetch_offset_f0;
  output [GM_EPOCH_W-1:0] gm_ftq_fetch_epoch_f0;
  output gm_ftq_fetch_fault_f0;
  input gm_icache_fetch_ready_f0;
  output gm_ftq_pf_valid;
  output [GM_VA_W-1:0] gm_ftq_pf_pc;
  input gm_icache_pf_ready;
  input [FTQ_IDX_W-1:0] gm_align_ftq_rd_idx;
  output [GM_FR_W-1:0] gm_ftq_al_rec;
  output gm_ftq_al_straddle_valid;
  output [15:0] gm_ftq_al_straddle_hw;
  input gm_align_pd_valid;
  input [FTQ_IDX_W-1:0] gm_align_pd_idx;
  input [GM_DINFO_W-1:0] gm_align_pd_dinfo;
  input [GM_VA_W-1:0] gm_align_pd_target0;
  input [GM_VA_W-1:0] gm_align_pd_target1;
  input gm_align_pd_straddle_valid;
  input [15:0] gm_align_pd_straddle_hw;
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
  input gm_cfg_ser_req;
  input [FTQ_IDX_W-1:0] gm_cfg_ser_ftq_idx;
  input gm_iag_ser_accept;
  output [1:0] gm_ftq_trn_valid;
  output [2*GM_TR_W-1:0] gm_ftq_trn_rec;

endmodule
