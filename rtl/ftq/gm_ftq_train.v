module gm_ftq_train (
    gm_ftq_rec,
    gm_ftq_pred_taken,
    gm_ftq_pred_exit,
    gm_ftq_pred_next,
    gm_ftq_pdi_valid,
    gm_ftq_pdi,
    gm_ftq_pd_tgt0,
    gm_ftq_pd_tgt1,
    gm_ftq_res_valid,
    gm_ftq_res_tk,
    gm_ftq_res_tgt0,
    gm_ftq_res_tgt1,
    gm_ftq_prev_valid,
    gm_ftq_prev_pc,
    gm_ftq_prev_exit,
    gm_ftq_prev_hit,
    gm_ftq_prev_ways,
    gm_ftq_prev_btbm,
    gm_ftq_prev_ftdi,
    gm_ftq_prev_ftdiv,
    gm_ftq_trn_rec,
    gm_ftq_trn_exit
);

  `include "gm_defs.vh"

  input [GM_FR_W-1:0] gm_ftq_rec;
  input [1:0] gm_ftq_pred_taken;
  input [GM_EXIT_W-1:0] gm_ftq_pred_exit;
  input [GM_VA_W-1:0] gm_ftq_pred_next;
  input gm_ftq_pdi_valid;
  input [GM_DINFO_W-1:0] gm_ftq_pdi;
  input [GM_VA_W-1:0] gm_ftq_pd_tgt0;
  input [GM_VA_W-1:0] gm_ftq_pd_tgt1;
  input [1:0] gm_ftq_res_valid;
  input [1:0] gm_ftq_res_tk;
  input [GM_VA_W-1:0] gm_ftq_res_tgt0;
  input [GM_VA_W-1:0] gm_ftq_res_tgt1;
  input gm_ftq_prev_valid;
  input [GM_VA_W-1:0] gm_ftq_prev_pc;
  input [GM_EXIT_W-1:0] gm_ftq_prev_exit;
  input [1:0] gm_ftq_prev_hit;
  input [2:0] gm_ftq_prev_ways;
  input [GM_BTB_META_W-1:0] gm_ftq_prev_btbm;
  input [GM_DINFO_W-1:0] gm_ftq_prev_ftdi;
  input gm_ftq_prev_ftdiv;
  output [GM_TR_W-1:0] gm_ftq_trn_rec;
  output [GM_EXIT_W-1:0] gm_ftq_trn_exit;

  wire [GM_VA_W-1:0] gm_ftq_pc;
  wire [GM_DINFO_W-1:0] gm_ftq_dinfo;
  wire [GM_EXIT_W-1:0] gm_ftq_rec_exit;
  wire [GM_VA_W-1:0] gm_ftq_rec_next;
  wire [GM_VA_W-1:0] gm_ftq_rec_tgt0;
  wire [GM_VA_W-1:0] gm_ftq_rec_tgt1;

  wire [1:0] gm_ftq_taken;
  wire [GM_EXIT_W-1:0] gm_ftq_exit;
  wire [1:0] gm_ftq_pd_direct;
  wire [GM_VA_W-1:0] gm_ftq_tgt0;
  wire [GM_VA_W-1:0] gm_ftq_tgt1;
  wire [GM_HW_OFF_W-1:0] gm_ftq_end;
  wire [GM_VA_W-1:0] gm_ftq_fallthrough;
  wire [GM_VA_W-1:0] gm_ftq_next;
  wire gm_ftq_misp;

  reg [GM_TR_W-1:0] gm_ftq_trn;

  assign gm_ftq_pc = gm_ftq_rec[GM_FR_PC_LSB+:GM_VA_W];
  assign gm_ftq_dinfo = gm_ftq_rec[GM_FR_DINFO_LSB+:GM_DINFO_W];
  assign gm_ftq_rec_exit = gm_ftq_rec[GM_FR_EXIT_LSB+:GM_EXIT_W];
  assign gm_ftq_rec_next = gm_ftq_rec[GM_FR_NEXT_LSB+:GM_VA_W];
  assign gm_ftq_rec_tgt0 = gm_ftq_rec[GM_FR_TGT0_LSB+:GM_VA_W];
  assign gm_ftq_rec_tgt1 = gm_ftq_rec[GM_FR_TGT1_LSB+:GM_VA_W];

  // resolved exit
  // A slot the back end did not resolve keeps the outcome in the record, which a redirect has corrected.
  assign gm_ftq_taken[0] = gm_ftq_res_valid[0] ? gm_ftq_res_tk[0] : (gm_ftq_rec_exit == GM_EXIT_SLOT0);
  assign gm_ftq_taken[1] = gm_ftq_res_valid[1] ? gm_ftq_res_tk[1] : (gm_ftq_rec_exit == GM_EXIT_SLOT1);
  assign gm_ftq_exit = gm_ftq_taken[0] ? GM_EXIT_SLOT0 : gm_ftq_taken[1] ? GM_EXIT_SLOT1 : GM_EXIT_FALL;

  // slot targets: resolved, then predecoded direct, then predicted
  assign gm_ftq_pd_direct[0] = gm_ftq_pdi_valid && gm_ftq_pdi[GM_DI_SLOT0_LSB+GM_SLOT_VALID_BIT]
      && (gm_ftq_pdi[GM_DI_SLOT0_LSB+GM_SLOT_TYPE_LSB+:GM_TYPE_W] <= GM_TYPE_CALL);
  assign gm_ftq_pd_direct[1] = gm_ftq_pdi_valid && gm_ftq_pdi[GM_DI_SLOT1_LSB+GM_SLOT_VALID_BIT]
      && (gm_ftq_pdi[GM_DI_SLOT1_LSB+GM_SLOT_TYPE_LSB+:GM_TYPE_W] <= GM_TYPE_CALL);
  assign gm_ftq_tgt0 = (gm_ftq_res_valid[0] && gm_ftq_res_tk[0]) ? gm_ftq_res_tgt0 :
      gm_ftq_pd_direct[0] ? gm_ftq_pd_tgt0 : gm_ftq_rec_tgt0;
  assign gm_ftq_tgt1 = (gm_ftq_res_valid[1] && gm_ftq_res_tk[1]) ? gm_ftq_res_tgt1 :
      gm_ftq_pd_direct[1] ? gm_ftq_pd_tgt1 : gm_ftq_rec_tgt1;

  // resolved next address
  assign gm_ftq_end = gm_ftq_pdi_valid ? gm_ftq_pdi[GM_DI_END_LSB+:GM_HW_OFF_W] :
      gm_ftq_dinfo[GM_DI_END_LSB+:GM_HW_OFF_W];
  assign gm_ftq_fallthrough = gm_ftq_pc + {{(GM_VA_W - GM_HW_OFF_W - 2) {1'b0}}, gm_ftq_end, 1'b0}
      + {{(GM_VA_W - 2) {1'b0}}, 2'd2};
  assign gm_ftq_next = (gm_ftq_exit == GM_EXIT_SLOT0 && gm_ftq_res_valid[0]) ? gm_ftq_tgt0 :
      (gm_ftq_exit == GM_EXIT_SLOT1 && gm_ftq_res_valid[1]) ? gm_ftq_tgt1 :
      (gm_ftq_exit == gm_ftq_rec_exit) ? gm_ftq_rec_next :
      (gm_ftq_exit == GM_EXIT_SLOT0) ? gm_ftq_tgt0 :
      (gm_ftq_exit == GM_EXIT_SLOT1) ? gm_ftq_tgt1 : gm_ftq_fallthrough;

  assign gm_ftq_misp = (gm_ftq_exit != gm_ftq_pred_exit) || (gm_ftq_next != gm_ftq_pred_next);

  // target of the exit slot as read from the entry, which a misfetch repair replaces
  wire gm_ftq_tgt_entry;
  wire gm_ftq_tgt_ok;

  assign gm_ftq_tgt_entry = gm_ftq_rec[GM_FR_DSRC_LSB+:GM_DSRC_W] != GM_DSRC_REDIRECT;
  assign gm_ftq_tgt_ok = gm_ftq_tgt_entry && (((gm_ftq_exit == GM_EXIT_SLOT0) &&
      gm_ftq_rec[GM_FR_TGTV_LSB] && (gm_ftq_rec_tgt0 == gm_ftq_tgt0)) ||
      ((gm_ftq_exit == GM_EXIT_SLOT1) && gm_ftq_rec[GM_FR_TGTV_LSB+1] &&
      (gm_ftq_rec_tgt1 == gm_ftq_tgt1)));

  // record fields
  always @(*) begin
    gm_ftq_trn = {GM_TR_W{1'b0}};
    gm_ftq_trn[GM_TR_PC_LSB+:GM_VA_W] = gm_ftq_pc;
    gm_ftq_trn[GM_TR_PDI_LSB+:GM_DINFO_W] = gm_ftq_pdi_valid ? gm_ftq_pdi : {GM_DINFO_W{1'b0}};
    gm_ftq_trn[GM_TR_PDIV_BIT] = gm_ftq_pdi_valid;
    gm_ftq_trn[GM_TR_DINFO_LSB+:GM_DINFO_W] = gm_ftq_dinfo;
    gm_ftq_trn[GM_TR_DSRC_LSB+:GM_DSRC_W] = gm_ftq_rec[GM_FR_DSRC_LSB+:GM_DSRC_W];
    gm_ftq_trn[GM_TR_PTAKEN_LSB+:2] = gm_ftq_pred_taken;
    gm_ftq_trn[GM_TR_PEXIT_LSB+:GM_EXIT_W] = gm_ftq_pred_exit;
    gm_ftq_trn[GM_TR_RTAKEN_LSB+:2] = gm_ftq_taken;
    gm_ftq_trn[GM_TR_RVALID_LSB+:2] = gm_ftq_res_valid;
    gm_ftq_trn[GM_TR_REXIT_LSB+:GM_EXIT_W] = gm_ftq_exit;
    gm_ftq_trn[GM_TR_TGT0_LSB+:GM_VA_W] = gm_ftq_tgt0;
    gm_ftq_trn[GM_TR_TGT1_LSB+:GM_VA_W] = gm_ftq_tgt1;
    gm_ftq_trn[GM_TR_NEXT_LSB+:GM_VA_W] = gm_ftq_next;
    gm_ftq_trn[GM_TR_MISP_BIT] = gm_ftq_misp;
    gm_ftq_trn[GM_TR_TGTOK_BIT] = gm_ftq_tgt_ok;
    gm_ftq_trn[GM_TR_OWNER_LSB+:GM_OWNER_W] = gm_ftq_rec[GM_FR_OWNER_LSB+:GM_OWNER_W];
    gm_ftq_trn[GM_TR_REACH_LSB+:GM_REACH_W] = gm_ftq_rec[GM_FR_REACH_LSB+:GM_REACH_W];
    gm_ftq_trn[GM_TR_WAYS_LSB+:3] = gm_ftq_rec[GM_FR_WAYS_LSB+:3];
    gm_ftq_trn[GM_TR_BTBHIT_LSB+:2] = gm_ftq_rec[GM_FR_BTBHIT_LSB+:2];
    gm_ftq_trn[GM_TR_FTDI_LSB+:GM_DINFO_W] = gm_ftq_rec[GM_FR_FTDI_LSB+:GM_DINFO_W];
    gm_ftq_trn[GM_TR_FTDIV_BIT] = gm_ftq_rec[GM_FR_FTDIV_BIT];
    gm_ftq_trn[GM_TR_PREVV_BIT] = gm_ftq_prev_valid;
    if (gm_ftq_prev_valid) begin
      gm_ftq_trn[GM_TR_PREV_PC_LSB+:GM_VA_W] = gm_ftq_prev_pc;
      gm_ftq_trn[GM_TR_PREV_EXIT_LSB+:GM_EXIT_W] = gm_ftq_prev_exit;
      gm_ftq_trn[GM_TR_PREV_HIT_LSB+:2] = gm_ftq_prev_hit;
      gm_ftq_trn[GM_TR_PREV_WAYS_LSB+:3] = gm_ftq_prev_ways;
      gm_ftq_trn[GM_TR_PREV_BTBM_LSB+:GM_BTB_META_W] = gm_ftq_prev_btbm;
      gm_ftq_trn[GM_TR_PREV_FTDI_LSB+:GM_DINFO_W] = gm_ftq_prev_ftdi;
      gm_ftq_trn[GM_TR_PREV_FTDIV_BIT] = gm_ftq_prev_ftdiv;
    end
    gm_ftq_trn[GM_TR_CBPM_LSB+:GM_CBP_META_W] = gm_ftq_rec[GM_FR_CBPM_LSB+:GM_CBP_META_W];
    gm_ftq_trn[GM_TR_BTBM_LSB+:GM_BTB_META_W] = gm_ftq_rec[GM_FR_BTBM_LSB+:GM_BTB_META_W];
    gm_ftq_trn[GM_TR_IJPM_LSB+:GM_IJP_META_W] = gm_ftq_rec[GM_FR_IJPM_LSB+:GM_IJP_META_W];
    gm_ftq_trn[GM_TR_DIPM_LSB+:GM_DIP_META_W] = gm_ftq_rec[GM_FR_DIPM_LSB+:GM_DIP_META_W];
    gm_ftq_trn[GM_TR_LPM_LSB+:GM_LP_META_W]   = gm_ftq_rec[GM_FR_LPM_LSB+:GM_LP_META_W];
  end

  assign gm_ftq_trn_rec  = gm_ftq_trn;
  assign gm_ftq_trn_exit = gm_ftq_exit;

endmodule
