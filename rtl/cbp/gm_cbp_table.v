module gm_cbp_table (
    clk,
    rst_n,
    gm_iag_adv_p0,
    gm_iag_pc_p0,
    gm_cbp_fold_p4,
    gm_cbp_en,
    gm_cfg_part_en,
    gm_cfg_owner,
    gm_cbp_s3_valid,
    gm_iag_ahead_p0,
    gm_cbp_ahead_s3_valid,
    gm_cbp_ahead_s3,
    gm_iag_restore_p0,
    gm_cbp_restore_snap,
    gm_cbp_snap,
    gm_cbp_cands_p1,
    gm_cbp_common_p1,
    gm_cbp_op_valid_t,
    gm_cbp_op_t,
    gm_cbp_op_ready_t,
    gm_cbp_flush_t,
    gm_cbp_age_t,
    gm_cbp_steal_q,
    gm_cbp_wait_t,
    gm_cbp_miss_q
);

  `include "gm_defs.vh"

  parameter integer TABLE = 0;

  localparam [11:0] FLY = GM_CBP_FLY_TABLES[TABLE*12+:12];
  localparam integer FLY3 = {28'd0, FLY[3:0]};
  localparam integer FLY2 = {28'd0, FLY[7:4]};
  localparam integer FLY1 = {28'd0, FLY[11:8]};
  localparam integer TAGX = {28'd0, GM_CBP_TAGX_POS[TABLE*4+:4]};
  localparam integer TAGY = {28'd0, GM_CBP_TAGY_POS[TABLE*4+:4]};
  localparam integer TAGP0 = {28'd0, GM_CBP_TAGP_POS[TABLE*8+:4]};
  localparam integer TAGP1 = {28'd0, GM_CBP_TAGP_POS[TABLE*8+4+:4]};
  localparam [GM_CBP_TAG_W-1:0] TAG_LATE = (12'd1 << TAGP0) | (12'd1 << TAGP1);
  localparam [GM_CBP_TAG_W-1:0] TAG_REST = ~((12'd1 << TAGX) | (12'd1 << TAGY) | TAG_LATE);
  localparam integer LATE_W = GM_CBP_LATE_W;
  localparam integer ROW_W = GM_CBP_ROW_W;
  localparam integer BANK_W = GM_CBP_ROW_W - 1;
  localparam integer TAG_W = GM_CBP_TAG_W;
  localparam integer CAND_W = GM_CBP_CAND_W;
  localparam integer RAM_W = 8 * GM_CBP_ENT_W;
  localparam integer ROWS = 2 * GM_CBP_BANK_ROWS;

  // training engine states
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_READ = 2'd1;
  localparam [1:0] ST_CAPTURE = 2'd2;
  localparam [1:0] ST_WRITE = 2'd3;

  input clk;
  input rst_n;
  input gm_iag_adv_p0;
  input [GM_VA_W-1:0] gm_iag_pc_p0;
  input [GM_FOLD_W-1:0] gm_cbp_fold_p4;
  input gm_cbp_en;
  input gm_cfg_part_en;
  input [GM_OWNER_W-1:0] gm_cfg_owner;
  input gm_cbp_s3_valid;
  input gm_iag_ahead_p0;
  input gm_cbp_ahead_s3_valid;
  input [GM_CBP_TS3_W-1:0] gm_cbp_ahead_s3;
  input gm_iag_restore_p0;
  input [GM_CBP_TSNAP_W-1:0] gm_cbp_restore_snap;
  output [GM_CBP_TSNAP_W-1:0] gm_cbp_snap;
  output reg [GM_CBP_CANDS*GM_CBP_TC_W-1:0] gm_cbp_cands_p1;
  output [GM_CBP_PT_W-1:0] gm_cbp_common_p1;
  input gm_cbp_op_valid_t;
  input [GM_CBP_OP_W-1:0] gm_cbp_op_t;
  output gm_cbp_op_ready_t;
  input gm_cbp_flush_t;
  input gm_cbp_age_t;
  input gm_cbp_steal_q;
  output gm_cbp_wait_t;
  output gm_cbp_miss_q;

  integer i;

  // path hash of a start address, before rotation
  function [GM_CBP_TAG_W-1:0] path_hash;
    input [36:1] pc;
    begin
      path_hash = pc[12:1] ^ pc[24:13] ^ pc[36:25];
    end
  endfunction

  // index and tag hash
  wire [GM_FOLD_IDX_W-1:0] gm_cbp_fidx_p4;
  wire [GM_FOLD_TAG1_W-1:0] gm_cbp_ftag1_p4;
  wire [GM_FOLD_TAG2_W-1:0] gm_cbp_ftag2_p4;
  wire [9:0] gm_cbp_idx_p4;
  wire [GM_CBP_TS3_W-1:0] gm_cbp_s3_next;
  reg [TAG_W-1:0] gm_cbp_spread_p4;
  integer f;

  assign gm_cbp_fidx_p4  = gm_cbp_fold_p4[0+:GM_FOLD_IDX_W];
  assign gm_cbp_ftag1_p4 = gm_cbp_fold_p4[GM_FOLD_IDX_W+:GM_FOLD_TAG1_W];
  assign gm_cbp_ftag2_p4 = gm_cbp_fold_p4[GM_FOLD_IDX_W+GM_FOLD_TAG1_W+:GM_FOLD_TAG2_W];
  assign gm_cbp_idx_p4   = gm_iag_pc_p0[10:1] ^ gm_iag_pc_p0[20:11] ^ gm_cbp_fidx_p4;

  // second tag fold, each bit into three tag bits
  always @(*) begin
    gm_cbp_spread_p4 = {TAG_W{1'b0}};
    for (f = 0; f < GM_FOLD_TAG2_W; f = f + 1) begin
      gm_cbp_spread_p4 = gm_cbp_spread_p4 ^
          (GM_CBP_TAG2_SPREAD[f*TAG_W+:TAG_W] & {TAG_W{gm_cbp_ftag2_p4[f]}});
    end
  end

  assign gm_cbp_s3_next[GM_CBP_TS3_ROW_LSB+:ROW_W] = gm_cbp_idx_p4[8:0];
  assign gm_cbp_s3_next[GM_CBP_TS3_TAG_LSB+:TAG_W] =
      gm_iag_pc_p0[12:1] ^ gm_iag_pc_p0[24:13] ^ gm_cbp_ftag1_p4 ^ gm_cbp_spread_p4;
  assign gm_cbp_s3_next[GM_CBP_TS3_COLX_LSB+:3] = {
    gm_cbp_idx_p4[9], gm_iag_pc_p0[22:21] ^ gm_cbp_ftag2_p4[1:0]
  };

  // stage registers
  wire [GM_CBP_TS3_W-1:0] gm_cbp_s3_q;
  wire [GM_CBP_TS2_W-1:0] gm_cbp_s2_e;
  wire [GM_CBP_TS1_W-1:0] gm_cbp_s1_e;
  wire [GM_CBP_TS2_W-1:0] gm_cbp_s2_next;
  wire [GM_CBP_TS1_W-1:0] gm_cbp_s1_next;
  wire [ROW_W-1:0] gm_cbp_ahead_row;

  assign gm_cbp_ahead_row = gm_cbp_ahead_s3[GM_CBP_TS3_ROW_LSB+:ROW_W];

  gm_cbp_stages #(
      .S3_W(GM_CBP_TS3_W),
      .S2_W(GM_CBP_TS2_W),
      .S1_W(GM_CBP_TS1_W)
  ) u_stages (
      .clk                (clk),
      .rst_n              (rst_n),
      .gm_iag_adv_p0      (gm_iag_adv_p0),
      .gm_iag_ahead_p0    (gm_iag_ahead_p0),
      .gm_cbp_ahead_s3    (gm_cbp_ahead_s3),
      .gm_iag_restore_p0  (gm_iag_restore_p0),
      .gm_cbp_restore_snap(gm_cbp_restore_snap),
      .gm_cbp_s3_next     (gm_cbp_s3_next),
      .gm_cbp_s2_next     (gm_cbp_s2_next),
      .gm_cbp_s1_next     (gm_cbp_s1_next),
      .gm_cbp_s3_q        (gm_cbp_s3_q),
      .gm_cbp_s2_e        (gm_cbp_s2_e),
      .gm_cbp_s1_e        (gm_cbp_s1_e),
      .gm_cbp_snap        (gm_cbp_snap)
  );

  // row valid and useful valid
  reg [ROWS-1:0] gm_cbp_row_valid_q;
  reg [ROWS-1:0] gm_cbp_row_uvalid_q;

  // prediction port use
  wire gm_cbp_pred_read;
  wire [ROW_W-1:0] gm_cbp_pred_row;

  assign gm_cbp_pred_read = gm_cbp_en && (gm_iag_ahead_p0 ? gm_cbp_ahead_s3_valid :
                                          (gm_iag_adv_p0 || gm_cbp_s3_valid));
  assign gm_cbp_pred_row = gm_iag_ahead_p0 ? gm_cbp_ahead_row :
      gm_iag_adv_p0 ? gm_cbp_s3_next[GM_CBP_TS3_ROW_LSB+:ROW_W] : gm_cbp_s3_q[GM_CBP_TS3_ROW_LSB+:ROW_W];

  // training engine: one operation in read or write, one waiting behind it
  reg [1:0] gm_cbp_state_q;
  reg [GM_CBP_OP_W-1:0] gm_cbp_op_q;
  reg [GM_CBP_OP_W-1:0] gm_cbp_pend_q;
  reg gm_cbp_pend_valid_q;
  reg [RAM_W-1:0] gm_cbp_buf_q;
  reg [ROW_W-1:0] gm_cbp_buf_row_q;
  reg gm_cbp_buf_valid_q;
  reg gm_cbp_miss_q;
  wire gm_cbp_writing;
  wire [RAM_W-1:0] gm_cbp_rdata_op;
  wire [RAM_W-1:0] gm_cbp_base;
  wire [RAM_W-1:0] gm_cbp_merged;
  wire gm_cbp_same;
  wire gm_cbp_port_need;
  wire gm_cbp_conflict;
  wire gm_cbp_grant;
  wire gm_cbp_trn_go;
  wire gm_cbp_write;
  wire gm_cbp_done;
  wire [ROW_W-1:0] gm_cbp_op_row;
  wire [RAM_W-1:0] gm_cbp_rdata0;
  wire [RAM_W-1:0] gm_cbp_rdata1;

  assign gm_cbp_op_row = gm_cbp_op_q[GM_CBP_OP_ROW_LSB+:ROW_W];
  assign gm_cbp_writing = (gm_cbp_state_q == ST_CAPTURE) || (gm_cbp_state_q == ST_WRITE);
  assign gm_cbp_rdata_op = gm_cbp_op_row[ROW_W-1] ? gm_cbp_rdata1 : gm_cbp_rdata0;
  assign gm_cbp_base = (gm_cbp_state_q == ST_CAPTURE) ? gm_cbp_rdata_op : gm_cbp_buf_q;

  // merge straight from the macro in the cycle its data returns, to save a cycle per update
  // The row is merged both with and without the owner check, and the partition enable picks
  // one after the row compare, because the enable arrives late from its port.
  wire [RAM_W-1:0] gm_cbp_merged_open;
  wire [RAM_W-1:0] gm_cbp_merged_owned;

  gm_cbp_merge u_merge_open (
      .gm_cbp_row_t   (gm_cbp_base),
      .gm_cbp_op_t    (gm_cbp_op_q[GM_CBP_OP_W-1:GM_CBP_OP_COL_LSB]),
      .gm_cbp_uvalid_t(gm_cbp_row_uvalid_q[gm_cbp_op_row]),
      .gm_cfg_part_en (1'b0),
      .gm_cbp_merged_t(gm_cbp_merged_open)
  );

  gm_cbp_merge u_merge_owned (
      .gm_cbp_row_t   (gm_cbp_base),
      .gm_cbp_op_t    (gm_cbp_op_q[GM_CBP_OP_W-1:GM_CBP_OP_COL_LSB]),
      .gm_cbp_uvalid_t(gm_cbp_row_uvalid_q[gm_cbp_op_row]),
      .gm_cfg_part_en (1'b1),
      .gm_cbp_merged_t(gm_cbp_merged_owned)
  );

  assign gm_cbp_merged = gm_cfg_part_en ? gm_cbp_merged_owned : gm_cbp_merged_open;

  // a row that the merge leaves as it was read is not written back
  assign gm_cbp_same = gm_cbp_writing && (gm_cfg_part_en ? (gm_cbp_merged_owned == gm_cbp_base) :
      (gm_cbp_merged_open == gm_cbp_base));
  assign gm_cbp_port_need = (gm_cbp_state_q == ST_READ) || (gm_cbp_writing && !gm_cbp_same);
  assign gm_cbp_conflict = gm_cbp_pred_read && (gm_cbp_pred_row[ROW_W-1] == gm_cbp_op_row[ROW_W-1]);
  assign gm_cbp_grant = !gm_cbp_conflict || (gm_cbp_steal_q && !gm_iag_restore_p0 && !gm_iag_ahead_p0);
  assign gm_cbp_trn_go = gm_cbp_port_need && gm_cbp_grant && !gm_cbp_flush_t;
  assign gm_cbp_write = gm_cbp_trn_go && gm_cbp_writing;
  assign gm_cbp_done = gm_cbp_writing && (gm_cbp_same || gm_cbp_grant) && !gm_cbp_flush_t;
  assign gm_cbp_wait_t = gm_cbp_port_need && !gm_cbp_grant && !gm_cbp_flush_t;
  assign gm_cbp_op_ready_t = !gm_cbp_pend_valid_q;

  // next operation, the waiting one first
  wire gm_cbp_from_wait;
  wire [GM_CBP_OP_W-1:0] gm_cbp_start_op;
  wire [ROW_W-1:0] gm_cbp_start_row;
  wire gm_cbp_start;
  wire gm_cbp_match;
  wire gm_cbp_fresh;
  reg [1:0] gm_cbp_state_next;

  assign gm_cbp_from_wait = gm_cbp_pend_valid_q;
  assign gm_cbp_start_op = gm_cbp_from_wait ? gm_cbp_pend_q : gm_cbp_op_t;
  assign gm_cbp_start_row = gm_cbp_start_op[GM_CBP_OP_ROW_LSB+:ROW_W];
  assign gm_cbp_start = ((gm_cbp_state_q == ST_IDLE) || gm_cbp_done) &&
      (gm_cbp_from_wait || gm_cbp_op_valid_t) && !gm_cbp_flush_t;
  assign gm_cbp_match = gm_cbp_done ? (gm_cbp_start_row == gm_cbp_op_row) :
      (gm_cbp_buf_valid_q && gm_cbp_buf_row_q == gm_cbp_start_row);
  assign gm_cbp_fresh = !gm_cbp_match && !gm_cbp_row_valid_q[gm_cbp_start_row];

  always @(*) begin
    gm_cbp_state_next = gm_cbp_state_q;
    case (gm_cbp_state_q)
      ST_IDLE: gm_cbp_state_next = ST_IDLE;
      ST_READ: if (gm_cbp_grant) gm_cbp_state_next = ST_CAPTURE;
      default: gm_cbp_state_next = gm_cbp_done ? ST_IDLE : ST_WRITE;
    endcase
    if (gm_cbp_start) begin
      gm_cbp_state_next = (gm_cbp_match || gm_cbp_fresh) ? ST_WRITE : ST_READ;
    end
    if (gm_cbp_flush_t) begin
      gm_cbp_state_next = ST_IDLE;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_cbp_state_q <= ST_IDLE;
      gm_cbp_op_q <= {GM_CBP_OP_W{1'b0}};
      gm_cbp_pend_valid_q <= 1'b0;
      gm_cbp_buf_row_q <= {ROW_W{1'b0}};
      gm_cbp_buf_valid_q <= 1'b0;
      gm_cbp_miss_q <= 1'b0;
      gm_cbp_row_valid_q <= {ROWS{1'b0}};
      gm_cbp_row_uvalid_q <= {ROWS{1'b0}};
    end else begin
      gm_cbp_state_q <= gm_cbp_state_next;
      gm_cbp_miss_q  <= gm_cbp_trn_go && gm_cbp_conflict;
      if (gm_cbp_flush_t) begin
        gm_cbp_buf_valid_q  <= 1'b0;
        gm_cbp_pend_valid_q <= 1'b0;
        gm_cbp_row_valid_q  <= {ROWS{1'b0}};
      end else begin
        if (gm_cbp_start && gm_cbp_fresh) begin
          gm_cbp_buf_row_q   <= gm_cbp_start_row;
          gm_cbp_buf_valid_q <= 1'b1;
        end else if (gm_cbp_done || gm_cbp_state_q == ST_CAPTURE) begin
          gm_cbp_buf_row_q   <= gm_cbp_op_row;
          gm_cbp_buf_valid_q <= 1'b1;
        end
        if (gm_cbp_write) begin
          gm_cbp_row_valid_q[gm_cbp_op_row] <= 1'b1;
        end
        if (gm_cbp_start) begin
          gm_cbp_op_q <= gm_cbp_start_op;
        end
        if (gm_cbp_op_valid_t && !(gm_cbp_start && !gm_cbp_from_wait)) begin
          gm_cbp_pend_valid_q <= 1'b1;
        end else if (gm_cbp_start) begin
          gm_cbp_pend_valid_q <= 1'b0;
        end
      end
      if (gm_cbp_age_t) begin
        gm_cbp_row_uvalid_q <= {ROWS{1'b0}};
      end else if (gm_cbp_write) begin
        gm_cbp_row_uvalid_q[gm_cbp_op_row] <= 1'b1;
      end
    end
  end

  // waiting operation and row buffer hold data only
  always @(posedge clk) begin
    if (gm_cbp_op_valid_t && !(gm_cbp_start && !gm_cbp_from_wait)) begin
      gm_cbp_pend_q <= gm_cbp_op_t;
    end
    if (gm_cbp_start && gm_cbp_fresh) begin
      gm_cbp_buf_q <= {RAM_W{1'b0}};
    end else if (gm_cbp_done) begin
      gm_cbp_buf_q <= gm_cbp_merged;
    end else if (gm_cbp_state_q == ST_CAPTURE) begin
      gm_cbp_buf_q <= gm_cbp_rdata_op;
    end
  end

  // banks
  wire [1:0] gm_cbp_bank_ce;
  wire [1:0] gm_cbp_bank_we;
  wire [BANK_W-1:0] gm_cbp_bank_addr0;
  wire [BANK_W-1:0] gm_cbp_bank_addr1;

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      wire gm_cbp_trn_here;
      wire gm_cbp_pred_here;
      assign gm_cbp_trn_here = gm_cbp_trn_go && (gm_cbp_op_row[ROW_W-1] == bank);
      assign gm_cbp_pred_here = gm_cbp_pred_read && (gm_cbp_pred_row[ROW_W-1] == bank);
      assign gm_cbp_bank_ce[bank] = gm_cbp_trn_here || gm_cbp_pred_here;
      assign gm_cbp_bank_we[bank] = gm_cbp_trn_here && gm_cbp_writing;
    end
  endgenerate

  assign gm_cbp_bank_addr0 = g_bank[0].gm_cbp_trn_here ? gm_cbp_op_row[BANK_W-1:0] :
                             gm_cbp_pred_row[BANK_W-1:0];
  assign gm_cbp_bank_addr1 = g_bank[1].gm_cbp_trn_here ? gm_cbp_op_row[BANK_W-1:0] :
                             gm_cbp_pred_row[BANK_W-1:0];

  gm_ram_sp #(
      .DEPTH(GM_CBP_BANK_ROWS),
      .WIDTH(RAM_W)
  ) u_bank0 (
      .clk  (clk),
      .ce   (gm_cbp_bank_ce[0]),
      .we   (gm_cbp_bank_we[0]),
      .addr (gm_cbp_bank_addr0),
      .wdata(gm_cbp_merged),
      .rdata(gm_cbp_rdata0)
  );

  gm_ram_sp #(
      .DEPTH(GM_CBP_BANK_ROWS),
      .WIDTH(RAM_W)
  ) u_bank1 (
      .clk  (clk),
      .ce   (gm_cbp_bank_ce[1]),
      .we   (gm_cbp_bank_we[1]),
      .addr (gm_cbp_bank_addr1),
      .wdata(gm_cbp_merged),
      .rdata(gm_cbp_rdata1)
  );

  // k-3: column half by B(k-3), B(k-3) hash into the tag, compare all but the B(k-2) bits
  wire [ROW_W-1:0] gm_cbp_row_p3;
  wire [TAG_W-1:0] gm_cbp_tag_p3;
  wire [TAG_W-1:0] gm_cbp_path_p3;
  wire [2:0] gm_cbp_colx_p3;
  wire [RAM_W-1:0] gm_cbp_rdata_p3;
  wire gm_cbp_half_p3;
  wire gm_cbp_rv_p3;
  wire gm_cbp_uv_p3;
  reg [4*CAND_W-1:0] gm_cbp_cands_p3;
  reg [4*LATE_W-1:0] gm_cbp_late_p3;
  reg [GM_CBP_ENT_W-1:0] gm_cbp_ent_p3;
  reg [TAG_W-1:0] gm_cbp_diff_p3;
  reg gm_cbp_ok_p3;
  reg gm_cbp_rest_p3;

  assign gm_cbp_row_p3 = gm_cbp_s3_q[GM_CBP_TS3_ROW_LSB+:ROW_W];
  assign gm_cbp_path_p3 = path_hash(gm_iag_pc_p0[36:1]);
  assign gm_cbp_tag_p3 = gm_cbp_s3_q[GM_CBP_TS3_TAG_LSB+:TAG_W] ^ {
    gm_cbp_path_p3[TAG_W-1-GM_CBP_PATH3_ROT:0], gm_cbp_path_p3[TAG_W-1:TAG_W-GM_CBP_PATH3_ROT]
  };
  assign gm_cbp_colx_p3 = gm_cbp_s3_q[GM_CBP_TS3_COLX_LSB+:3];
  assign gm_cbp_rdata_p3 = gm_cbp_row_p3[ROW_W-1] ? gm_cbp_rdata1 : gm_cbp_rdata0;
  assign gm_cbp_half_p3 = gm_iag_pc_p0[FLY3] ^ gm_cbp_colx_p3[2];
  assign gm_cbp_rv_p3 = gm_cbp_row_valid_q[gm_cbp_row_p3];
  assign gm_cbp_uv_p3 = gm_cbp_row_uvalid_q[gm_cbp_row_p3];

  always @(*) begin
    for (i = 0; i < 4; i = i + 1) begin
      gm_cbp_ent_p3 = gm_cbp_rdata_p3[(gm_cbp_half_p3*4+i)*GM_CBP_ENT_W+:GM_CBP_ENT_W];
      gm_cbp_ok_p3 = gm_cbp_en && gm_cbp_rv_p3 && gm_cbp_ent_p3[GM_CBP_ENT_VALID_BIT] &&
          (!gm_cfg_part_en || gm_cbp_ent_p3[GM_CBP_ENT_OWNER_LSB+:GM_OWNER_W] == gm_cfg_owner);
      gm_cbp_diff_p3 = gm_cbp_ent_p3[GM_CBP_ENT_TAG_LSB+:TAG_W] ^ gm_cbp_tag_p3;
      gm_cbp_rest_p3 = gm_cbp_ok_p3 && ((gm_cbp_diff_p3 & TAG_REST) == {TAG_W{1'b0}});
      gm_cbp_cands_p3[i*CAND_W+GM_CBP_CAND_HIT_LSB+0] =
          gm_cbp_rest_p3 && !gm_cbp_diff_p3[TAGY] && !gm_cbp_diff_p3[TAGX];
      gm_cbp_cands_p3[i*CAND_W+GM_CBP_CAND_HIT_LSB+1] =
          gm_cbp_rest_p3 && !gm_cbp_diff_p3[TAGY] && gm_cbp_diff_p3[TAGX];
      gm_cbp_cands_p3[i*CAND_W+GM_CBP_CAND_HIT_LSB+2] =
          gm_cbp_rest_p3 && gm_cbp_diff_p3[TAGY] && !gm_cbp_diff_p3[TAGX];
      gm_cbp_cands_p3[i*CAND_W+GM_CBP_CAND_HIT_LSB+3] =
          gm_cbp_rest_p3 && gm_cbp_diff_p3[TAGY] && gm_cbp_diff_p3[TAGX];
      gm_cbp_cands_p3[i*CAND_W+GM_CBP_CAND_CTR_LSB+:6] = gm_cbp_ent_p3[GM_CBP_ENT_CTR0_LSB+:6];
      gm_cbp_cands_p3[i*CAND_W+GM_CBP_CAND_U_LSB+:2] = (gm_cbp_ok_p3 && gm_cbp_uv_p3) ?
          gm_cbp_ent_p3[GM_CBP_ENT_U_LSB+:2] : 2'd0;
      gm_cbp_late_p3[i*LATE_W+:LATE_W] = {gm_cbp_diff_p3[TAGP1], gm_cbp_diff_p3[TAGP0]};
    end
  end

  assign gm_cbp_s2_next[GM_CBP_TS2_ROW_LSB+:ROW_W] = gm_cbp_row_p3;
  assign gm_cbp_s2_next[GM_CBP_TS2_TAG_LSB+:TAG_W] = gm_cbp_tag_p3;
  assign gm_cbp_s2_next[GM_CBP_TS2_COLX_LSB+:2] = gm_cbp_colx_p3[1:0];
  assign gm_cbp_s2_next[GM_CBP_TS2_HALF_BIT] = gm_cbp_half_p3;
  assign gm_cbp_s2_next[GM_CBP_TS2_CAND_LSB+:4*CAND_W] = gm_cbp_cands_p3;
  assign gm_cbp_s2_next[GM_CBP_TS2_LATE_LSB+:4*LATE_W] = gm_cbp_late_p3;

  // k-2: column by B(k-2), the B(k-2) hash bits finish the compare
  wire [TAG_W-1:0] gm_cbp_path_p2;
  wire [TAG_W-1:0] gm_cbp_rot_p2;
  wire [LATE_W-1:0] gm_cbp_late_p2;
  wire [TAG_W-1:0] gm_cbp_lmask_p2;
  wire gm_cbp_c2_p2;
  reg [2*CAND_W-1:0] gm_cbp_cands_p2;
  reg [CAND_W-1:0] gm_cbp_cand_p2;
  integer j;

  assign gm_cbp_path_p2 = path_hash(gm_iag_pc_p0[36:1]);
  assign gm_cbp_rot_p2 = {
    gm_cbp_path_p2[TAG_W-1-GM_CBP_PATH2_ROT:0], gm_cbp_path_p2[TAG_W-1:TAG_W-GM_CBP_PATH2_ROT]
  };
  assign gm_cbp_late_p2 = {gm_cbp_rot_p2[TAGP1], gm_cbp_rot_p2[TAGP0]};
  assign gm_cbp_lmask_p2 = gm_cbp_rot_p2 & TAG_LATE;
  assign gm_cbp_c2_p2 = gm_iag_pc_p0[FLY2] ^ gm_cbp_s2_e[GM_CBP_TS2_COLX_LSB+1];

  always @(*) begin
    for (j = 0; j < 2; j = j + 1) begin
      gm_cbp_cand_p2 = gm_cbp_s2_e[GM_CBP_TS2_CAND_LSB+({gm_cbp_c2_p2, j[0]})*CAND_W+:CAND_W];
      if (gm_cbp_s2_e[GM_CBP_TS2_LATE_LSB+({gm_cbp_c2_p2, j[0]})*LATE_W+:LATE_W] != gm_cbp_late_p2) begin
        gm_cbp_cand_p2[GM_CBP_CAND_HIT_LSB+:4] = 4'b0000;
      end
      gm_cbp_cands_p2[j*CAND_W+:CAND_W] = gm_cbp_cand_p2;
    end
  end

  assign gm_cbp_s1_next[GM_CBP_TS1_ROW_LSB+:ROW_W] = gm_cbp_s2_e[GM_CBP_TS2_ROW_LSB+:ROW_W];
  assign gm_cbp_s1_next[GM_CBP_TS1_TAG_LSB+:TAG_W] =
      gm_cbp_s2_e[GM_CBP_TS2_TAG_LSB+:TAG_W] ^ gm_cbp_lmask_p2;
  assign gm_cbp_s1_next[GM_CBP_TS1_COLX0_BIT] = gm_cbp_s2_e[GM_CBP_TS2_COLX_LSB];
  assign gm_cbp_s1_next[GM_CBP_TS1_C3_BIT] = gm_cbp_s2_e[GM_CBP_TS2_HALF_BIT];
  assign gm_cbp_s1_next[GM_CBP_TS1_C2_BIT] = gm_cbp_c2_p2;
  assign gm_cbp_s1_next[GM_CBP_TS1_CAND_LSB+:2*CAND_W] = gm_cbp_cands_p2;

  // k-1: B(k-1) and cur1 pick the hit, cur0 the column, four candidates for B(k)
  wire gm_cbp_b1_p1;
  wire gm_cbp_colx0_p1;
  reg [CAND_W-1:0] gm_cbp_cand_p1;
  integer c;

  assign gm_cbp_b1_p1 = gm_iag_pc_p0[FLY1];
  assign gm_cbp_colx0_p1 = gm_cbp_s1_e[GM_CBP_TS1_COLX0_BIT];

  always @(*) begin
    for (c = 0; c < GM_CBP_CANDS; c = c + 1) begin
      gm_cbp_cand_p1 = (c[0] ^ gm_cbp_colx0_p1) ? gm_cbp_s1_e[GM_CBP_TS1_CAND_LSB+CAND_W+:CAND_W] :
          gm_cbp_s1_e[GM_CBP_TS1_CAND_LSB+:CAND_W];
      gm_cbp_cands_p1[c*GM_CBP_TC_W+GM_CBP_TC_HIT_BIT] =
          gm_cbp_cand_p1[GM_CBP_CAND_HIT_LSB+{30'd0, c[1], gm_cbp_b1_p1}];
      gm_cbp_cands_p1[c*GM_CBP_TC_W+GM_CBP_TC_CTR_LSB+:6] = gm_cbp_cand_p1[GM_CBP_CAND_CTR_LSB+:6];
      gm_cbp_cands_p1[c*GM_CBP_TC_W+GM_CBP_TC_U_LSB+:2] = gm_cbp_cand_p1[GM_CBP_CAND_U_LSB+:2];
    end
  end

  assign gm_cbp_common_p1[GM_CBP_PT_ROW_LSB+:ROW_W] = gm_cbp_s1_e[GM_CBP_TS1_ROW_LSB+:ROW_W];
  assign gm_cbp_common_p1[GM_CBP_PT_COLX0_BIT] = gm_cbp_colx0_p1;
  assign gm_cbp_common_p1[GM_CBP_PT_C3_BIT] = gm_cbp_s1_e[GM_CBP_TS1_C3_BIT];
  assign gm_cbp_common_p1[GM_CBP_PT_C2_BIT] = gm_cbp_s1_e[GM_CBP_TS1_C2_BIT];
  assign gm_cbp_common_p1[GM_CBP_PT_TAG_LSB+:TAG_W] =
      gm_cbp_s1_e[GM_CBP_TS1_TAG_LSB+:TAG_W] ^ ({{(TAG_W - 1) {1'b0}}, gm_cbp_b1_p1} << TAGX);

endmodule
