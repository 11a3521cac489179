module gm_cbp_unit_top (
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
    gm_ghm_fold,
    gm_cbp_taken_p0,
    gm_cbp_stall_p0,
    gm_cbp_meta_p0,
    gm_cbp_snap_p0,
    gm_iag_ahead_p0,
    gm_iag_ahead_snap,
    gm_iag_restore_p0,
    gm_iag_restore_cbp,
    gm_iag_ftq_idx_p0,
    gm_iag_rdr_ftq_idx,
    gm_ghm_trn_cbp_valid,
    gm_ghm_trn_cbp_rec,
    gm_ghm_trn_urgent,
    gm_cbp_trn_ready,
    gm_unit_tr_w,
    gm_unit_tr_pdi_lsb,
    gm_unit_tr_pdiv_bit,
    gm_unit_tr_rvalid_lsb,
    gm_unit_tr_rtaken_lsb,
    gm_unit_tr_owner_lsb,
    gm_unit_tr_cbpm_lsb,
    gm_unit_meta_w,
    gm_unit_snap_w,
    gm_unit_fold_w
);

  `include "gm_defs.vh"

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
  input [GM_FOLDS_W-1:0] gm_ghm_fold;
  output [1:0] gm_cbp_taken_p0;
  output gm_cbp_stall_p0;
  output [GM_CBP_META_W-1:0] gm_cbp_meta_p0;
  output [GM_CBP_SNAP_W-1:0] gm_cbp_snap_p0;
  input gm_iag_ahead_p0;
  input [GM_CBP_SNAP_W-1:0] gm_iag_ahead_snap;
  input gm_iag_restore_p0;
  input [GM_CBP_SNAP_W-1:0] gm_iag_restore_cbp;

  // read stages of a checkpoint, as the final-selection unit keeps them per FTQ entry
  wire [GM_CBP_AHEAD_W-1:0] gm_unit_ahead_cbp;

  genvar ut;
  generate
    for (ut = 0; ut < GM_CBP_TABLES; ut = ut + 1) begin : g_ahead
      assign gm_unit_ahead_cbp[ut*GM_CBP_TS3_W+:GM_CBP_TS3_W] =
          gm_iag_ahead_snap[GM_CBP_SNAP_T_LSB+ut*GM_CBP_TSNAP_W+:GM_CBP_TS3_W];
    end
  endgenerate

  assign gm_unit_ahead_cbp[GM_CBP_AHEAD_B_LSB+:GM_CBP_BS3_W] =
      gm_iag_ahead_snap[GM_CBP_SNAP_B_LSB+:GM_CBP_BS3_W];
  assign gm_unit_ahead_cbp[GM_CBP_AHEAD_V_BIT] = gm_iag_ahead_snap[GM_CBP_SNAP_V_LSB];
  input [4:0] gm_iag_ftq_idx_p0;
  input [4:0] gm_iag_rdr_ftq_idx;
  input gm_ghm_trn_cbp_valid;
  input [GM_TR_W-1:0] gm_ghm_trn_cbp_rec;
  input gm_ghm_trn_urgent;
  output gm_cbp_trn_ready;
  output [31:0] gm_unit_tr_w;
  output [31:0] gm_unit_tr_pdi_lsb;
  output [31:0] gm_unit_tr_pdiv_bit;
  output [31:0] gm_unit_tr_rvalid_lsb;
  output [31:0] gm_unit_tr_rtaken_lsb;
  output [31:0] gm_unit_tr_owner_lsb;
  output [31:0] gm_unit_tr_cbpm_lsb;
  output [31:0] gm_unit_meta_w;
  output [31:0] gm_unit_snap_w;
  output [31:0] gm_unit_fold_w;

  // record layout for the harness
  assign gm_unit_tr_w = GM_TR_W;
  assign gm_unit_tr_pdi_lsb = GM_TR_PDI_LSB;
  assign gm_unit_tr_pdiv_bit = GM_TR_PDIV_BIT;
  assign gm_unit_tr_rvalid_lsb = GM_TR_RVALID_LSB;
  assign gm_unit_tr_rtaken_lsb = GM_TR_RTAKEN_LSB;
  assign gm_unit_tr_owner_lsb = GM_TR_OWNER_LSB;
  assign gm_unit_tr_cbpm_lsb = GM_TR_CBPM_LSB;
  assign gm_unit_meta_w = GM_CBP_META_W;
  assign gm_unit_snap_w = GM_CBP_SNAP_W;
  assign gm_unit_fold_w = GM_FOLD_W;

  gm_cbp u_cbp (
      .clk(clk),
      .rst_n(rst_n),
      .gm_iag_adv_p0(gm_iag_adv_p0),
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
      .gm_iag_ahead_cbp(gm_unit_ahead_cbp),
      .gm_iag_restore_p0(gm_iag_restore_p0),
      .gm_iag_restore_cbp(gm_iag_restore_cbp),
      .gm_iag_ftq_idx_p0(gm_iag_ftq_idx_p0),
      .gm_iag_rdr_ftq_idx(gm_iag_rdr_ftq_idx),
      .gm_ghm_trn_cbp_valid(gm_ghm_trn_cbp_valid),
      .gm_ghm_trn_cbp_rec(gm_ghm_trn_cbp_rec),
      .gm_ghm_trn_urgent(gm_ghm_trn_urgent),
      .gm_cbp_trn_ready(gm_cbp_trn_ready)
  );

endmodule
