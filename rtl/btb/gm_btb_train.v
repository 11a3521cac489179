module gm_btb_train (
    clk,
    rst_n,
    gm_btb_en,
    gm_btb_flush,
    gm_cfg_part_en,
    gm_ghm_trn_urgent,
    gm_btb_restore,
    gm_iag_rdr_valid,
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
  localparam integer RB = GM_BTB_ROW_BITS;
  localparam integer OPQ_DEPTH = GM_BTB_OPQ_DEPTH;
  localparam integer OPQ_PTR_W = $clog2(OPQ_DEPTH);
  localparam integer OPQ_CNT_W = OPQ_PTR_W + 1;
  localparam integer OPQ_HALF = OPQ_DEPTH / 2;
  localparam integer WQ_CNT_W = $clog2(GM_BTB_WQ_DEPTH) + 1;

  // operation fields
  localparam integer OP_B_BIT = 0;
  localparam integer OP_NEED_LSB = OP_B_BIT + 1;
  localparam integer OP_ROW0_LSB = OP_NEED_LSB + 2;
  localparam integer OP_ROW1_LSB = OP_ROW0_LSB + ROW_W;
  localparam integer OP_COL0_LSB = OP_ROW1_LSB + ROW_W;
  localparam integer OP_COL1_LSB = OP_COL0_LSB + 2;
  localparam integer OP_OWNER_LSB = OP_COL1_LSB + 2;
  localparam integer OP_TAG_LSB = OP_OWNER_LSB + GM_OWNER_W;
  localparam integer OP_FOUND_BIT = OP_TAG_LSB + GM_BTB_TAG_W;
  localparam integer OP_HITWAY_BIT = OP_FOUND_BIT + 1;
  localparam integer OP_PDI_LSB = OP_HITWAY_BIT + 1;
  localparam integer OP_T0_LSB = OP_PDI_LSB + GM_DINFO_W;
  localparam integer OP_T1_LSB = OP_T0_LSB + GM_BTBT_W;
  localparam integer OP_S0D_BIT = OP_T1_LSB + GM_BTBT_W;
  localparam integer OP_S1D_BIT = OP_S0D_BIT + 1;
  localparam integer OP_EXIT_LSB = OP_S1D_BIT + 1;
  localparam integer OP_SET_FTDI_BIT = OP_EXIT_LSB + GM_EXIT_W;
  localparam integer OP_SET_WAY_BIT = OP_SET_FTDI_BIT + 1;
  localparam integer OP_CWAY_BIT = OP_SET_WAY_BIT + 1;
  localparam integer OP_CWAY_A_BIT = OP_CWAY_BIT + 1;
  localparam integer OP_W = OP_CWAY_A_BIT + 1;

  input clk;
  input rst_n;
  input gm_btb_en;
  input gm_btb_flush;
  input gm_cfg_part_en;
  input gm_ghm_trn_urgent;
  input gm_btb_restore;
  input gm_iag_rdr_valid;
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

  wire gm_btb_run;

  assign gm_btb_run = gm_btb_en && !gm_btb_flush;

  // record fields
  wire [GM_VA_W-1:0] gm_btb_in_pc;
  wire [GM_DINFO_W-1:0] gm_btb_in_pdi;
  wire gm_btb_in_pdiv;
  wire [GM_BTB_META_W-1:0] gm_btb_in_meta;
  wire [GM_EXIT_W-1:0] gm_btb_in_rexit;
  wire [GM_EXIT_W-1:0] gm_btb_in_pexit;
  wire [GM_OWNER_W-1:0] gm_btb_in_owner;
  wire [GM_VA_W-1:1] gm_btb_in_tgt0;
  wire [GM_VA_W-1:1] gm_btb_in_tgt1;
  wire gm_btb_in_p_valid;
  wire [GM_VA_W-1:0] gm_btb_in_p_pc;
  wire [GM_EXIT_W-1:0] gm_btb_in_p_exit;
  wire [2:0] gm_btb_in_p_ways;
  wire [GM_BTB_META_W-1:0] gm_btb_in_p_meta;
  wire [GM_DINFO_W-1:0] gm_btb_in_p_ftdi;
  wire gm_btb_in_p_ftdiv;

  assign gm_btb_in_pc = gm_ghm_trn_btb_rec[GM_TR_PC_LSB+:GM_VA_W];
  assign gm_btb_in_pdi = gm_ghm_trn_btb_rec[GM_TR_PDI_LSB+:GM_DINFO_W];
  assign gm_btb_in_pdiv = gm_ghm_trn_btb_rec[GM_TR_PDIV_BIT];
  assign gm_btb_in_meta = gm_ghm_trn_btb_rec[GM_TR_BTBM_LSB+:GM_BTB_META_W];
  assign gm_btb_in_rexit = gm_ghm_trn_btb_rec[GM_TR_REXIT_LSB+:GM_EXIT_W];
  assign gm_btb_in_pexit = gm_ghm_trn_btb_rec[GM_TR_PEXIT_LSB+:GM_EXIT_W];
  assign gm_btb_in_owner = gm_ghm_trn_btb_rec[GM_TR_OWNER_LSB+:GM_OWNER_W];
  assign gm_btb_in_tgt0 = gm_ghm_trn_btb_rec[GM_TR_TGT0_LSB+1+:GM_VA_W-1];
  assign gm_btb_in_tgt1 = gm_ghm_trn_btb_rec[GM_TR_TGT1_LSB+1+:GM_VA_W-1];
  assign gm_btb_in_p_valid = gm_ghm_trn_btb_rec[GM_TR_PREVV_BIT];
  assign gm_btb_in_p_pc = gm_ghm_trn_btb_rec[GM_TR_PREV_PC_LSB+:GM_VA_W];
  assign gm_btb_in_p_exit = gm_ghm_trn_btb_rec[GM_TR_PREV_EXIT_LSB+:GM_EXIT_W];
  assign gm_btb_in_p_ways = gm_ghm_trn_btb_rec[GM_TR_PREV_WAYS_LSB+:3];
  assign gm_btb_in_p_meta = gm_ghm_trn_btb_rec[GM_TR_PREV_BTBM_LSB+:GM_BTB_META_W];
  assign gm_btb_in_p_ftdi = gm_ghm_trn_btb_rec[GM_TR_PREV_FTDI_LSB+:GM_DINFO_W];
  assign gm_btb_in_p_ftdiv = gm_ghm_trn_btb_rec[GM_TR_PREV_FTDIV_BIT];

  // own-entry decision
  wire [GM_SLOT_W-1:0] gm_btb_in_s0;
  wire [GM_SLOT_W-1:0] gm_btb_in_s1;
  wire [GM_TYPE_W-1:0] gm_btb_in_s0_type;
  wire [GM_TYPE_W-1:0] gm_btb_in_s1_type;
  wire gm_btb_in_s0_direct;
  wire gm_btb_in_s1_direct;
  wire gm_btb_in_found;
  wire gm_btb_in_hitway;
  wire gm_btb_in_need;
  wire gm_btb_in_tgt_check;
  wire gm_btb_in_do_a;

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
  assign gm_btb_in_hitway = !gm_btb_in_meta[GM_BTB_M_HIT_LSB];
  assign gm_btb_in_need = gm_btb_in_pdiv && gm_btb_in_meta[GM_BTB_M_LOOK_BIT] &&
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

  // stored targets
  wire [ GM_VA_W-22:0] gm_btb_in_hi;
  wire [ GM_VA_W-22:0] gm_btb_in_hi_up;
  wire [ GM_VA_W-22:0] gm_btb_in_hi_down;
  wire [GM_BTBT_W-1:0] gm_btb_in_t0_enc;
  wire [GM_BTBT_W-1:0] gm_btb_in_t1_enc;

  assign gm_btb_in_hi = gm_btb_in_pc[GM_VA_W-1:21];
  assign gm_btb_in_hi_up = gm_btb_in_hi + 1'b1;
  assign gm_btb_in_hi_down = gm_btb_in_hi - 1'b1;
  assign gm_btb_in_t0_enc[GM_BTB_T_REGION_LSB+:2] =
      (gm_btb_in_tgt0[GM_VA_W-1:21] == gm_btb_in_hi_up) ? GM_REGION_UP :
      (gm_btb_in_tgt0[GM_VA_W-1:21] == gm_btb_in_hi_down) ? GM_REGION_DOWN : GM_REGION_SAME;
  assign gm_btb_in_t1_enc[GM_BTB_T_REGION_LSB+:2] =
      (gm_btb_in_tgt1[GM_VA_W-1:21] == gm_btb_in_hi_up) ? GM_REGION_UP :
      (gm_btb_in_tgt1[GM_VA_W-1:21] == gm_btb_in_hi_down) ? GM_REGION_DOWN : GM_REGION_SAME;
  assign gm_btb_in_t0_enc[GM_BTB_T_LOW_LSB+:GM_BTBT_LOW_W] = gm_btb_in_tgt0[GM_BTBT_LOW_W:1];
  assign gm_btb_in_t1_enc[GM_BTB_T_LOW_LSB+:GM_BTBT_LOW_W] = gm_btb_in_tgt1[GM_BTBT_LOW_W:1];

  // predecessor decision. The entry state the lookup of the predecessor saw may be older than
  // training that followed it, so a predecessor whose own operation is the one just taken is
  // always updated, and its way is found by tag when its lookup missed.
  reg gm_btb_last_a_t0_q;
  reg [GM_VA_W-1:0] gm_btb_last_pc_t0_q;
  wire gm_btb_in_p_found;
  wire gm_btb_in_p_hitway;
  wire gm_btb_in_p_last;
  wire gm_btb_in_p_exit_ok;
  wire gm_btb_in_p_exit_way;
  wire gm_btb_in_set_ftdi;
  wire gm_btb_in_set_way;
  wire gm_btb_in_want_ftdi;
  wire gm_btb_in_tie;
  wire gm_btb_in_want_way;
  wire gm_btb_in_do_b;

  assign gm_btb_in_p_found = gm_btb_in_p_meta[GM_BTB_M_LOOK_BIT] &&
      (gm_btb_in_p_meta[GM_BTB_M_HIT_LSB+:2] != 2'b00);
  assign gm_btb_in_p_hitway = !gm_btb_in_p_meta[GM_BTB_M_HIT_LSB];
  assign gm_btb_in_p_last = gm_btb_last_a_t0_q && (gm_btb_last_pc_t0_q == gm_btb_in_p_pc);
  assign gm_btb_in_p_exit_ok = (gm_btb_in_p_exit == GM_EXIT_FALL) ||
      (gm_btb_in_p_exit == GM_EXIT_SLOT0) || (gm_btb_in_p_exit == GM_EXIT_SLOT1);
  assign gm_btb_in_p_exit_way = (gm_btb_in_p_exit == GM_EXIT_SLOT1) ?
      gm_btb_in_p_ways[GM_BTBE_WAY_SLOT1] : (gm_btb_in_p_exit == GM_EXIT_SLOT0) ?
      gm_btb_in_p_ways[GM_BTBE_WAY_SLOT0] : gm_btb_in_p_ways[GM_BTBE_WAY_FALL];
  assign gm_btb_in_set_ftdi = gm_btb_in_p_valid && (gm_btb_in_p_exit == GM_EXIT_FALL) &&
      gm_btb_in_pdiv;
  assign gm_btb_in_set_way = gm_btb_in_p_valid && gm_btb_in_need && gm_btb_in_p_exit_ok;
  assign gm_btb_in_want_ftdi = gm_btb_in_set_ftdi && (gm_btb_in_p_last ||
      !(gm_btb_in_p_ftdiv && (gm_btb_in_p_ftdi == gm_btb_in_pdi)));
  // Final selection reads the way bit only when both ways match the block, so only such a
  // record asks for a write. The bit then names the way whose entry training keeps.
  assign gm_btb_in_tie = gm_btb_in_found && (gm_btb_in_meta[GM_BTB_M_HIT_LSB+:2] == 2'b11);
  assign gm_btb_in_want_way = gm_btb_in_set_way && gm_btb_in_tie &&
      (gm_btb_in_p_last || (gm_btb_in_p_exit_way != gm_btb_in_hitway));
  assign gm_btb_in_do_b = gm_btb_in_p_valid && (gm_btb_in_p_found || gm_btb_in_p_last) &&
      (gm_btb_in_want_ftdi || gm_btb_in_want_way);

  // operations
  wire [OP_W-1:0] gm_btb_in_op_a;
  wire [OP_W-1:0] gm_btb_in_op_b;

  assign gm_btb_in_op_a[OP_B_BIT] = 1'b0;
  assign gm_btb_in_op_a[OP_NEED_LSB+:2] = !gm_btb_in_found ? 2'b11 :
      {gm_btb_in_hitway, !gm_btb_in_hitway};
  assign gm_btb_in_op_a[OP_ROW0_LSB+:ROW_W] = gm_btb_in_meta[GM_BTB_M_ROW0_LSB+:ROW_W];
  assign gm_btb_in_op_a[OP_ROW1_LSB+:ROW_W] = gm_btb_in_meta[GM_BTB_M_ROW1_LSB+:ROW_W];
  assign gm_btb_in_op_a[OP_COL0_LSB+:2] = gm_btb_in_meta[GM_BTB_M_COL0_LSB+:2];
  assign gm_btb_in_op_a[OP_COL1_LSB+:2] = gm_btb_in_meta[GM_BTB_M_COL1_LSB+:2];
  assign gm_btb_in_op_a[OP_OWNER_LSB+:GM_OWNER_W] = gm_btb_in_owner;
  assign gm_btb_in_op_a[OP_TAG_LSB+:GM_BTB_TAG_W] =
      gm_btb_in_pc[GM_BTB_TAG_LO_LSB+:GM_BTB_TAG_W] ^ gm_btb_in_pc[GM_BTB_TAG_HI_LSB+:GM_BTB_TAG_W];
  assign gm_btb_in_op_a[OP_FOUND_BIT] = gm_btb_in_found;
  assign gm_btb_in_op_a[OP_HITWAY_BIT] = gm_btb_in_hitway;
  assign gm_btb_in_op_a[OP_PDI_LSB+:GM_DINFO_W] = gm_btb_in_pdi;
  assign gm_btb_in_op_a[OP_T0_LSB+:GM_BTBT_W] = gm_btb_in_t0_enc;
  assign gm_btb_in_op_a[OP_T1_LSB+:GM_BTBT_W] = gm_btb_in_t1_enc;
  assign gm_btb_in_op_a[OP_S0D_BIT] = gm_btb_in_s0_direct;
  assign gm_btb_in_op_a[OP_S1D_BIT] = gm_btb_in_s1_direct;
  assign gm_btb_in_op_a[OP_EXIT_LSB+:GM_EXIT_W] = GM_EXIT_FALL;
  assign gm_btb_in_op_a[OP_SET_FTDI_BIT] = 1'b0;
  assign gm_btb_in_op_a[OP_SET_WAY_BIT] = 1'b0;
  assign gm_btb_in_op_a[OP_CWAY_BIT] = 1'b0;
  assign gm_btb_in_op_a[OP_CWAY_A_BIT] = 1'b0;

  // the way of the block's own entry is known here when its lookup hit, else the own-entry
  // operation just before chooses it
  assign gm_btb_in_op_b[OP_B_BIT] = 1'b1;
  assign gm_btb_in_op_b[OP_NEED_LSB+:2] = !gm_btb_in_p_found ? 2'b11 :
      {gm_btb_in_p_hitway, !gm_btb_in_p_hitway};
  assign gm_btb_in_op_b[OP_ROW0_LSB+:ROW_W] = gm_btb_in_p_meta[GM_BTB_M_ROW0_LSB+:ROW_W];
  assign gm_btb_in_op_b[OP_ROW1_LSB+:ROW_W] = gm_btb_in_p_meta[GM_BTB_M_ROW1_LSB+:ROW_W];
  assign gm_btb_in_op_b[OP_COL0_LSB+:2] = gm_btb_in_p_meta[GM_BTB_M_COL0_LSB+:2];
  assign gm_btb_in_op_b[OP_COL1_LSB+:2] = gm_btb_in_p_meta[GM_BTB_M_COL1_LSB+:2];
  assign gm_btb_in_op_b[OP_OWNER_LSB+:GM_OWNER_W] = gm_btb_in_owner;
  assign gm_btb_in_op_b[OP_TAG_LSB+:GM_BTB_TAG_W] =
      gm_btb_in_p_pc[GM_BTB_TAG_LO_LSB+:GM_BTB_TAG_W] ^
      gm_btb_in_p_pc[GM_BTB_TAG_HI_LSB+:GM_BTB_TAG_W];
  assign gm_btb_in_op_b[OP_FOUND_BIT] = gm_btb_in_p_found;
  assign gm_btb_in_op_b[OP_HITWAY_BIT] = gm_btb_in_p_hitway;
  assign gm_btb_in_op_b[OP_PDI_LSB+:GM_DINFO_W] = gm_btb_in_pdi;
  assign gm_btb_in_op_b[OP_T0_LSB+:GM_BTBT_W] = gm_btb_in_t0_enc;
  assign gm_btb_in_op_b[OP_T1_LSB+:GM_BTBT_W] = gm_btb_in_t1_enc;
  assign gm_btb_in_op_b[OP_S0D_BIT] = 1'b0;
  assign gm_btb_in_op_b[OP_S1D_BIT] = 1'b0;
  assign gm_btb_in_op_b[OP_EXIT_LSB+:GM_EXIT_W] = gm_btb_in_p_exit;
  assign gm_btb_in_op_b[OP_SET_FTDI_BIT] = gm_btb_in_set_ftdi;
  assign gm_btb_in_op_b[OP_SET_WAY_BIT] = gm_btb_in_set_way;
  assign gm_btb_in_op_b[OP_CWAY_BIT] = gm_btb_in_hitway;
  assign gm_btb_in_op_b[OP_CWAY_A_BIT] = !gm_btb_in_found && gm_btb_in_set_way;

  // operation queue, written with up to two operations per record
  reg [OP_W-1:0] gm_btb_opq_t0_q[0:OPQ_DEPTH-1];
  reg [OPQ_PTR_W-1:0] gm_btb_opq_head_t0_q;
  reg [OPQ_PTR_W-1:0] gm_btb_opq_tail_t0_q;
  reg [OPQ_CNT_W-1:0] gm_btb_opq_count_t0_q;
  wire gm_btb_accept;
  wire gm_btb_push_a;
  wire gm_btb_push_b;
  wire [OPQ_PTR_W-1:0] gm_btb_tail_b;
  wire [1:0] gm_btb_pushes;
  wire gm_btb_issue;

  // room for both operations of a record is kept, so ready is a flop compare and never
  // depends on this cycle's ports
  assign gm_btb_trn_ready = !gm_btb_en || (gm_btb_opq_count_t0_q <= OPQ_DEPTH[OPQ_CNT_W-1:0] - 2);
  assign gm_btb_accept = gm_ghm_trn_btb_valid && gm_btb_trn_ready && gm_btb_run;
  assign gm_btb_push_a = gm_btb_accept && gm_btb_in_do_a;
  assign gm_btb_push_b = gm_btb_accept && gm_btb_in_do_b;
  assign gm_btb_tail_b = gm_btb_opq_tail_t0_q + {{(OPQ_PTR_W - 1) {1'b0}}, gm_btb_push_a};
  assign gm_btb_pushes = {1'b0, gm_btb_push_a} + {1'b0, gm_btb_push_b};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_btb_opq_head_t0_q <= {OPQ_PTR_W{1'b0}};
      gm_btb_opq_tail_t0_q <= {OPQ_PTR_W{1'b0}};
      gm_btb_opq_count_t0_q <= {OPQ_CNT_W{1'b0}};
      gm_btb_last_a_t0_q <= 1'b0;
    end else if (!gm_btb_run) begin
      gm_btb_opq_head_t0_q <= {OPQ_PTR_W{1'b0}};
      gm_btb_opq_tail_t0_q <= {OPQ_PTR_W{1'b0}};
      gm_btb_opq_count_t0_q <= {OPQ_CNT_W{1'b0}};
      gm_btb_last_a_t0_q <= 1'b0;
    end else begin
      if (gm_btb_issue) begin
        gm_btb_opq_head_t0_q <= gm_btb_opq_head_t0_q + 1'b1;
      end
      gm_btb_opq_tail_t0_q <= gm_btb_tail_b + {{(OPQ_PTR_W - 1) {1'b0}}, gm_btb_push_b};
      gm_btb_opq_count_t0_q <= gm_btb_opq_count_t0_q + {{(OPQ_CNT_W - 2) {1'b0}}, gm_btb_pushes} -
          {{(OPQ_CNT_W - 1) {1'b0}}, gm_btb_issue};
      if (gm_btb_accept) begin
        gm_btb_last_a_t0_q <= gm_btb_in_do_a;
      end
    end
  end

  always @(posedge clk) begin
    if (gm_btb_push_a) begin
      gm_btb_opq_t0_q[gm_btb_opq_tail_t0_q] <= gm_btb_in_op_a;
    end
    if (gm_btb_push_b) begin
      gm_btb_opq_t0_q[gm_btb_tail_b] <= gm_btb_in_op_b;
    end
    if (gm_btb_accept) begin
      gm_btb_last_pc_t0_q <= gm_btb_in_pc;
    end
  end

  // issue from the queue head: every read of an operation goes in one cycle
  wire [OP_W-1:0] gm_btb_h_op;
  wire [1:0] gm_btb_h_need;
  wire [ROW_W-1:0] gm_btb_h_row0;
  wire [ROW_W-1:0] gm_btb_h_row1;
  reg gm_btb_r_vld_t1_q;
  reg gm_btb_c_vld_t2_q;
  wire [WQ_CNT_W-1:0] gm_btb_wq_count;
  wire gm_btb_wq_way;
  wire [ROW_W-1:0] gm_btb_wq_row;
  wire [RB-1:0] gm_btb_wq_data;
  wire gm_btb_steal;
  wire gm_btb_wr_bank;
  wire gm_btb_wr_go;
  wire [1:0] gm_btb_bank_free;
  wire gm_btb_room;
  wire [WQ_CNT_W+1:0] gm_btb_claims;

  assign gm_btb_h_op   = gm_btb_opq_t0_q[gm_btb_opq_head_t0_q];
  assign gm_btb_h_need = gm_btb_h_op[OP_NEED_LSB+:2];
  assign gm_btb_h_row0 = gm_btb_h_op[OP_ROW0_LSB+:ROW_W];
  assign gm_btb_h_row1 = gm_btb_h_op[OP_ROW1_LSB+:ROW_W];

  // The queue in gm_ghm sees no wait once a record is here, so an operation that waits on a
  // bank the prediction keeps reading counts its own wait and takes the port after the same
  // 31 cycles that make the queue urgent.
  reg [GM_BTB_WAIT_W-1:0] gm_btb_wait_t0_q;
  wire gm_btb_waiting;
  wire gm_btb_starved;
  wire gm_btb_held;

  assign gm_btb_starved = &gm_btb_wait_t0_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_btb_wait_t0_q <= {GM_BTB_WAIT_W{1'b0}};
    end else if (!gm_btb_waiting) begin
      gm_btb_wait_t0_q <= {GM_BTB_WAIT_W{1'b0}};
    end else if (!gm_btb_starved) begin
      gm_btb_wait_t0_q <= gm_btb_wait_t0_q + 1'b1;
    end
  end

  // operations held here also wait out the restart window that holds urgent records back
  reg [GM_BTB_QUIET_W-1:0] gm_btb_quiet_t0_q;
  wire gm_btb_quiet;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_btb_quiet_t0_q <= {GM_BTB_QUIET_W{1'b0}};
    end else if (gm_iag_rdr_valid) begin
      gm_btb_quiet_t0_q <= GM_BTB_QUIET[GM_BTB_QUIET_W-1:0];
    end else if (gm_btb_quiet_t0_q != {GM_BTB_QUIET_W{1'b0}}) begin
      gm_btb_quiet_t0_q <= gm_btb_quiet_t0_q - 1'b1;
    end
  end

  assign gm_btb_quiet = gm_iag_rdr_valid || (gm_btb_quiet_t0_q != {GM_BTB_QUIET_W{1'b0}});

  // port schedule: prediction first, then the oldest pending write, then the head's reads. An
  // urgent queue is served only while this table holds it back.
  assign gm_btb_held = gm_btb_starved || (gm_btb_opq_count_t0_q > OPQ_HALF[OPQ_CNT_W-1:0]);
  assign gm_btb_steal = ((gm_ghm_trn_urgent && !gm_btb_trn_ready) ||
      (gm_btb_held && !gm_btb_quiet)) && !gm_btb_restore;
  assign gm_btb_wr_bank = gm_btb_wq_row[0];
  assign gm_btb_wr_go = gm_btb_run && (gm_btb_wq_count != {WQ_CNT_W{1'b0}}) && (gm_btb_steal ||
      !(gm_btb_pred_read[gm_btb_wq_way] && (gm_btb_pred_bank[gm_btb_wq_way] == gm_btb_wr_bank)));
  assign gm_btb_bank_free[0] = (gm_btb_steal ||
      !(gm_btb_pred_read[0] && (gm_btb_pred_bank[0] == gm_btb_h_row0[0]))) &&
      !(gm_btb_wr_go && !gm_btb_wq_way && (gm_btb_wr_bank == gm_btb_h_row0[0]));
  assign gm_btb_bank_free[1] = (gm_btb_steal ||
      !(gm_btb_pred_read[1] && (gm_btb_pred_bank[1] == gm_btb_h_row1[0]))) &&
      !(gm_btb_wr_go && gm_btb_wq_way && (gm_btb_wr_bank == gm_btb_h_row1[0]));

  // an issued operation holds a write-queue place until it merges, so the merge never waits
  assign gm_btb_claims = {2'b00, gm_btb_wq_count} + {{(WQ_CNT_W + 1) {1'b0}}, gm_btb_r_vld_t1_q} +
      {{(WQ_CNT_W + 1) {1'b0}}, gm_btb_c_vld_t2_q};
  assign gm_btb_room = gm_btb_claims < GM_BTB_WQ_DEPTH[WQ_CNT_W+1:0];
  assign gm_btb_issue = gm_btb_run && (gm_btb_opq_count_t0_q != {OPQ_CNT_W{1'b0}}) &&
      gm_btb_room && ((gm_btb_h_need & ~gm_btb_bank_free) == 2'b00);
  assign gm_btb_waiting = gm_btb_run && !gm_btb_wr_go && !gm_btb_issue &&
      ((gm_btb_wq_count != {WQ_CNT_W{1'b0}}) || (gm_btb_opq_count_t0_q != {OPQ_CNT_W{1'b0}}));
  assign gm_btb_stole[0] = gm_btb_pred_read[0] &&
      ((gm_btb_issue && gm_btb_h_need[0] && (gm_btb_h_row0[0] == gm_btb_pred_bank[0])) ||
       (gm_btb_wr_go && !gm_btb_wq_way && (gm_btb_wr_bank == gm_btb_pred_bank[0])));
  assign gm_btb_stole[1] = gm_btb_pred_read[1] &&
      ((gm_btb_issue && gm_btb_h_need[1] && (gm_btb_h_row1[0] == gm_btb_pred_bank[1])) ||
       (gm_btb_wr_go && gm_btb_wq_way && (gm_btb_wr_bank == gm_btb_pred_bank[1])));

  // read stage: the rows are on the bank outputs; a write to the same row in this cycle was
  // not seen by the read, so its data is taken instead
  reg [OP_W-1:0] gm_btb_r_op_t1_q;
  wire [ROW_W-1:0] gm_btb_r_row0;
  wire [ROW_W-1:0] gm_btb_r_row1;
  wire [1:0] gm_btb_r_snoop;

  assign gm_btb_r_row0 = gm_btb_r_op_t1_q[OP_ROW0_LSB+:ROW_W];
  assign gm_btb_r_row1 = gm_btb_r_op_t1_q[OP_ROW1_LSB+:ROW_W];
  assign gm_btb_r_snoop[0] = gm_btb_wr_go && !gm_btb_wq_way && (gm_btb_wq_row == gm_btb_r_row0);
  assign gm_btb_r_snoop[1] = gm_btb_wr_go && gm_btb_wq_way && (gm_btb_wq_row == gm_btb_r_row1);

  // merge stage
  reg [OP_W-1:0] gm_btb_c_op_t2_q;
  reg [RB-1:0] gm_btb_c_buf0_t2_q;
  reg [RB-1:0] gm_btb_c_buf1_t2_q;
  reg [1:0] gm_btb_c_rv_t2_q;
  reg gm_btb_rr_t2_q;
  reg gm_btb_a_way_t2_q;
  wire [1:0] gm_btb_fwd_hit;
  wire [RB-1:0] gm_btb_fwd_data0;
  wire [RB-1:0] gm_btb_fwd_data1;
  wire [RB-1:0] gm_btb_c_row0_data;
  wire [RB-1:0] gm_btb_c_row1_data;
  wire [ROW_W-1:0] gm_btb_c_row0;
  wire [ROW_W-1:0] gm_btb_c_row1;
  wire gm_btb_in_b;
  wire gm_btb_merge;
  wire gm_btb_c_way;
  wire gm_btb_m_way;
  wire gm_btb_m_alloc;
  wire [GM_BTB_E_W-1:0] gm_btb_m_old;
  wire [GM_BTB_E_W-1:0] gm_btb_m_new;
  wire [RB-1:0] gm_btb_m_row;
  wire gm_btb_m_push;

  assign gm_btb_c_row0 = gm_btb_c_op_t2_q[OP_ROW0_LSB+:ROW_W];
  assign gm_btb_c_row1 = gm_btb_c_op_t2_q[OP_ROW1_LSB+:ROW_W];
  assign gm_btb_in_b = gm_btb_c_op_t2_q[OP_B_BIT];
  assign gm_btb_merge = gm_btb_c_vld_t2_q && gm_btb_run;

  // a row still in the write queue is newer than the read
  assign gm_btb_c_row0_data = gm_btb_fwd_hit[0] ? gm_btb_fwd_data0 : gm_btb_c_buf0_t2_q;
  assign gm_btb_c_row1_data = gm_btb_fwd_hit[1] ? gm_btb_fwd_data1 : gm_btb_c_buf1_t2_q;

  // the own-entry operation of the same record merged just before
  assign gm_btb_c_way = gm_btb_c_op_t2_q[OP_CWAY_A_BIT] ? gm_btb_a_way_t2_q :
      gm_btb_c_op_t2_q[OP_CWAY_BIT];

  gm_btb_merge u_merge (
      .gm_cfg_part_en  (gm_cfg_part_en),
      .gm_btb_buf0     (gm_btb_c_row0_data),
      .gm_btb_buf1     (gm_btb_c_row1_data),
      .gm_btb_rv       (gm_btb_c_rv_t2_q | gm_btb_fwd_hit),
      .gm_btb_is_b     (gm_btb_in_b),
      .gm_btb_need     (gm_btb_c_op_t2_q[OP_NEED_LSB+:2]),
      .gm_btb_col0     (gm_btb_c_op_t2_q[OP_COL0_LSB+:2]),
      .gm_btb_col1     (gm_btb_c_op_t2_q[OP_COL1_LSB+:2]),
      .gm_btb_owner    (gm_btb_c_op_t2_q[OP_OWNER_LSB+:GM_OWNER_W]),
      .gm_btb_tag      (gm_btb_c_op_t2_q[OP_TAG_LSB+:GM_BTB_TAG_W]),
      .gm_btb_found    (gm_btb_c_op_t2_q[OP_FOUND_BIT]),
      .gm_btb_hitway   (gm_btb_c_op_t2_q[OP_HITWAY_BIT]),
      .gm_btb_rr       (gm_btb_rr_t2_q),
      .gm_btb_pdi      (gm_btb_c_op_t2_q[OP_PDI_LSB+:GM_DINFO_W]),
      .gm_btb_t0_enc   (gm_btb_c_op_t2_q[OP_T0_LSB+:GM_BTBT_W]),
      .gm_btb_t1_enc   (gm_btb_c_op_t2_q[OP_T1_LSB+:GM_BTBT_W]),
      .gm_btb_s0_direct(gm_btb_c_op_t2_q[OP_S0D_BIT]),
      .gm_btb_s1_direct(gm_btb_c_op_t2_q[OP_S1D_BIT]),
      .gm_btb_exit     (gm_btb_c_op_t2_q[OP_EXIT_LSB+:GM_EXIT_W]),
      .gm_btb_c_way    (gm_btb_c_way),
      .gm_btb_set_ftdi (gm_btb_c_op_t2_q[OP_SET_FTDI_BIT]),
      .gm_btb_set_way  (gm_btb_c_op_t2_q[OP_SET_WAY_BIT]),
      .gm_btb_m_way    (gm_btb_m_way),
      .gm_btb_m_alloc  (gm_btb_m_alloc),
      .gm_btb_m_old    (gm_btb_m_old),
      .gm_btb_m_new    (gm_btb_m_new),
      .gm_btb_m_row    (gm_btb_m_row)
  );

  // a merged entry that changes nothing is not written
  assign gm_btb_m_push = gm_btb_merge && (gm_btb_m_new != gm_btb_m_old);

  // write queue
  gm_btb_wq #(
      .ROW_W(ROW_W)
  ) u_wq (
      .clk              (clk),
      .rst_n            (rst_n),
      .gm_btb_clear     (!gm_btb_run),
      .gm_btb_push      (gm_btb_m_push),
      .gm_btb_push_way  (gm_btb_m_way),
      .gm_btb_push_row  (gm_btb_m_way ? gm_btb_c_row1 : gm_btb_c_row0),
      .gm_btb_push_data (gm_btb_m_row),
      .gm_btb_pop       (gm_btb_wr_go),
      .gm_btb_count     (gm_btb_wq_count),
      .gm_btb_head_way  (gm_btb_wq_way),
      .gm_btb_head_row  (gm_btb_wq_row),
      .gm_btb_head_data (gm_btb_wq_data),
      .gm_btb_look_row0 (gm_btb_c_row0),
      .gm_btb_look_row1 (gm_btb_c_row1),
      .gm_btb_look_hit  (gm_btb_fwd_hit),
      .gm_btb_look_data0(gm_btb_fwd_data0),
      .gm_btb_look_data1(gm_btb_fwd_data1)
  );

  // stage control
  reg gm_btb_rec_vld_t_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_btb_r_vld_t1_q <= 1'b0;
      gm_btb_c_vld_t2_q <= 1'b0;
      gm_btb_rr_t2_q <= 1'b0;
      gm_btb_a_way_t2_q <= 1'b0;
      gm_btb_rec_vld_t_q <= 1'b0;
    end else if (!gm_btb_run) begin
      gm_btb_r_vld_t1_q  <= 1'b0;
      gm_btb_c_vld_t2_q  <= 1'b0;
      gm_btb_rec_vld_t_q <= 1'b0;
    end else begin
      gm_btb_r_vld_t1_q <= gm_btb_issue;
      gm_btb_c_vld_t2_q <= gm_btb_r_vld_t1_q;
      gm_btb_rec_vld_t_q <= (gm_btb_opq_count_t0_q > {{(OPQ_CNT_W - 1) {1'b0}}, gm_btb_issue}) ||
          (gm_btb_pushes != 2'b00) || gm_btb_issue || gm_btb_r_vld_t1_q || gm_btb_m_push ||
          (gm_btb_wq_count > {{(WQ_CNT_W - 1) {1'b0}}, gm_btb_wr_go});
      if (gm_btb_merge && !gm_btb_in_b) begin
        gm_btb_a_way_t2_q <= gm_btb_m_way;
        if (gm_btb_m_alloc && (gm_btb_m_way == gm_btb_rr_t2_q)) begin
          gm_btb_rr_t2_q <= !gm_btb_rr_t2_q;
        end
      end
    end
  end

  // stage data, qualified by the valid flops above
  always @(posedge clk) begin
    if (gm_btb_issue) begin
      gm_btb_r_op_t1_q <= gm_btb_h_op;
    end
    if (gm_btb_r_vld_t1_q) begin
      gm_btb_c_op_t2_q <= gm_btb_r_op_t1_q;
      gm_btb_c_buf0_t2_q <= gm_btb_r_snoop[0] ? gm_btb_wq_data :
          gm_btb_r_row0[0] ? gm_btb_rdata[RB+:RB] : gm_btb_rdata[0+:RB];
      gm_btb_c_buf1_t2_q <= gm_btb_r_snoop[1] ? gm_btb_wq_data :
          gm_btb_r_row1[0] ? gm_btb_rdata[3*RB+:RB] : gm_btb_rdata[2*RB+:RB];
      gm_btb_c_rv_t2_q[0] <= gm_btb_r_snoop[0] || gm_btb_rowv0[gm_btb_r_row0];
      gm_btb_c_rv_t2_q[1] <= gm_btb_r_snoop[1] || gm_btb_rowv1[gm_btb_r_row1];
    end
  end

  // the busy flag is read only by testbenches
  wire gm_btb_unused;
  assign gm_btb_unused = &{1'b0, gm_btb_rec_vld_t_q};

  // ports
  assign gm_btb_trn_rd_go = {2{gm_btb_issue}} & gm_btb_h_need;
  assign gm_btb_trn_rd_row0 = gm_btb_h_row0;
  assign gm_btb_trn_rd_row1 = gm_btb_h_row1;
  assign gm_btb_trn_wr_go = gm_btb_wr_go;
  assign gm_btb_trn_wr_way = gm_btb_wq_way;
  assign gm_btb_trn_wr_row = gm_btb_wq_row;
  assign gm_btb_trn_wr_data = gm_btb_wq_data;

endmodule
