module gm_ras (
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
    gm_iag_ras_op_p0,
    gm_iag_ras_push_pc_p0,
    gm_iag_rdr_ras_op,
    gm_iag_rdr_ras_push_pc,
    gm_cfg_enable,
    gm_cfg_flush,
    gm_ras_valid_p0,
    gm_ras_top_p0
);

`include "gm_defs.vh"

  parameter integer FTQ_ENTRIES = 32;
  parameter integer FTQ_IDX_W = 5;
  parameter integer RAS_ENTRIES = 32;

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
  input [GM_RAS_OP_W-1:0] gm_iag_ras_op_p0;
  input [GM_VA_W-1:0] gm_iag_ras_push_pc_p0;
  input [GM_RAS_OP_W-1:0] gm_iag_rdr_ras_op;
  input [GM_VA_W-1:0] gm_iag_rdr_ras_push_pc;
  input [GM_EN_W-1:0] gm_cfg_enable;
  input [GM_FL_W-1:0] gm_cfg_flush;
  output gm_ras_valid_p0;
  output [GM_VA_W-1:0] gm_ras_top_p0;

endmodule
