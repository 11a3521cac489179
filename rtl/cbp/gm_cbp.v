module gm_cbp (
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
    gm_iag_ahead_cbp,
    gm_iag_restore_p0,
    gm_iag_restore_cbp,
    gm_iag_ftq_idx_p0,
    gm_iag_rdr_ftq_idx,
    gm_ghm_trn_cbp_valid,
    gm_ghm_trn_cbp_rec,
    gm_ghm_trn_urgent,
    gm_cbp_trn_ready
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
  input [GM_FOLDS_W-1:0] gm_ghm_fold;
  output [1:0] gm_cbp_taken_p0;
  output gm_cbp_stall_p0;
  output [GM_CBP_META_W-1:0] gm_cbp_meta_p0;
  output [GM_CBP_SNAP_W-1:0] gm_cbp_snap_p0;
  input gm_iag_ahead_p0;
  input [GM_CBP_AHEAD_W-1:0] gm_iag_ahead_cbp;
  input gm_iag_restore_p0;
  input [GM_CBP_SNAP_W-1:0] gm_iag_restore_cbp;
  input [FTQ_IDX_W-1:0] gm_iag_ftq_idx_p0;
  input [FTQ_IDX_W-1:0] gm_iag_rdr_ftq_idx;
  input gm_ghm_trn_cbp_valid;
  input [GM_TR_W-1:0] gm_ghm_trn_cbp_rec;
  input gm_ghm_trn_urgent;
  output gm_cbp_trn_ready;

  integer t;

  // configuration
  wire gm_cbp_tage_en;
  wire gm_cbp_bim_en;
  wire gm_cbp_cold;
  wire gm_cbp_flush_tage;
  wire gm_cbp_flush_bim;

  assign gm_cbp_tage_en = gm_cfg_enable[GM_EN_TAGE];
  assign gm_cbp_bim_en = gm_cfg_enable[GM_EN_BIM];
  assign gm_cbp_cold = gm_iag_rdr_valid && gm_iag_rdr_cold && (gm_iag_rdr_kind == GM_RDR_SERIAL);
  assign gm_cbp_flush_tage = gm_cfg_flush[GM_FL_TAGE];
  assign gm_cbp_flush_bim = gm_cfg_flush[GM_FL_BIM];

  // restore or step
  // A block still in the final-selection register has no checkpoint row yet, and the stages hold
  // its own lookup. A redirect of it therefore advances the stages from it instead of loading the
  // live snapshot, which is one block behind row m.
  wire gm_cbp_step;
  wire gm_cbp_load;
  wire gm_cbp_adv;
  wire gm_cbp_lost;
  wire [GM_CBP_TABLES:0] gm_cbp_miss_q;

  assign gm_cbp_step = gm_iag_restore_p0 && gm_iag_valid_p0 &&
      (gm_iag_ftq_idx_p0 == gm_iag_rdr_ftq_idx);
  assign gm_cbp_load = gm_iag_restore_p0 && !gm_cbp_step;
  assign gm_cbp_adv = gm_iag_adv_p0 || gm_cbp_step;
  assign gm_cbp_lost = |gm_cbp_miss_q;

  // stage valids {s0, s1, s2, s3}
  // The read stage of entry m is loaded in the arbitration cycle, and the later stages of row m
  // are used straight from the checkpoint output in the restart cycle.
  reg [3:0] gm_cbp_valid_q;
  reg gm_cbp_cold_q;
  wire [3:0] gm_cbp_restore_valid;
  wire [3:0] gm_cbp_valid_e;
  wire gm_cbp_ahead_valid;

  // ignore a restore right after a cold restart, because it would bring back the old mode's data
  assign gm_cbp_restore_valid = gm_cbp_cold_q ? 4'b0000 : gm_iag_restore_cbp[GM_CBP_SNAP_V_LSB+:4];
  assign gm_cbp_valid_e = gm_cbp_load ? {gm_cbp_restore_valid[3:1], gm_cbp_valid_q[0]} :
      gm_cbp_valid_q;
  assign gm_cbp_ahead_valid = gm_iag_ahead_cbp[GM_CBP_AHEAD_V_BIT];

  // the read stage of the snapshot comes back through the per-entry copy instead
  wire gm_cbp_unused;

  assign gm_cbp_unused = gm_cbp_restore_valid[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_cbp_valid_q <= 4'b0000;
      gm_cbp_cold_q  <= 1'b0;
    end else begin
      gm_cbp_cold_q <= gm_cbp_cold;
      if (gm_cbp_cold) begin
        gm_cbp_valid_q <= 4'b0000;
      end else if (gm_cbp_adv) begin
        // a step right after a read lost to training has no rows for that block
        gm_cbp_valid_q <= {
          gm_cbp_valid_e[2:1],
          gm_cbp_valid_e[0] && !gm_cbp_lost,
          gm_iag_ahead_p0 ? gm_cbp_ahead_valid : gm_iag_valid_p0
        };
      end else begin
        gm_cbp_valid_q <= {
          gm_cbp_valid_e[3:1], gm_iag_ahead_p0 ? gm_cbp_ahead_valid : gm_cbp_valid_e[0]
        };
      end
    end
  end

  // training decode
  wire [GM_CBP_TABLES-1:0] gm_cbp_op_valid_t;
  wire [GM_CBP_TABLES*GM_CBP_OP_W-1:0] gm_cbp_ops_t;
  wire [GM_CBP_TABLES-1:0] gm_cbp_op_ready_t;
  wire gm_cbp_bop_valid_t;
  wire [GM_CBP_BOP_W-1:0] gm_cbp_bop_t;
  wire gm_cbp_bop_ready_t;
  wire gm_cbp_age_t;

  gm_cbp_train u_train (
      .clk                 (clk),
      .rst_n               (rst_n),
      .gm_ghm_trn_cbp_valid(gm_ghm_trn_cbp_valid),
      .gm_ghm_trn_cbp_rec  (gm_ghm_trn_cbp_rec),
      .gm_cbp_trn_ready    (gm_cbp_trn_ready),
      .gm_cbp_tage_en      (gm_cbp_tage_en),
      .gm_cbp_bim_en       (gm_cbp_bim_en),
      .gm_cbp_flush_t      (gm_cbp_flush_tage || gm_cbp_flush_bim),
      .gm_cbp_op_ready_t   (gm_cbp_op_ready_t),
      .gm_cbp_bop_ready_t  (gm_cbp_bop_ready_t),
      .gm_cbp_op_valid_t   (gm_cbp_op_valid_t),
      .gm_cbp_ops_t        (gm_cbp_ops_t),
      .gm_cbp_bop_valid_t  (gm_cbp_bop_valid_t),
      .gm_cbp_bop_t        (gm_cbp_bop_t),
      .gm_cbp_age_t        (gm_cbp_age_t)
  );

  // port steal when the queue is urgent
  reg gm_cbp_steal_q;
  wire [GM_CBP_TABLES:0] gm_cbp_wait_t;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_cbp_steal_q <= 1'b0;
    end else begin
      gm_cbp_steal_q <= gm_ghm_trn_urgent && (|gm_cbp_wait_t);
    end
  end

  assign gm_cbp_stall_p0 = gm_cbp_steal_q || (|gm_cbp_miss_q);

  // tagged tables
  wire [GM_CBP_TABLES*GM_CBP_CANDS*GM_CBP_TC_W-1:0] gm_cbp_tcands_p1;
  wire [GM_CBP_TABLES*GM_CBP_PT_W-1:0] gm_cbp_tcommon_p1;

  genvar table_i;
  generate
    for (table_i = 0; table_i < GM_CBP_TABLES; table_i = table_i + 1) begin : g_table
      gm_cbp_table #(
          .TABLE(table_i)
      ) u_table (
          .clk(clk),
          .rst_n(rst_n),
          .gm_iag_adv_p0(gm_cbp_adv),
          .gm_iag_pc_p0(gm_iag_pc_p0),
          .gm_cbp_fold_p4(gm_ghm_fold[table_i*GM_FOLD_W+:GM_FOLD_W]),
          .gm_cbp_en(gm_cbp_tage_en),
          .gm_cfg_part_en(gm_cfg_part_en),
          .gm_cfg_owner(gm_cfg_owner),
          .gm_cbp_s3_valid(gm_cbp_valid_q[0]),
          .gm_iag_ahead_p0(gm_iag_ahead_p0),
          .gm_cbp_ahead_s3_valid(gm_cbp_ahead_valid),
          .gm_cbp_ahead_s3(gm_iag_ahead_cbp[table_i*GM_CBP_TS3_W+:GM_CBP_TS3_W]),
          .gm_iag_restore_p0(gm_cbp_load),
          .gm_cbp_restore_snap    (gm_iag_restore_cbp[GM_CBP_SNAP_T_LSB+table_i*GM_CBP_TSNAP_W+:GM_CBP_TSNAP_W]),
          .gm_cbp_snap(gm_cbp_snap_p0[GM_CBP_SNAP_T_LSB+table_i*GM_CBP_TSNAP_W+:GM_CBP_TSNAP_W]),
          .gm_cbp_cands_p1(gm_cbp_tcands_p1[table_i*GM_CBP_CANDS*GM_CBP_TC_W+:GM_CBP_CANDS*GM_CBP_TC_W]),
          .gm_cbp_common_p1(gm_cbp_tcommon_p1[table_i*GM_CBP_PT_W+:GM_CBP_PT_W]),
          .gm_cbp_op_valid_t(gm_cbp_op_valid_t[table_i]),
          .gm_cbp_op_t(gm_cbp_ops_t[table_i*GM_CBP_OP_W+:GM_CBP_OP_W]),
          .gm_cbp_op_ready_t(gm_cbp_op_ready_t[table_i]),
          .gm_cbp_flush_t(gm_cbp_flush_tage),
          .gm_cbp_age_t(gm_cbp_age_t),
          .gm_cbp_steal_q(gm_cbp_steal_q),
          .gm_cbp_wait_t(gm_cbp_wait_t[table_i]),
          .gm_cbp_miss_q(gm_cbp_miss_q[table_i])
      );
    end
  endgenerate

  // bimodal
  wire [3:0] gm_cbp_bc0_p1;
  wire [3:0] gm_cbp_bc1_p1;
  wire [GM_CBP_BC_W-1:0] gm_cbp_bcommon_p1;

  gm_cbp_bim u_bim (
      .clk                  (clk),
      .rst_n                (rst_n),
      .gm_iag_adv_p0        (gm_cbp_adv),
      .gm_iag_pc_p0         (gm_iag_pc_p0),
      .gm_cbp_en            (gm_cbp_bim_en),
      .gm_cfg_part_en       (gm_cfg_part_en),
      .gm_cfg_owner         (gm_cfg_owner),
      .gm_cbp_s3_valid      (gm_cbp_valid_q[0]),
      .gm_iag_ahead_p0      (gm_iag_ahead_p0),
      .gm_cbp_ahead_s3_valid(gm_cbp_ahead_valid),
      .gm_cbp_ahead_s3      (gm_iag_ahead_cbp[GM_CBP_AHEAD_B_LSB+:GM_CBP_BS3_W]),
      .gm_iag_restore_p0    (gm_cbp_load),
      .gm_cbp_restore_snap  (gm_iag_restore_cbp[GM_CBP_SNAP_B_LSB+:GM_CBP_BSNAP_W]),
      .gm_cbp_snap          (gm_cbp_snap_p0[GM_CBP_SNAP_B_LSB+:GM_CBP_BSNAP_W]),
      .gm_cbp_cand0_p1      (gm_cbp_bc0_p1),
      .gm_cbp_cand1_p1      (gm_cbp_bc1_p1),
      .gm_cbp_common_p1     (gm_cbp_bcommon_p1),
      .gm_cbp_op_valid_t    (gm_cbp_bop_valid_t),
      .gm_cbp_op_t          (gm_cbp_bop_t),
      .gm_cbp_op_ready_t    (gm_cbp_bop_ready_t),
      .gm_cbp_flush_t       (gm_cbp_flush_bim),
      .gm_cbp_steal_q       (gm_cbp_steal_q),
      .gm_cbp_wait_t        (gm_cbp_wait_t[GM_CBP_TABLES]),
      .gm_cbp_miss_q        (gm_cbp_miss_q[GM_CBP_TABLES])
  );

  // k-1: provider and alternate for the four candidates
  wire [GM_CBP_CANDS*GM_CBP_PC_W-1:0] gm_cbp_picks_p1;

  genvar cand;
  genvar gather;
  generate
    for (cand = 0; cand < GM_CBP_CANDS; cand = cand + 1) begin : g_cand
      wire [GM_CBP_TABLES*GM_CBP_TC_W-1:0] gm_cbp_tc_p1;
      for (gather = 0; gather < GM_CBP_TABLES; gather = gather + 1) begin : g_gather
        assign gm_cbp_tc_p1[gather*GM_CBP_TC_W+:GM_CBP_TC_W] =
            gm_cbp_tcands_p1[(gather*GM_CBP_CANDS+cand)*GM_CBP_TC_W+:GM_CBP_TC_W];
      end
      gm_cbp_choose u_choose (
          .gm_cbp_tc_p1  (gm_cbp_tc_p1),
          .gm_cbp_bc_p1  ((cand % 2 == 1) ? gm_cbp_bc1_p1 : gm_cbp_bc0_p1),
          .gm_cbp_bok_p1 (gm_cbp_bcommon_p1[GM_CBP_BC_OK_BIT]),
          .gm_cbp_pick_p1(gm_cbp_picks_p1[cand*GM_CBP_PC_W+:GM_CBP_PC_W])
      );
    end
  endgenerate

  // last stage register
  reg  [GM_CBP_S0_W-1:0] gm_cbp_s0_q;
  wire [GM_CBP_S0_W-1:0] gm_cbp_s0_e;

  assign gm_cbp_s0_e = gm_cbp_load ? gm_iag_restore_cbp[GM_CBP_SNAP_S0_LSB+:GM_CBP_S0_W] :
      gm_cbp_s0_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_cbp_s0_q <= {GM_CBP_S0_W{1'b0}};
    end else if (gm_cbp_adv) begin
      gm_cbp_s0_q[GM_CBP_S0_T_LSB+:GM_CBP_TABLES*GM_CBP_PT_W] <= gm_cbp_tcommon_p1;
      gm_cbp_s0_q[GM_CBP_S0_B_LSB+:GM_CBP_BC_W] <= gm_cbp_bcommon_p1;
      gm_cbp_s0_q[GM_CBP_S0_C_LSB+:GM_CBP_CANDS*GM_CBP_PC_W] <= gm_cbp_picks_p1;
    end else if (gm_cbp_load) begin
      gm_cbp_s0_q <= gm_cbp_s0_e;
    end
  end

  assign gm_cbp_snap_p0[GM_CBP_SNAP_S0_LSB+:GM_CBP_S0_W] = gm_cbp_s0_q;
  assign gm_cbp_snap_p0[GM_CBP_SNAP_V_LSB+:4] = gm_cbp_valid_q;

  // cycle k: candidate by two bits of B(k)
  wire gm_cbp_cur0_p0;
  wire gm_cbp_cur1_p0;
  wire [GM_CBP_PC_W-1:0] gm_cbp_pick_p0;
  wire [GM_CBP_BC_W-1:0] gm_cbp_bcommon_p0;
  reg [GM_CBP_META_W-1:0] gm_cbp_meta;
  reg [GM_CBP_PT_W-1:0] gm_cbp_pt;

  assign gm_cbp_cur0_p0 = gm_iag_pc_p0[GM_CBP_CUR0_BIT_A] ^ gm_iag_pc_p0[GM_CBP_CUR0_BIT_B];
  assign gm_cbp_cur1_p0 = gm_iag_pc_p0[GM_CBP_CUR1_BIT_A] ^ gm_iag_pc_p0[GM_CBP_CUR1_BIT_B];
  assign gm_cbp_pick_p0 =
      gm_cbp_s0_e[GM_CBP_S0_C_LSB+{gm_cbp_cur1_p0, gm_cbp_cur0_p0}*GM_CBP_PC_W+:GM_CBP_PC_W];
  assign gm_cbp_bcommon_p0 = gm_cbp_s0_e[GM_CBP_S0_B_LSB+:GM_CBP_BC_W];
  assign gm_cbp_taken_p0 = gm_cbp_valid_e[3] ? gm_cbp_pick_p0[GM_CBP_PC_TAKEN_LSB+:2] : 2'b00;

  // metadata
  always @(*) begin
    gm_cbp_meta = {GM_CBP_META_W{1'b0}};
    gm_cbp_meta[GM_CBP_META_VALID_BIT] = 1'b1;
    for (t = 0; t < GM_CBP_TABLES; t = t + 1) begin
      gm_cbp_pt = gm_cbp_s0_e[GM_CBP_S0_T_LSB+t*GM_CBP_PT_W+:GM_CBP_PT_W];
      gm_cbp_meta[GM_CBP_META_T_LSB+t*GM_CBP_MT_W+GM_CBP_MT_ROW_LSB+:GM_CBP_ROW_W] =
          gm_cbp_pt[GM_CBP_PT_ROW_LSB+:GM_CBP_ROW_W];
      gm_cbp_meta[GM_CBP_META_T_LSB+t*GM_CBP_MT_W+GM_CBP_MT_COL_LSB+:3] = {
        gm_cbp_pt[GM_CBP_PT_C3_BIT],
        gm_cbp_pt[GM_CBP_PT_C2_BIT],
        gm_cbp_pt[GM_CBP_PT_COLX0_BIT] ^ gm_cbp_cur0_p0
      };
      gm_cbp_meta[GM_CBP_META_T_LSB+t*GM_CBP_MT_W+GM_CBP_MT_TAG_LSB+:GM_CBP_TAG_W] =
          gm_cbp_pt[GM_CBP_PT_TAG_LSB+:GM_CBP_TAG_W] ^
          ({{(GM_CBP_TAG_W - 1) {1'b0}}, gm_cbp_cur1_p0} << GM_CBP_TAGY_POS[t*4+:4]);
      gm_cbp_meta[GM_CBP_META_T_LSB+t*GM_CBP_MT_W+GM_CBP_MT_U_LSB+:2] =
          gm_cbp_pick_p0[GM_CBP_PC_U_LSB+t*2+:2];
    end
    gm_cbp_meta[GM_CBP_META_BROW_LSB+:GM_CBP_BIM_ROW_W] =
        gm_cbp_bcommon_p0[GM_CBP_BC_ROW_LSB+:GM_CBP_BIM_ROW_W];
    gm_cbp_meta[GM_CBP_META_BCOL_LSB+:GM_CBP_BIM_COL_W] = {
      gm_cbp_bcommon_p0[GM_CBP_BC_COLP_LSB+:2],
      gm_cbp_bcommon_p0[GM_CBP_BC_B3_BIT],
      gm_cbp_bcommon_p0[GM_CBP_BC_B2_BIT],
      gm_cbp_bcommon_p0[GM_CBP_BC_B1_BIT],
      gm_cbp_cur0_p0
    };
    gm_cbp_meta[GM_CBP_META_BOK_BIT] = gm_cbp_bcommon_p0[GM_CBP_BC_OK_BIT];
    gm_cbp_meta[GM_CBP_META_BCTR_LSB+:4] = gm_cbp_pick_p0[GM_CBP_PC_BCTR_LSB+:4];
    gm_cbp_meta[GM_CBP_META_PROV_LSB+:3] = gm_cbp_pick_p0[GM_CBP_PC_PROV_LSB+:3];
    gm_cbp_meta[GM_CBP_META_ALT_LSB+:3] = gm_cbp_pick_p0[GM_CBP_PC_ALT_LSB+:3];
    gm_cbp_meta[GM_CBP_META_PCTR_LSB+:6] = gm_cbp_pick_p0[GM_CBP_PC_PCTR_LSB+:6];
    gm_cbp_meta[GM_CBP_META_ACTR_LSB+:6] = gm_cbp_pick_p0[GM_CBP_PC_ACTR_LSB+:6];
    gm_cbp_meta[GM_CBP_META_TAKEN_LSB+:2] = gm_cbp_pick_p0[GM_CBP_PC_TAKEN_LSB+:2];
  end

  assign gm_cbp_meta_p0 = gm_cbp_valid_e[3] ? gm_cbp_meta : {GM_CBP_META_W{1'b0}};

endmodule
