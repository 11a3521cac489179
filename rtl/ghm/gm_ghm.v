module gm_ghm (
    clk,
    rst_n,
    gm_iag_adv_p0,
    gm_iag_valid_p0,
    gm_iag_entry_p0,
    gm_iag_pc_p0,
    gm_iag_ftq_idx_p0,
    gm_iag_rdr_valid,
    gm_iag_rdr_kind,
    gm_iag_rdr_ftq_idx,
    gm_iag_rdr_slot,
    gm_iag_rdr_offset,
    gm_iag_rdr_cold,
    gm_iag_hist_cnt_p0,
    gm_iag_hist_bits_p0,
    gm_iag_rdr_hist_cnt,
    gm_iag_rdr_hist_bits,
    gm_cfg_flush,
    gm_cfg_policy,
    gm_ghm_fold,
    gm_ghm_path,
    gm_ftq_trn_valid,
    gm_ftq_trn_rec,
    gm_ghm_trn_urgent,
    gm_ghm_trn_drop,
    gm_ghm_trn_cbp_valid,
    gm_ghm_trn_cbp_rec,
    gm_cbp_trn_ready,
    gm_ghm_trn_btb_valid,
    gm_ghm_trn_btb_rec,
    gm_btb_trn_ready,
    gm_ghm_trn_ijp_valid,
    gm_ghm_trn_ijp_rec,
    gm_ijp_trn_ready,
    gm_ghm_trn_dip_valid,
    gm_ghm_trn_dip_rec,
    gm_dip_trn_ready,
    gm_ghm_trn_lp_valid,
    gm_ghm_trn_lp_rec,
    gm_lp_trn_ready
);

  `include "gm_defs.vh"

  parameter integer FTQ_ENTRIES = 32;
  parameter integer FTQ_IDX_W = 5;

  input clk;
  input rst_n;
  input gm_iag_adv_p0;
  input gm_iag_valid_p0;
  input gm_iag_entry_p0;
  input [GM_VA_W-1:0] gm_iag_pc_p0;
  input [FTQ_IDX_W-1:0] gm_iag_ftq_idx_p0;
  input gm_iag_rdr_valid;
  input [GM_RDR_W-1:0] gm_iag_rdr_kind;
  input [FTQ_IDX_W-1:0] gm_iag_rdr_ftq_idx;
  input gm_iag_rdr_slot;
  input [GM_HW_OFF_W-1:0] gm_iag_rdr_offset;
  input gm_iag_rdr_cold;
  input [1:0] gm_iag_hist_cnt_p0;
  input [1:0] gm_iag_hist_bits_p0;
  input [1:0] gm_iag_rdr_hist_cnt;
  input [1:0] gm_iag_rdr_hist_bits;
  input [GM_FL_W-1:0] gm_cfg_flush;
  input gm_cfg_policy;
  output [GM_FOLDS_W-1:0] gm_ghm_fold;
  output [GM_PATH_W-1:0] gm_ghm_path;
  input [1:0] gm_ftq_trn_valid;
  input [2*GM_TR_W-1:0] gm_ftq_trn_rec;
  output gm_ghm_trn_urgent;
  output gm_ghm_trn_drop;
  output gm_ghm_trn_cbp_valid;
  output [GM_TR_W-1:0] gm_ghm_trn_cbp_rec;
  input gm_cbp_trn_ready;
  output gm_ghm_trn_btb_valid;
  output [GM_TR_W-1:0] gm_ghm_trn_btb_rec;
  input gm_btb_trn_ready;
  output gm_ghm_trn_ijp_valid;
  output [GM_TR_W-1:0] gm_ghm_trn_ijp_rec;
  input gm_ijp_trn_ready;
  output gm_ghm_trn_dip_valid;
  output [GM_TR_W-1:0] gm_ghm_trn_dip_rec;
  input gm_dip_trn_ready;
  output gm_ghm_trn_lp_valid;
  output [GM_TR_W-1:0] gm_ghm_trn_lp_rec;
  input gm_lp_trn_ready;

  // history, folds and checkpoints
  wire [ 1:0] gm_ghm_path_bits_p0;
  wire [63:0] gm_ghm_obs_hist;
  wire [31:0] gm_ghm_obs_count;
  wire [63:0] gm_ghm_obs_fix_hist;
  wire [31:0] gm_ghm_obs_fix_count;

  assign gm_ghm_path_bits_p0 = gm_iag_pc_p0[2:1] ^ gm_iag_pc_p0[4:3] ^ gm_iag_pc_p0[6:5] ^
      gm_iag_pc_p0[8:7] ^ gm_iag_pc_p0[10:9];

  gm_ghm_hist #(
      .FTQ_ENTRIES(FTQ_ENTRIES),
      .FTQ_IDX_W  (FTQ_IDX_W)
  ) u_hist (
      .clk(clk),
      .rst_n(rst_n),
      .gm_iag_adv_p0(gm_iag_adv_p0),
      .gm_iag_valid_p0(gm_iag_valid_p0),
      .gm_iag_entry_p0(gm_iag_entry_p0),
      .gm_ghm_path_bits_p0(gm_ghm_path_bits_p0),
      .gm_iag_ftq_idx_p0(gm_iag_ftq_idx_p0),
      .gm_iag_hist_cnt_p0(gm_iag_hist_cnt_p0),
      .gm_iag_hist_bits_p0(gm_iag_hist_bits_p0),
      .gm_iag_rdr_valid(gm_iag_rdr_valid),
      .gm_iag_rdr_kind(gm_iag_rdr_kind),
      .gm_iag_rdr_ftq_idx(gm_iag_rdr_ftq_idx),
      .gm_iag_rdr_slot(gm_iag_rdr_slot),
      .gm_iag_rdr_hist_cnt(gm_iag_rdr_hist_cnt),
      .gm_iag_rdr_hist_bits(gm_iag_rdr_hist_bits),
      .gm_ghm_clear(gm_cfg_flush[GM_FL_HIST]),
      .gm_ghm_fold(gm_ghm_fold),
      .gm_ghm_path(gm_ghm_path),
      .gm_ghm_obs_hist(gm_ghm_obs_hist),
      .gm_ghm_obs_count(gm_ghm_obs_count),
      .gm_ghm_obs_fix_hist(gm_ghm_obs_fix_hist),
      .gm_ghm_obs_fix_count(gm_ghm_obs_fix_count)
  );

  // training queue
  wire [4:0] gm_ghm_trn_valid_t;
  wire [5*GM_TR_W-1:0] gm_ghm_trn_rec_t;
  wire [4:0] gm_ghm_trn_ready_t;

  assign gm_ghm_trn_ready_t = {
    gm_lp_trn_ready, gm_dip_trn_ready, gm_ijp_trn_ready, gm_btb_trn_ready, gm_cbp_trn_ready
  };

  gm_ghm_trnq u_trnq (
      .clk(clk),
      .rst_n(rst_n),
      .gm_ftq_trn_valid(gm_ftq_trn_valid),
      .gm_ftq_trn_rec(gm_ftq_trn_rec),
      .gm_cfg_flush(gm_cfg_flush),
      .gm_cfg_policy(gm_cfg_policy),
      .gm_ghm_trn_valid_t(gm_ghm_trn_valid_t),
      .gm_ghm_trn_rec_t(gm_ghm_trn_rec_t),
      .gm_ghm_trn_ready_t(gm_ghm_trn_ready_t),
      .gm_ghm_trn_urgent(gm_ghm_trn_urgent),
      .gm_ghm_trn_drop(gm_ghm_trn_drop)
  );

  assign gm_ghm_trn_cbp_valid = gm_ghm_trn_valid_t[0];
  assign gm_ghm_trn_btb_valid = gm_ghm_trn_valid_t[1];
  assign gm_ghm_trn_ijp_valid = gm_ghm_trn_valid_t[2];
  assign gm_ghm_trn_dip_valid = gm_ghm_trn_valid_t[3];
  assign gm_ghm_trn_lp_valid  = gm_ghm_trn_valid_t[4];
  assign gm_ghm_trn_cbp_rec   = gm_ghm_trn_rec_t[0*GM_TR_W+:GM_TR_W];
  assign gm_ghm_trn_btb_rec   = gm_ghm_trn_rec_t[1*GM_TR_W+:GM_TR_W];
  assign gm_ghm_trn_ijp_rec   = gm_ghm_trn_rec_t[2*GM_TR_W+:GM_TR_W];
  assign gm_ghm_trn_dip_rec   = gm_ghm_trn_rec_t[3*GM_TR_W+:GM_TR_W];
  assign gm_ghm_trn_lp_rec    = gm_ghm_trn_rec_t[4*GM_TR_W+:GM_TR_W];

  // The restart offset and cold flag do not change the history. The observation points are
  // read only by testbenches.
  wire gm_ghm_unused;
  assign gm_ghm_unused = &{
    1'b0,
    gm_iag_pc_p0[GM_VA_W-1:6],
    gm_iag_pc_p0[3],
    gm_iag_pc_p0[0],
    gm_iag_rdr_offset,
    gm_iag_rdr_cold,
    gm_ghm_obs_hist,
    gm_ghm_obs_count,
    gm_ghm_obs_fix_hist,
    gm_ghm_obs_fix_count
  };

endmodule
