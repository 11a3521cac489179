module gm_btb (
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
    gm_ghm_path,
    gm_btb_way0_p0,
    gm_btb_way1_p0,
    gm_btb_hit_p0,
    gm_btb_stall_p0,
    gm_btb_meta_p0,
    gm_btb_snap_p0,
    gm_iag_restore_p0,
    gm_iag_restore_btb,
    gm_ghm_trn_btb_valid,
    gm_ghm_trn_btb_rec,
    gm_ghm_trn_urgent,
    gm_btb_trn_ready
);

`include "gm_defs.vh"

  parameter integer FTQ_ENTRIES = 32;
  parameter integer FTQ_IDX_W = 5;
  parameter integer BTB_ENTRIES = 4096;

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
  input [GM_PATH_W-1:0] gm_ghm_path;
  output [GM_BTBE_W-1:0] gm_btb_way0_p0;
  output [GM_BTBE_W-1:0] gm_btb_way1_p0;
  output [1:0] gm_btb_hit_p0;
  output gm_btb_stall_p0;
  output [GM_BTB_META_W-1:0] gm_btb_meta_p0;
  output [GM_BTB_SNAP_W-1:0] gm_btb_snap_p0;
  input gm_iag_restore_p0;
  input [GM_BTB_SNAP_W-1:0] gm_iag_restore_btb;
  input gm_ghm_trn_btb_valid;
  input [GM_TR_W-1:0] gm_ghm_trn_btb_rec;
  input gm_ghm_trn_urgent;
  output gm_btb_trn_ready;

endmodule
