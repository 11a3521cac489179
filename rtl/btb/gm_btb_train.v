module gm_btb_train (
    clk,
    rst_n,
    gm_btb_en,
    gm_btb_flush,
    gm_cfg_part_en,
    gm_ghm_trn_urgent,
    gm_btb_restore,
    gm_ghm_trn_btb_valid,
    gm_ghm_trn_btb_rec,
    gm_btb_trn_ready,
    gm_btb_pred_read,
    gm_btb_pred_bank,
    gm_btb_stole,
    gm_btb_rdata,
    gm_btb_rowv0,
    gm_btb_rowv1,
    gm_btb_trn_rd_go,
    gm_btb_trn_rd_row0,
    gm_btb_trn_rd_row1,
    gm_btb_trn_wr_go,
    gm_btb_trn_wr_way,
    gm_btb_trn_wr_row,
    gm_btb_trn_wr_data
);

  `include "gm_defs.vh"

  parameter integer ROW_W = 9;

  localparam integer ROWS = 1 << ROW_W;
  localparam integer E_W = GM_BTB_E_W;
  localparam integer RB = GM_BTB_ROW_BITS;

  input clk;
  input rst_n;
  input gm_btb_en;
  input gm_btb_flush;
  input gm_cfg_part_en;
  input gm_ghm_trn_urgent;
  input gm_btb_restore;
  input gm_ghm_trn_btb_valid;
  input [GM_TR_W-1:0] gm_ghm_trn_btb_rec;
  output gm_btb_trn_ready;
  input [1:0] gm_btb_pred_read;
  input [1:0] gm_btb_pred_bank;
  output [1:0] gm_btb_stole;
  input [4*RB-1:0] gm_btb_rdata;
  input [ROWS-1:0] gm_btb_rowv0;
  input [ROWS-1:0] gm_btb_rowv1;
  output [1:0] gm_btb_trn_rd_go;
  output [ROW_W-1:0] gm_btb_trn_rd_row0;
  output [ROW_W-1:0] gm_btb_trn_rd_row1;
  output gm_btb_trn_wr_go;
  output gm_btb_trn_wr_way;
  output [ROW_W-1:0] gm_btb_trn_wr_row;
  output [RB-1:0] gm_btb_trn_wr_data;

  // record under training
  reg gm_btb_rec_vld_t_q;
  reg [GM_TR_W-1:0] gm_btb_rec_t_q;
  reg gm_btb_phase_t_q;

  wire [GM_VA_W-1:0] gm_btb_c_pc;
  wire [GM_DINFO_W-1:0] gm_btb_c_pdi;


  wire [GM_VA_W-1:1] gm_btb_c_tgt0;
  wire [GM_VA_W-1:1] gm_btb_c_tgt1;
  wire [GM_OWNER_W-1:0] gm_btb_c_owner;

  wire [2:0] gm_btb_c_ways;
  wire [GM_DINFO_W-1:0] gm_btb_c_ftdi;
  wire gm_btb_c_ftdiv;
  wire [GM_BTB_META_W-1:0] gm_btb_c_meta;
  wire gm_btb_p_valid;

  wire [GM_EXIT_W-1:0] gm_btb_p_exit;
  wire [2:0] gm_btb_p_rec_ways;
  wire [GM_BTB_META_W-1:0] gm_btb_p_meta;
  wire [GM_VA_W-1:0] gm_btb_in_p_pc;

  wire [GM_DINFO_W-1:0] gm_btb_p_rec_ftdi;
  wire gm_btb_p_rec_ftdiv;

  assign gm_btb_c_pc = gm_btb_rec_t_q[GM_TR_PC_LSB+:GM_VA_W];
  assign gm_btb_c_pdi = gm_btb_rec_t_q[GM_TR_PDI_LSB+:GM_DINFO_W];


  assign gm_btb_c_tgt0 = gm_btb_rec_t_q[GM_TR_TGT0_LSB+1+:GM_VA_W-1];
  assign gm_btb_c_tgt1 = gm_btb_rec_t_q[GM_TR_TGT1_LSB+1+:GM_VA_W-1];
  assign gm_btb_c_owner = gm_btb_rec_t_q[GM_TR_OWNER_LSB+:GM_OWNER_W];

  assign gm_btb_c_ways = gm_btb_rec_t_q[GM_TR_WAYS_LSB+:3];
  assign gm_btb_c_ftdi = gm_btb_rec_t_q[GM_TR_FTDI_LSB+:GM_DINFO_W];
  assign gm_btb_c_ftdiv = gm_btb_rec_t_q[GM_TR_FTDIV_BIT];
  assign gm_btb_c_meta = gm_btb_rec_t_q[GM_TR_BTBM_LSB+:GM_BTB_META_W];
  assign gm_btb_p_valid = gm_btb_rec_t_q[GM_TR_PREVV_BIT];

  assign gm_btb_p_exit = gm_btb_rec_t_q[GM_TR_PREV_EXIT_LSB+:GM_EXIT_W];
  assign gm_btb_p_rec_ways = gm_btb_rec_t_q[GM_TR_PREV_WAYS_LSB+:3];
  assign gm_btb_p_meta = gm_btb_rec_t_q[GM_TR_PREV_BTBM_LSB+:GM_BTB_META_W];
  assign gm_btb_in_p_pc = gm_ghm_trn_btb_rec[GM_TR_PREV_PC_LSB+:GM_VA_W];
  assign gm_btb_p_rec_ftdi = gm_btb_rec_t_q[GM_TR_PREV_FTDI_LSB+:GM_DINFO_W];
  assign gm_btb_p_rec_ftdiv = gm_btb_rec_t_q[GM_TR_PREV_FTDIV_BIT];

  // where the block's own lookup read
  wire [ROW_W-1:0] gm_btb_c_row0;
  wire [ROW_W-1:0] gm_btb_c_row1;
  wire [1:0] gm_btb_c_col0;
  wire [1:0] gm_btb_c_col1;
  wire gm_btb_c_pdiv;
  wire gm_btb_c_look;

  wire [1:0] gm_btb_c_hit;

  wire gm_btb_c_found;
  wire gm_btb_c_hitway;
  wire [GM_BTB_TAG_W-1:0] gm_btb_c_tag;
  wire [GM_BTB_TAG_W-1:0] gm_btb_p_tag;

  assign gm_btb_c_row0 = gm_btb_c_meta[GM_BTB_M_ROW0_LSB+:ROW_W];
  assign gm_btb_c_row1 = gm_btb_c_meta[GM_BTB_M_ROW1_LSB+:ROW_W];
  assign gm_btb_c_col0 = gm_btb_c_meta[GM_BTB_M_COL0_LSB+:2];
  assign gm_btb_c_col1 = gm_btb_c_meta[GM_BTB_M_COL1_LSB+:2];
  assign gm_btb_c_pdiv = gm_btb_rec_t_q[GM_TR_PDIV_BIT];
  assign gm_btb_c_look = gm_btb_c_meta[GM_BTB_M_LOOK_BIT];
  assign gm_btb_c_hit = gm_btb_c_meta[GM_BTB_M_HIT_LSB+:2];

  assign gm_btb_c_found = gm_btb_c_look && (gm_btb_c_hit != 2'b00);
  assign gm_btb_c_hitway = !gm_btb_c_hit[0];
  assign gm_btb_c_tag = gm_btb_c_pc[GM_BTB_TAG_LO_LSB+:GM_BTB_TAG_W] ^
      gm_btb_c_pc[GM_BTB_TAG_HI_LSB+:GM_BTB_TAG_W];
  assign gm_btb_p_tag = gm_btb_rec_t_q[GM_TR_PREV_PC_LSB+GM_BTB_TAG_LO_LSB+:GM_BTB_TAG_W] ^
      gm_btb_rec_t_q[GM_TR_PREV_PC_LSB+GM_BTB_TAG_HI_LSB+:GM_BTB_TAG_W];

  // own-entry decision, made as a record is taken
  wire [GM_DINFO_W-1:0] gm_btb_in_pdi;
  wire [GM_BTB_META_W-1:0] gm_btb_in_meta;
  wire [GM_EXIT_W-1:0] gm_btb_in_rexit;
  wire [GM_EXIT_W-1:0] gm_btb_in_pexit;
  wire [GM_SLOT_W-1:0] gm_btb_in_s0;
  wire [GM_SLOT_W-1:0] gm_btb_in_s1;
  wire [GM_TYPE_W-1:0] gm_btb_in_s0_type;
  wire [GM_TYPE_W-1:0] gm_btb_in_s1_type;
  wire gm_btb_in_s0_direct;
  wire gm_btb_in_s1_direct;
  wire gm_btb_in_found;
  wire gm_btb_in_need;
  wire gm_btb_in_tgt_check;
  wire gm_btb_in_do_a;

  assign gm_btb_in_pdi = gm_ghm_trn_btb_rec[GM_TR_PDI_LSB+:GM_DINFO_W];
  assign gm_btb_in_meta = gm_ghm_trn_btb_rec[GM_TR_BTBM_LSB+:GM_BTB_META_W];
  assign gm_btb_in_rexit = gm_ghm_trn_btb_rec[GM_TR_REXIT_LSB+:GM_EXIT_W];
  assign gm_btb_in_pexit = gm_ghm_trn_btb_rec[GM_TR_PEXIT_LSB+:GM_EXIT_W];
  assign gm_btb_in_s0 = gm_btb_in_pdi[GM_DI_SLOT0_LSB+:GM_SLOT_W];
  assign gm_btb_in_s1 = gm_btb_in_pdi[GM_DI_SLOT1_LSB+:GM_SLOT_W];
  assign gm_btb_in_s0_type = gm_btb_in_s0[GM_SLOT_TYPE_LSB+:GM_TYPE_W];
  assign gm_btb_in_s1_type = gm_btb_in_s1[GM_SLOT_TYPE_LSB+:GM_TYPE_W];
  assign gm_btb_in_s0_direct = gm_btb_in_s0[GM_SLOT_VALID_BIT] &&
      ((gm_btb_in_s0_type == GM_TYPE_COND) || (gm_btb_in_s0_type == GM_TYPE_JUMP) ||
       (gm_btb_in_s0_type == GM_TYPE_CALL));
  assign gm_btb_in_s1_direct = gm_btb_in_s1[GM_SLOT_VALID_BIT] &&
      ((gm_btb_in_s1_type == GM_TYPE_COND) || (gm_btb_in_s1_type == GM_TYPE_JUMP) ||
       (gm_btb_in_s1_type == GM_TYPE_CALL));
  assign gm_btb_in_found = gm_btb_in_meta[GM_BTB_M_LOOK_BIT] &&
      (gm_btb_in_meta[GM_BTB_M_HIT_LSB+:2] != 2'b00);
  assign gm_btb_in_need = gm_ghm_trn_btb_rec[GM_TR_PDIV_BIT] && gm_btb_in_meta[GM_BTB_M_LOOK_BIT] &&
      (gm_btb_in_s0[GM_SLOT_VALID_BIT] || gm_btb_in_s1[GM_SLOT_VALID_BIT] ||
       (gm_ghm_trn_btb_rec[GM_TR_REACH_LSB+:GM_REACH_W] == GM_REACH_TAKEN));

  // a taken direct slot whose outcome or exit was wrong may carry a stale target, unless the
  // record saw the entry's target for it and found it right
  assign gm_btb_in_tgt_check = (((gm_btb_in_rexit == GM_EXIT_SLOT0) && gm_btb_in_s0_direct) ||
      ((gm_btb_in_rexit == GM_EXIT_SLOT1) && gm_btb_in_s1_direct)) &&
      (gm_ghm_trn_btb_rec[GM_TR_MISP_BIT] || (gm_btb_in_pexit != gm_btb_in_rexit)) &&
      !gm_ghm_trn_btb_rec[GM_TR_TGTOK_BIT];
  assign gm_btb_in_do_a = gm_btb_in_need && !(gm_btb_in_found && !gm_btb_in_tgt_check &&
      (gm_btb_in_meta[GM_BTB_M_DINFO_LSB+:GM_DINFO_W] == gm_btb_in_pdi));

  reg gm_btb_s0_direct_t_q;
  reg gm_btb_s1_direct_t_q;
  reg gm_btb_need_entry_t_q;
  reg gm_btb_do_a_t_q;

  // predecessor entry, from the last trained record when it was the predecessor
  reg gm_btb_pst_vld_t_q;
  reg [GM_VA_W-1:0] gm_btb_pst_pc_t_q;
  reg gm_btb_pst_has_t_q;
  reg gm_btb_pst_way_t_q;
  reg [ROW_W-1:0] gm_btb_pst_row_t_q;
  reg [1:0] gm_btb_pst_col_t_q;
  reg [GM_DINFO_W-1:0] gm_btb_pst_ftdi_t_q;
  reg gm_btb_pst_ftdiv_t_q;
  reg [2:0] gm_btb_pst_ways_t_q;

  reg gm_btb_pst_match_t_q;
  wire gm_btb_pst_match;

  wire gm_btb_p_meta_found;
  wire gm_btb_p_meta_way;
  wire gm_btb_p_has;
  wire gm_btb_p_way;
  wire [ROW_W-1:0] gm_btb_p_row;
  wire [1:0] gm_btb_p_col;
  wire [GM_DINFO_W-1:0] gm_btb_p_ftdi;
  wire gm_btb_p_ftdiv;
  wire [2:0] gm_btb_p_ways;

  assign gm_btb_pst_match = gm_btb_pst_match_t_q;
  assign gm_btb_p_meta_found = gm_btb_p_meta[GM_BTB_M_LOOK_BIT] &&
      (gm_btb_p_meta[GM_BTB_M_HIT_LSB+:2] != 2'b00);
  assign gm_btb_p_meta_way = !gm_btb_p_meta[GM_BTB_M_HIT_LSB];
  assign gm_btb_p_has = gm_btb_pst_match ? gm_btb_pst_has_t_q : gm_btb_p_meta_found;
  assign gm_btb_p_way = gm_btb_pst_match ? gm_btb_pst_way_t_q : gm_btb_p_meta_way;
  assign gm_btb_p_row = gm_btb_pst_match ? gm_btb_pst_row_t_q :
      gm_btb_p_meta_way ? gm_btb_p_meta[GM_BTB_M_ROW1_LSB+:ROW_W] :
      gm_btb_p_meta[GM_BTB_M_ROW0_LSB+:ROW_W];
  assign gm_btb_p_col = gm_btb_pst_match ? gm_btb_pst_col_t_q :
      gm_btb_p_meta_way ? gm_btb_p_meta[GM_BTB_M_COL1_LSB+:2] :
      gm_btb_p_meta[GM_BTB_M_COL0_LSB+:2];
  assign gm_btb_p_ftdi = gm_btb_pst_match ? gm_btb_pst_ftdi_t_q : gm_btb_p_rec_ftdi;
  assign gm_btb_p_ftdiv = gm_btb_pst_match ? gm_btb_pst_ftdiv_t_q : gm_btb_p_rec_ftdiv;
  assign gm_btb_p_ways = gm_btb_pst_match ? gm_btb_pst_ways_t_q : gm_btb_p_rec_ways;

  // way that holds the block's own entry
  reg  gm_btb_a_done_t_q;
  reg  gm_btb_a_way_t_q;
  wire gm_btb_c_way;

  assign gm_btb_c_way = gm_btb_a_done_t_q ? gm_btb_a_way_t_q : gm_btb_c_hitway;

  // predecessor update
  wire gm_btb_want_ftdi;
  wire gm_btb_want_way;
  wire gm_btb_do_b;
  wire gm_btb_p_exit_way;
  wire gm_btb_p_exit_ok;

  assign gm_btb_p_exit_ok = (gm_btb_p_exit == GM_EXIT_FALL) || (gm_btb_p_exit == GM_EXIT_SLOT0) ||
      (gm_btb_p_exit == GM_EXIT_SLOT1);
  assign gm_btb_p_exit_way = (gm_btb_p_exit == GM_EXIT_SLOT1) ? gm_btb_p_ways[GM_BTBE_WAY_SLOT1] :
      (gm_btb_p_exit == GM_EXIT_SLOT0) ? gm_btb_p_ways[GM_BTBE_WAY_SLOT0] :
      gm_btb_p_ways[GM_BTBE_WAY_FALL];

  assign gm_btb_want_ftdi = gm_btb_p_valid && (gm_btb_p_exit == GM_EXIT_FALL) && gm_btb_c_pdiv &&
      !(gm_btb_p_ftdiv && (gm_btb_p_ftdi == gm_btb_c_pdi));
  assign gm_btb_want_way = gm_btb_p_valid && gm_btb_need_entry_t_q && gm_btb_p_exit_ok &&
      (gm_btb_p_exit_way != gm_btb_c_way);
  assign gm_btb_do_b = gm_btb_p_has && (gm_btb_want_ftdi || gm_btb_want_way);

  // current operation
  wire gm_btb_in_b;
  wire gm_btb_active;
  wire [1:0] gm_btb_need;
  wire [ROW_W-1:0] gm_btb_op_row0;
  wire [ROW_W-1:0] gm_btb_op_row1;

  assign gm_btb_in_b = gm_btb_phase_t_q || !gm_btb_do_a_t_q;
  assign gm_btb_active = gm_btb_en && !gm_btb_flush && gm_btb_rec_vld_t_q &&
      (gm_btb_in_b ? gm_btb_do_b : gm_btb_do_a_t_q);
  assign gm_btb_need = gm_btb_in_b ? {gm_btb_p_way, !gm_btb_p_way} :
      !gm_btb_c_found ? 2'b11 : {gm_btb_c_hitway, !gm_btb_c_hitway};
  assign gm_btb_op_row0 = gm_btb_in_b ? gm_btb_p_row : gm_btb_c_row0;
  assign gm_btb_op_row1 = gm_btb_in_b ? gm_btb_p_row : gm_btb_c_row1;

  // read buffers and the pending write
  reg [1:0] gm_btb_issued_t_q;
  reg [1:0] gm_btb_have_t_q;
  reg [1:0] gm_btb_rv_t_q;
  reg [RB-1:0] gm_btb_buf0_t_q;
  reg [RB-1:0] gm_btb_buf1_t_q;
  reg gm_btb_w_vld_t_q;
  reg gm_btb_w_way_t_q;
  reg [ROW_W-1:0] gm_btb_w_row_t_q;
  reg [RB-1:0] gm_btb_w_data_t_q;
  reg [E_W-1:0] gm_btb_w_old_t_q;
  reg [1:0] gm_btb_w_col_t_q;
  wire [E_W-1:0] gm_btb_w_cols[0:GM_BTB_COLS-1];
  wire gm_btb_w_changed;

  // a merged row that changes nothing leaves the write register without a write
  genvar wc;
  generate
    for (wc = 0; wc < GM_BTB_COLS; wc = wc + 1) begin : g_w_cols
      assign gm_btb_w_cols[wc] = gm_btb_w_data_t_q[wc*E_W+:E_W];
    end
  endgenerate

  assign gm_btb_w_changed = gm_btb_w_cols[gm_btb_w_col_t_q] != gm_btb_w_old_t_q;


  // port schedule: prediction first, then the pending write, then reads. A read waits while
  // the write register holds its bank, so a record that follows another on the same row reads
  // the merged row back and needs no bypass around the RAM.
  wire gm_btb_steal;
  wire gm_btb_wr_bank;
  wire gm_btb_wr_go;
  wire [1:0] gm_btb_rd_go;

  assign gm_btb_steal = gm_ghm_trn_urgent && !gm_btb_restore;
  assign gm_btb_wr_bank = gm_btb_w_row_t_q[0];
  assign gm_btb_wr_go = gm_btb_en && !gm_btb_flush && gm_btb_w_vld_t_q && gm_btb_w_changed &&
      (gm_btb_steal ||
      !(gm_btb_pred_read[gm_btb_w_way_t_q] && (gm_btb_pred_bank[gm_btb_w_way_t_q] == gm_btb_wr_bank)));
  assign gm_btb_rd_go[0] = gm_btb_active && gm_btb_need[0] && !gm_btb_issued_t_q[0] &&
      !gm_btb_have_t_q[0] &&
      (gm_btb_steal || !(gm_btb_pred_read[0] && (gm_btb_pred_bank[0] == gm_btb_op_row0[0]))) &&
            !(gm_btb_w_vld_t_q && !gm_btb_w_way_t_q && (gm_btb_wr_bank == gm_btb_op_row0[0]));
  assign gm_btb_rd_go[1] = gm_btb_active && gm_btb_need[1] && !gm_btb_issued_t_q[1] &&
      !gm_btb_have_t_q[1] &&
      (gm_btb_steal || !(gm_btb_pred_read[1] && (gm_btb_pred_bank[1] == gm_btb_op_row1[0]))) &&
            !(gm_btb_w_vld_t_q && gm_btb_w_way_t_q && (gm_btb_wr_bank == gm_btb_op_row1[0]));
  assign gm_btb_stole[0] = gm_btb_pred_read[0] &&
      ((gm_btb_rd_go[0] && (gm_btb_op_row0[0] == gm_btb_pred_bank[0])) ||
       (gm_btb_wr_go && !gm_btb_w_way_t_q && (gm_btb_wr_bank == gm_btb_pred_bank[0])));
  assign gm_btb_stole[1] = gm_btb_pred_read[1] &&
      ((gm_btb_rd_go[1] && (gm_btb_op_row1[0] == gm_btb_pred_bank[1])) ||
       (gm_btb_wr_go && gm_btb_w_way_t_q && (gm_btb_wr_bank == gm_btb_pred_bank[1])));

  // row merge and way choice
  reg gm_btb_rr_t_q;
  wire gm_btb_pm;
  wire gm_btb_m_way;
  wire gm_btb_m_alloc;
  wire [E_W-1:0] gm_btb_m_old;
  wire [E_W-1:0] gm_btb_m_new;
  wire [1:0] gm_btb_m_col;
  wire [RB-1:0] gm_btb_m_row;

  gm_btb_merge u_merge (
      .gm_cfg_part_en(gm_cfg_part_en),
      .gm_btb_buf0(gm_btb_buf0_t_q),
      .gm_btb_buf1(gm_btb_buf1_t_q),
      .gm_btb_rv(gm_btb_rv_t_q),
      .gm_btb_in_b(gm_btb_in_b),
      .gm_btb_need(gm_btb_need),
      .gm_btb_p_col(gm_btb_p_col),
      .gm_btb_c_col0(gm_btb_c_col0),
      .gm_btb_c_col1(gm_btb_c_col1),
      .gm_btb_c_owner(gm_btb_c_owner),
      .gm_btb_c_tag(gm_btb_c_tag),
      .gm_btb_p_tag(gm_btb_p_tag),
      .gm_btb_p_way(gm_btb_p_way),
      .gm_btb_c_found(gm_btb_c_found),
      .gm_btb_c_hitway(gm_btb_c_hitway),
      .gm_btb_rr(gm_btb_rr_t_q),
      .gm_btb_pc_hi(gm_btb_c_pc[GM_VA_W-1:21]),
      .gm_btb_c_tgt0(gm_btb_c_tgt0),
      .gm_btb_c_tgt1(gm_btb_c_tgt1),
      .gm_btb_c_pdi(gm_btb_c_pdi),
      .gm_btb_s0_direct(gm_btb_s0_direct_t_q),
      .gm_btb_s1_direct(gm_btb_s1_direct_t_q),
      .gm_btb_p_exit(gm_btb_p_exit),
      .gm_btb_c_way(gm_btb_c_way),
      .gm_btb_want_ftdi(gm_btb_want_ftdi),
      .gm_btb_want_way(gm_btb_want_way),
      .gm_btb_pm(gm_btb_pm),
      .gm_btb_m_way(gm_btb_m_way),
      .gm_btb_m_alloc(gm_btb_m_alloc),
      .gm_btb_m_old(gm_btb_m_old),
      .gm_btb_m_new(gm_btb_m_new),
      .gm_btb_m_col(gm_btb_m_col),
      .gm_btb_m_row(gm_btb_m_row)
  );

  wire gm_btb_merge;

  wire gm_btb_skip_done;
  wire gm_btb_done;
  wire gm_btb_accept;

  // a merge waits for an empty write register, which keeps the late advance away from the
  // merged row
  assign gm_btb_merge = gm_btb_active && ((gm_btb_have_t_q & gm_btb_need) == gm_btb_need) &&
      !gm_btb_w_vld_t_q;

  // the predecessor's way bit is checked against the way the own-entry merge chose, in a cycle
  // of its own, so a record whose entry stayed in its way needs no predecessor operation
  assign gm_btb_skip_done = gm_btb_rec_vld_t_q && gm_btb_in_b && !gm_btb_do_b;
  assign gm_btb_done = gm_btb_skip_done || (gm_btb_merge && gm_btb_in_b);

  // a record is taken only when the previous one finished without a merge, so ready never
  // depends on the prediction side's advance
  assign gm_btb_trn_ready = !gm_btb_en || !gm_btb_rec_vld_t_q || gm_btb_skip_done;
  assign gm_btb_accept = gm_ghm_trn_btb_valid && gm_btb_trn_ready && gm_btb_en && !gm_btb_flush;

  // the predecessor check is made as a record is taken, against the state its predecessor
  // leaves, to keep the address compare out of the merge path
  wire gm_btb_in_match;

  assign gm_btb_in_match = gm_btb_skip_done ? (gm_btb_c_pc == gm_btb_in_p_pc) :
      (gm_btb_pst_vld_t_q && (gm_btb_pst_pc_t_q == gm_btb_in_p_pc));

  // state of the block's own entry once its record is done
  reg gm_btb_a_ftdiv_t_q;
  reg [GM_DINFO_W-1:0] gm_btb_a_ftdi_t_q;
  reg [2:0] gm_btb_a_ways_t_q;
  reg gm_btb_n_has;
  reg gm_btb_n_way;
  reg [ROW_W-1:0] gm_btb_n_row;
  reg [1:0] gm_btb_n_col;
  reg gm_btb_n_ftdiv;
  reg [GM_DINFO_W-1:0] gm_btb_n_ftdi;
  reg [2:0] gm_btb_n_ways;

  always @* begin
    gm_btb_n_has   = gm_btb_need_entry_t_q || gm_btb_c_found;
    gm_btb_n_way   = gm_btb_c_hitway;
    gm_btb_n_ftdiv = gm_btb_c_ftdiv;
    gm_btb_n_ftdi  = gm_btb_c_ftdi;
    gm_btb_n_ways  = gm_btb_c_ways;
    if (gm_btb_merge && !gm_btb_in_b) begin
      gm_btb_n_way   = gm_btb_m_way;
      gm_btb_n_ftdiv = gm_btb_m_new[GM_BTBE_FTDI_VALID_BIT];
      gm_btb_n_ftdi  = gm_btb_m_new[GM_BTBE_FTDI_LSB+:GM_DINFO_W];
      gm_btb_n_ways  = gm_btb_m_new[GM_BTBE_WAYS_LSB+:3];
    end else if (gm_btb_a_done_t_q) begin
      gm_btb_n_way   = gm_btb_a_way_t_q;
      gm_btb_n_ftdiv = gm_btb_a_ftdiv_t_q;
      gm_btb_n_ftdi  = gm_btb_a_ftdi_t_q;
      gm_btb_n_ways  = gm_btb_a_ways_t_q;
    end
    gm_btb_n_row = gm_btb_n_way ? gm_btb_c_row1 : gm_btb_c_row0;
    gm_btb_n_col = gm_btb_n_way ? gm_btb_c_col1 : gm_btb_c_col0;

    // a one-block loop updates its own entry as the predecessor
    if (gm_btb_merge && gm_btb_in_b && gm_btb_pm && (gm_btb_p_way == gm_btb_n_way) &&
        (gm_btb_p_row == gm_btb_n_row) && (gm_btb_p_col == gm_btb_n_col)) begin
      gm_btb_n_ftdiv = gm_btb_m_new[GM_BTBE_FTDI_VALID_BIT];
      gm_btb_n_ftdi  = gm_btb_m_new[GM_BTBE_FTDI_LSB+:GM_DINFO_W];
      gm_btb_n_ways  = gm_btb_m_new[GM_BTBE_WAYS_LSB+:3];
    end
  end

  // record and operation state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_btb_rec_vld_t_q <= 1'b0;
      gm_btb_phase_t_q <= 1'b0;
      gm_btb_issued_t_q <= 2'b00;
      gm_btb_have_t_q <= 2'b00;
      gm_btb_a_done_t_q <= 1'b0;
      gm_btb_a_way_t_q <= 1'b0;
      gm_btb_rr_t_q <= 1'b0;
      gm_btb_w_vld_t_q <= 1'b0;
      gm_btb_pst_vld_t_q <= 1'b0;
      gm_btb_s0_direct_t_q <= 1'b0;
      gm_btb_s1_direct_t_q <= 1'b0;
      gm_btb_need_entry_t_q <= 1'b0;
      gm_btb_do_a_t_q <= 1'b0;
      gm_btb_pst_match_t_q <= 1'b0;
    end else if (gm_btb_flush || !gm_btb_en) begin
      gm_btb_rec_vld_t_q <= 1'b0;
      gm_btb_phase_t_q <= 1'b0;
      gm_btb_issued_t_q <= 2'b00;
      gm_btb_have_t_q <= 2'b00;
      gm_btb_a_done_t_q <= 1'b0;
      gm_btb_w_vld_t_q <= 1'b0;
      gm_btb_pst_vld_t_q <= 1'b0;
      gm_btb_pst_match_t_q <= 1'b0;
    end else begin
      gm_btb_issued_t_q <= gm_btb_rd_go;
      if (gm_btb_merge) begin
        gm_btb_have_t_q <= 2'b00;
      end else begin
        gm_btb_have_t_q <= (gm_btb_have_t_q | gm_btb_issued_t_q) & gm_btb_need;
      end

      if (gm_btb_merge && !gm_btb_in_b) begin
        gm_btb_a_done_t_q <= 1'b1;
        gm_btb_a_way_t_q  <= gm_btb_m_way;
        gm_btb_phase_t_q  <= 1'b1;
        if (gm_btb_m_alloc && gm_btb_m_way == gm_btb_rr_t_q) begin
          gm_btb_rr_t_q <= !gm_btb_rr_t_q;
        end
      end

      if (gm_btb_merge) begin
        gm_btb_w_vld_t_q <= 1'b1;
      end else if (gm_btb_wr_go || !gm_btb_w_changed) begin
        gm_btb_w_vld_t_q <= 1'b0;
      end

      if (gm_btb_done) begin
        gm_btb_pst_vld_t_q <= 1'b1;
      end

      if (gm_btb_accept) begin
        gm_btb_pst_match_t_q <= gm_btb_in_match;
        gm_btb_s0_direct_t_q <= gm_btb_in_s0_direct;
        gm_btb_s1_direct_t_q <= gm_btb_in_s1_direct;
        gm_btb_need_entry_t_q <= gm_btb_in_need;
        gm_btb_do_a_t_q <= gm_btb_in_do_a;
        gm_btb_rec_vld_t_q <= 1'b1;
        gm_btb_phase_t_q <= 1'b0;
        gm_btb_a_done_t_q <= 1'b0;
      end else if (gm_btb_done) begin
        gm_btb_rec_vld_t_q <= 1'b0;
        gm_btb_phase_t_q   <= 1'b0;
        gm_btb_a_done_t_q  <= 1'b0;
      end
    end
  end

  // data registers, qualified by the control flops above
  always @(posedge clk) begin
    if (gm_btb_accept) begin
      gm_btb_rec_t_q <= gm_ghm_trn_btb_rec;
    end

    if (gm_btb_issued_t_q[0]) begin
      gm_btb_buf0_t_q  <= gm_btb_op_row0[0] ? gm_btb_rdata[RB+:RB] : gm_btb_rdata[0+:RB];
      gm_btb_rv_t_q[0] <= gm_btb_rowv0[gm_btb_op_row0];
    end
    if (gm_btb_issued_t_q[1]) begin
      gm_btb_buf1_t_q  <= gm_btb_op_row1[0] ? gm_btb_rdata[3*RB+:RB] : gm_btb_rdata[2*RB+:RB];
      gm_btb_rv_t_q[1] <= gm_btb_rowv1[gm_btb_op_row1];
    end

    if (gm_btb_merge) begin
      gm_btb_w_way_t_q  <= gm_btb_m_way;
      gm_btb_w_row_t_q  <= gm_btb_m_way ? gm_btb_op_row1 : gm_btb_op_row0;
      gm_btb_w_data_t_q <= gm_btb_m_row;
      gm_btb_w_old_t_q  <= gm_btb_m_old;
      gm_btb_w_col_t_q  <= gm_btb_m_col;
    end

    if (gm_btb_merge && !gm_btb_in_b) begin
      gm_btb_a_ftdiv_t_q <= gm_btb_m_new[GM_BTBE_FTDI_VALID_BIT];
      gm_btb_a_ftdi_t_q  <= gm_btb_m_new[GM_BTBE_FTDI_LSB+:GM_DINFO_W];
      gm_btb_a_ways_t_q  <= gm_btb_m_new[GM_BTBE_WAYS_LSB+:3];
    end

    if (gm_btb_done) begin
      gm_btb_pst_pc_t_q <= gm_btb_c_pc;
      gm_btb_pst_has_t_q <= gm_btb_n_has;
      gm_btb_pst_way_t_q <= gm_btb_n_way;
      gm_btb_pst_row_t_q <= gm_btb_n_row;
      gm_btb_pst_col_t_q <= gm_btb_n_col;
      gm_btb_pst_ftdi_t_q <= gm_btb_n_ftdi;
      gm_btb_pst_ftdiv_t_q <= gm_btb_n_ftdiv;
      gm_btb_pst_ways_t_q <= gm_btb_n_ways;
    end
  end

  // ports
  assign gm_btb_trn_rd_go   = gm_btb_rd_go;
  assign gm_btb_trn_rd_row0 = gm_btb_op_row0;
  assign gm_btb_trn_rd_row1 = gm_btb_op_row1;
  assign gm_btb_trn_wr_go   = gm_btb_wr_go;
  assign gm_btb_trn_wr_way  = gm_btb_w_way_t_q;
  assign gm_btb_trn_wr_row  = gm_btb_w_row_t_q;
  assign gm_btb_trn_wr_data = gm_btb_w_data_t_q;

endmodule
