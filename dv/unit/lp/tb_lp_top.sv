// unit harness shell: builds the training record from fields and exposes the entry state
module tb_lp_top (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         lp_en,
    input  logic         part_en,
    input  logic [  5:0] owner,
    input  logic [  9:0] flush,
    input  logic [ 55:0] pc,
    input  logic         dinfo_valid,
    input  logic [ 20:0] dinfo,
    output logic [  1:0] hit,
    output logic [  1:0] ovr,
    output logic [  1:0] dir,
    output logic [ 61:0] meta,
    input  logic         adv,
    input  logic [  1:0] reach,
    input  logic [  1:0] taken,
    output logic [383:0] snap,
    input  logic         load,
    input  logic [383:0] counts,
    input  logic         fix,
    input  logic [ 61:0] fix_meta,
    input  logic [  5:0] fix_owner,
    input  logic [  1:0] fix_reach,
    input  logic [  1:0] fix_taken,
    input  logic [ 55:0] fix_pc,
    input  logic [  1:0] fix_look,
    input  logic [  7:0] fix_look_off,
    input  logic [  1:0] fix_look_reach,
    input  logic [  1:0] fix_look_taken,
    output logic [ 61:0] found_meta,
    output logic [  1:0] found_ovr,
    output logic [  1:0] found_dir,
    input  logic         trn_valid,
    input  logic [ 55:0] trn_pc,
    input  logic [ 20:0] trn_pdi,
    input  logic         trn_pdiv,
    input  logic [  1:0] trn_ptaken,
    input  logic [  1:0] trn_rtaken,
    input  logic [  1:0] trn_rvalid,
    input  logic [  5:0] trn_owner,
    input  logic [  1:0] trn_cbp_taken,
    input  logic [ 61:0] trn_meta,
    input  logic [ 63:0] trn_fill,
    output logic         trn_ready,
    output logic [  1:0] stat_ovr,
    output logic [  1:0] stat_wrong,
    // entry state, entry e at e times the field width
    output logic [ 31:0] st_valid,
    output logic [191:0] st_owner,
    output logic [383:0] st_tag,
    output logic [ 31:0] st_dir,
    output logic [383:0] st_trip,
    output logic [ 63:0] st_conf,
    output logic [ 63:0] st_age,
    output logic [ 31:0] st_synced,
    output logic [255:0] st_alloc,
    output logic [  7:0] st_next_alloc
);

  `include "gm_defs.vh"

  initial begin
    assert (GM_LP_META_W == 62 && GM_LP_SNAP_W == 384 && GM_LP_ENTRIES == 32)
    else $fatal(1, "harness widths differ from gm_lp_defs.vh");
  end

  // fields not read by the loop predictor carry random filler
  logic [GM_TR_W-1:0] rec;

  always_comb begin
    for (int i = 0; i < GM_TR_W; i++) rec[i] = trn_fill[i%64];
    rec[GM_TR_PC_LSB+:GM_VA_W] = trn_pc;
    rec[GM_TR_PDI_LSB+:GM_DINFO_W] = trn_pdi;
    rec[GM_TR_PDIV_BIT] = trn_pdiv;
    rec[GM_TR_PTAKEN_LSB+:2] = trn_ptaken;
    rec[GM_TR_RTAKEN_LSB+:2] = trn_rtaken;
    rec[GM_TR_RVALID_LSB+:2] = trn_rvalid;
    rec[GM_TR_OWNER_LSB+:GM_OWNER_W] = trn_owner;
    rec[GM_TR_CBPM_LSB+GM_CBP_META_TAKEN_LSB+:2] = trn_cbp_taken;
    rec[GM_TR_LPM_LSB+:GM_LP_META_W] = trn_meta;
  end

  // the bench looks up one decode information, presented as way 0's
  logic [3:0] way_hit;
  logic [3:0] way_ovr;
  logic [3:0] way_dir;
  logic [2*GM_LP_META_W-1:0] way_meta;

  assign hit  = way_hit[1:0];
  assign ovr  = way_ovr[1:0];
  assign dir  = way_dir[1:0];
  assign meta = way_meta[GM_LP_META_W-1:0];

  gm_lp u_lp (
      .clk(clk),
      .rst_n(rst_n),
      .gm_cfg_lp_en(lp_en),
      .gm_cfg_part_en(part_en),
      .gm_cfg_owner(owner),
      .gm_cfg_flush(flush),
      .gm_iag_lp_pc(pc),
      .gm_iag_lp_way_dinfo_valid({1'b0, dinfo_valid}),
      .gm_iag_lp_way_dinfo({dinfo, dinfo}),
      .gm_lp_way_hit_p0(way_hit),
      .gm_lp_way_ovr_p0(way_ovr),
      .gm_lp_way_dir_p0(way_dir),
      .gm_lp_way_meta_p0(way_meta),
      .gm_iag_lp_sel(2'b01),
      .gm_iag_lp_adv(adv),
      .gm_iag_lp_reach(reach),
      .gm_iag_lp_taken(taken),
      .gm_lp_snap_p0(snap),
      .gm_iag_lp_load(load),
      .gm_iag_lp_counts(counts),
      .gm_iag_lp_fix(fix),
      .gm_iag_lp_fix_meta(fix_meta),
      .gm_iag_lp_fix_owner(fix_owner),
      .gm_iag_lp_fix_reach(fix_reach),
      .gm_iag_lp_fix_taken(fix_taken),
      .gm_iag_lp_fix_pc(fix_pc),
      .gm_iag_lp_fix_look(fix_look),
      .gm_iag_lp_fix_look_off(fix_look_off),
      .gm_iag_lp_fix_look_reach(fix_look_reach),
      .gm_iag_lp_fix_look_taken(fix_look_taken),
      .gm_lp_fix_found_meta(found_meta),
      .gm_lp_fix_found_ovr(found_ovr),
      .gm_lp_fix_found_dir(found_dir),
      .gm_ghm_trn_lp_valid(trn_valid),
      .gm_ghm_trn_lp_rec(rec),
      .gm_lp_trn_ready(trn_ready),
      .gm_lp_stat_ovr(stat_ovr),
      .gm_lp_stat_wrong(stat_wrong)
  );

  assign st_valid = u_lp.gm_lp_valid_q;
  assign st_owner = u_lp.gm_lp_owner_q;
  assign st_tag = u_lp.gm_lp_tag_q;
  assign st_dir = u_lp.gm_lp_dir_q;
  assign st_trip = u_lp.gm_lp_trip_q;
  assign st_conf = u_lp.gm_lp_conf_q;
  assign st_age = u_lp.gm_lp_age_q;
  assign st_synced = u_lp.gm_lp_synced_q;
  assign st_alloc = u_lp.gm_lp_alloc_q;
  assign st_next_alloc = u_lp.gm_lp_next_alloc_q;

endmodule
