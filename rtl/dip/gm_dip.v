module gm_dip (
    clk,
    rst_n,
    gm_iag_adv_p0,
    gm_iag_valid_p0,
    gm_iag_pc_p0,
    gm_iag_rdr_valid,
    gm_iag_rdr_kind,
    gm_iag_rdr_cold,
    gm_cfg_enable,
    gm_cfg_flush,
    gm_cfg_part_en,
    gm_cfg_owner,
    gm_ras_top_p0,
    gm_dip_ret_valid_p0,
    gm_dip_ret_dinfo_p0,
    gm_dip_two_valid_p0,
    gm_dip_two_dinfo_p0,
    gm_dip_stall_p0,
    gm_dip_meta_p0,
    gm_dip_snap_p0,
    gm_iag_restore_p0,
    gm_iag_restore_dip,
    gm_ghm_trn_dip_valid,
    gm_ghm_trn_dip_rec,
    gm_ghm_trn_urgent,
    gm_dip_trn_ready
);

`include "gm_defs.vh"

  parameter integer FTQ_ENTRIES = 32;
  parameter integer FTQ_IDX_W = 5;

  input clk;
  input rst_n;
  input gm_iag_adv_p0;
  input gm_iag_valid_p0;
  input [GM_VA_W-1:0] gm_iag_pc_p0;
  input gm_iag_rdr_valid;
  input [GM_RDR_W-1:0] gm_iag_rdr_kind;
  input gm_iag_rdr_cold;
  input [GM_EN_W-1:0] gm_cfg_enable;
  input [GM_FL_W-1:0] gm_cfg_flush;
  input gm_cfg_part_en;
  input [GM_OWNER_W-1:0] gm_cfg_owner;
  input [GM_VA_W-1:0] gm_ras_top_p0;
  output gm_dip_ret_valid_p0;
  output [GM_DINFO_W-1:0] gm_dip_ret_dinfo_p0;
  output gm_dip_two_valid_p0;
  output [GM_DINFO_W-1:0] gm_dip_two_dinfo_p0;
  output gm_dip_stall_p0;
  output [GM_DIP_META_W-1:0] gm_dip_meta_p0;
  output [GM_DIP_SNAP_W-1:0] gm_dip_snap_p0;
  input gm_iag_restore_p0;
  input [GM_DIP_SNAP_W-1:0] gm_iag_restore_dip;
  input gm_ghm_trn_dip_valid;
  input [GM_TR_W-1:0] gm_ghm_trn_dip_rec;
  input gm_ghm_trn_urgent;
  output gm_dip_trn_ready;

endmodule
