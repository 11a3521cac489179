module gm_align (
    clk,
    rst_n,
    gm_icache_valid_f1,
    gm_icache_data_f1,
    gm_icache_pc_f1,
    gm_icache_ftq_idx_f1,
    gm_icache_offset_f1,
    gm_icache_epoch_f1,
    gm_icache_exc_f1,
    gm_align_ready_f1,
    gm_align_ftq_rd_idx,
    gm_ftq_al_rec,
    gm_ftq_al_straddle_valid,
    gm_ftq_al_straddle_hw,
    gm_iag_rdr_valid,
    gm_iag_rdr_kind,
    gm_iag_rdr_ftq_idx,
    gm_iag_epoch,
    gm_iag_bad_pc,
    gm_cfg_policy,
    gm_cfg_mode,
    gm_align_mf_valid,
    gm_align_mf_ftq_idx,
    gm_align_mf_dinfo,
    gm_align_mf_target0,
    gm_align_mf_target1,
    gm_align_pd_valid,
    gm_align_pd_idx,
    gm_align_pd_dinfo,
    gm_align_pd_target0,
    gm_align_pd_target1,
    gm_align_pd_straddle_valid,
    gm_align_pd_straddle_hw,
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

  parameter integer FTQ_ENTRIES = 32;
  parameter integer FTQ_IDX_W = 5;

  input clk;
  input rst_n;
  input gm_icache_valid_f1;
  input [255:0] gm_icache_data_f1;
  input [GM_VA_W-1:0] gm_icache_pc_f1;
  input [FTQ_IDX_W-1:0] gm_icache_ftq_idx_f1;
  input [GM_HW_OFF_W-1:0] gm_icache_offset_f1;
  input [GM_EPOCH_W-1:0] gm_icache_epoch_f1;
  input [GM_EXC_W-1:0] gm_icache_exc_f1;
  output gm_align_ready_f1;
  output [FTQ_IDX_W-1:0] gm_align_ftq_rd_idx;
  input [GM_FR_W-1:0] gm_ftq_al_rec;
  input gm_ftq_al_straddle_valid;
  input [15:0] gm_ftq_al_straddle_hw;
  input gm_iag_rdr_valid;
  input [GM_RDR_W-1:0] gm_iag_rdr_kind;
  input [FTQ_IDX_W-1:0] gm_iag_rdr_ftq_idx;
  input [GM_EPOCH_W-1:0] gm_iag_epoch;
  input [GM_XLEN-1:0] gm_iag_bad_pc;
  input gm_cfg_policy;
  input [GM_MODE_W-1:0] gm_cfg_mode;
  output gm_align_mf_valid;
  output [FTQ_IDX_W-1:0] gm_align_mf_ftq_idx;
  output [GM_DINFO_W-1:0] gm_align_mf_dinfo;
  output [GM_VA_W-1:0] gm_align_mf_target0;
  output [GM_VA_W-1:0] gm_align_mf_target1;
  output gm_align_pd_valid;
  output [FTQ_IDX_W-1:0] gm_align_pd_idx;
  output [GM_DINFO_W-1:0] gm_align_pd_dinfo;
  output [GM_VA_W-1:0] gm_align_pd_target0;
  output [GM_VA_W-1:0] gm_align_pd_target1;
  output gm_align_pd_straddle_valid;
  output [15:0] gm_align_pd_straddle_hw;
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

endmodule
