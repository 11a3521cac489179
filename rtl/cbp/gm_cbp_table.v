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
    gm_iag_restore_p0,
    gm_cbp_restore_s3_valid,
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
  localparam [GM_CBP_TAG_W-1:0] TAG_REST = ~((12'd1 << TAGX) | (12'd1 << TAGY));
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
  input gm_iag_restore_p0;
  input gm_cbp_restore_s3_valid;
  input [GM_CBP_TSNAP_W-1:0] gm_cbp_restore_snap;
  output [GM_CBP_TSNAP_W-1:0] gm_cbp_snap;
  output reg [GM_CBP_CANDS*9-1:0] gm_cbp_cands_p1;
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

  // index and tag hash
  wire [GM_FOLD_IDX_W-1:0] gm_cbp_fidx_p4;
  wire [GM_FOLD_TAG1_W-1:0] gm_cbp_ftag1_p4;
  wire [GM_FOLD_TAG2_W-1:0] gm_cbp_ftag2_p4;
  wire [9:0] gm_cbp_idx_p4;
  wire [GM_CBP_TS3_W-1:0] gm_cbp_s3_next;

  assign gm_cbp_fidx_p4 = gm_cbp_fold_p4[0+:GM_FOLD_IDX_W];
  assign gm_cbp_ftag1_p4 = gm_cbp_fold_p4[GM_FOLD_IDX_W+:GM_FOLD_TAG1_W];
  assign gm_cbp_ftag2_p4 = gm_cbp_fold_p4[GM_FOLD_IDX_W+GM_FOLD_TAG1_W+:GM_FOLD_TAG2_W];
  assign gm_cbp_idx_p4 = gm_iag_pc_p0[10:1] ^ gm_iag_pc_p0[20:11] ^ gm_cbp_fidx_p4;
  assign gm_cbp_s3_next = {
    gm_cbp_idx_p4[9],
    gm_iag_pc_p0[22:21] ^ gm_cbp_ftag2_p4[1:0],
    gm_iag_pc_p0[12:1] ^ gm_iag_pc_p0[24:13] ^ gm_cbp_ftag1_p4 ^ {gm_cbp_ftag2_p4, 1'b0},
    gm_cbp_idx_p4[8:0]
  };

  // stage registers
  reg  [GM_CBP_TS3_W-1:0] gm_cbp_s3_q;
  reg  [GM_CBP_TS2_W-1:0] gm_cbp_s2_q;
  reg  [GM_CBP_TS1_W-1:0] gm_cbp_s1_q;
  wire [GM_CBP_TS2_W-1:0] gm_cbp_s2_next;
  wire [GM_CBP_TS1_W-1:0] gm_cbp_s1_next;
  wire [GM_CBP_TS3_W-1:0] gm_cbp_restore_s3;

  assign gm_cbp_restore_s3 = gm_cbp_restore_snap[0+:GM_CBP_TS3_W];
  assign gm_cbp_snap = {gm_cbp_s1_q, gm_cbp_s2_q, gm_cbp_s3_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_cbp_s3_q <= {GM_CBP_TS3_W{1'b0}};
      gm_cbp_s2_q <= {GM_CBP_TS2_W{1'b0}};
      gm_cbp_s1_q <= {GM_CBP_TS1_W{1'b0}};
    end else if (gm_iag_restore_p0) begin
      gm_cbp_s3_q <= gm_cbp_restore_s3;
      gm_cbp_s2_q <= gm_cbp_restore_snap[GM_CBP_TS3_W+:GM_CBP_TS2_W];
      gm_cbp_s1_q <= gm_cbp_restore_snap[GM_CBP_TS3_W+GM_CBP_TS2_W+:GM_CBP_TS1_W];
    end else if (gm_iag_adv_p0) begin
      gm_cbp_s3_q <= gm_cbp_s3_next;
      gm_cbp_s2_q <= gm_cbp_s2_next;
      gm_cbp_s1_q <= gm_cbp_s1_next;
    end
  end

  // row valid and useful valid
  reg [ROWS-1:0] gm_cbp_row_valid_q;
  reg [ROWS-1:0] gm_cbp_row_uvalid_q;

  // prediction port use
  wire gm_cbp_pred_read;
  wire [ROW_W-1:0] gm_cbp_pred_row;

  assign gm_cbp_pred_read = gm_cbp_en && (gm_iag_restore_p0 ? gm_cbp_restore_s3_valid :
                                          (gm_iag_adv_p0 || gm_cbp_s3_valid));
  assign gm_cbp_pred_row = gm_iag_restore_p0 ? gm_cbp_restore_s3[ROW_W-1:0] :
                           gm_iag_adv_p0 ? gm_cbp_s3_next[ROW_W-1:0] : gm_cbp_s3_q[ROW_W-1:0];

  // training engine
  reg [1:0] gm_cbp_state_q;
  reg [GM_CBP_OP_W-1:0] gm_cbp_op_q;
  reg [RAM_W-1:0] gm_cbp_buf_q;
  reg [ROW_W-1:0] gm_cbp_buf_row_q;
  reg gm_cbp_buf_valid_q;
  reg gm_cbp_miss_q;
  wire gm_cbp_trn_port;
  wire gm_cbp_writing;
  wire [RAM_W-1:0] gm_cbp_rdata_op;
  wire gm_cbp_conflict;
  wire gm_cbp_grant;
  wire [ROW_W-1:0] gm_cbp_op_row;
  wire [ROW_W-1:0] gm_cbp_new_row;
  wire [RAM_W-1:0] gm_cbp_merged;
  wire [RAM_W-1:0] gm_cbp_rdata0;
  wire [RAM_W-1:0] gm_cbp_rdata1;
  reg [1:0] gm_cbp_state_next;

  assign gm_cbp_op_row = gm_cbp_op_q[GM_CBP_OP_ROW_LSB+:ROW_W];
  assign gm_cbp_new_row = gm_cbp_op_t[GM_CBP_OP_ROW_LSB+:ROW_W];
  assign gm_cbp_writing = (gm_cbp_state_q == ST_CAPTURE) || (gm_cbp_state_q == ST_WRITE);
  assign gm_cbp_trn_port = (gm_cbp_state_q == ST_READ) || gm_cbp_writing;
  assign gm_cbp_rdata_op = gm_cbp_op_row[ROW_W-1] ? gm_cbp_rdata1 : gm_cbp_rdata0;
  assign gm_cbp_conflict = gm_cbp_pred_read && (gm_cbp_pred_row[ROW_W-1] == gm_cbp_op_row[ROW_W-1]);
  assign gm_cbp_grant = !gm_cbp_conflict || (gm_cbp_steal_q && !gm_iag_restore_p0);
  assign gm_cbp_op_ready_t = (gm_cbp_state_q == ST_IDLE);

  always @(*) begin
    gm_cbp_state_next = gm_cbp_state_q;
    case (gm_cbp_state_q)
      ST_IDLE: begin
        if (gm_cbp_op_valid_t) begin
          if (!gm_cbp_row_valid_q[gm_cbp_new_row] ||
              (gm_cbp_buf_valid_q && gm_cbp_buf_row_q == gm_cbp_new_row)) begin
            gm_cbp_state_next = ST_WRITE;
          end else begin
            gm_cbp_state_next = ST_READ;
          end
        end
      end
      ST_READ: if (gm_cbp_grant) gm_cbp_state_next = ST_CAPTURE;
      ST_CAPTURE: gm_cbp_state_next = gm_cbp_grant ? ST_IDLE : ST_WRITE;
      default: if (gm_cbp_grant) gm_cbp_state_next = ST_IDLE;
    endcase
    if (gm_cbp_flush_t) begin
      gm_cbp_state_next = ST_IDLE;
    end
  end

  assign gm_cbp_wait_t = gm_cbp_trn_port && !gm_cbp_grant && !gm_cbp_flush_t;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_cbp_state_q <= ST_IDLE;
      gm_cbp_op_q <= {GM_CBP_OP_W{1'b0}};
      gm_cbp_buf_row_q <= {ROW_W{1'b0}};
      gm_cbp_buf_valid_q <= 1'b0;
      gm_cbp_miss_q <= 1'b0;
      gm_cbp_row_valid_q <= {ROWS{1'b0}};
      gm_cbp_row_uvalid_q <= {ROWS{1'b0}};
    end else begin
      gm_cbp_state_q <= gm_cbp_state_next;
      gm_cbp_miss_q  <= gm_cbp_trn_port && gm_cbp_conflict && gm_cbp_grant && !gm_cbp_flush_t;
      if (gm_cbp_flush_t) begin
        gm_cbp_buf_valid_q <= 1'b0;
        gm_cbp_row_valid_q <= {ROWS{1'b0}};
      end else begin
        if (gm_cbp_state_q == ST_IDLE && gm_cbp_op_valid_t) begin
          gm_cbp_op_q <= gm_cbp_op_t;
          if (!gm_cbp_row_valid_q[gm_cbp_new_row]) begin
            gm_cbp_buf_row_q   <= gm_cbp_new_row;
            gm_cbp_buf_valid_q <= 1'b1;
          end
        end
        if (gm_cbp_state_q == ST_CAPTURE) begin
          gm_cbp_buf_row_q   <= gm_cbp_op_row;
          gm_cbp_buf_valid_q <= 1'b1;
        end
        if (gm_cbp_writing && gm_cbp_grant) begin
          gm_cbp_row_valid_q[gm_cbp_op_row] <= 1'b1;
        end
      end
      if (gm_cbp_age_t) begin
        gm_cbp_row_uvalid_q <= {ROWS{1'b0}};
      end else if (!gm_cbp_flush_t && gm_cbp_writing && gm_cbp_grant) begin
        gm_cbp_row_uvalid_q[gm_cbp_op_row] <= 1'b1;
      end
    end
  end

  // row buffer holds data only
  always @(posedge clk) begin
    if (gm_cbp_state_q == ST_IDLE && gm_cbp_op_valid_t && !gm_cbp_row_valid_q[gm_cbp_new_row]) begin
      gm_cbp_buf_q <= {RAM_W{1'b0}};
    end else if (gm_cbp_writing && gm_cbp_grant) begin
      gm_cbp_buf_q <= gm_cbp_merged;
    end else if (gm_cbp_state_q == ST_CAPTURE) begin
      gm_cbp_buf_q <= gm_cbp_rdata_op;
    end
  end

  // merge straight from the macro in the cycle its data returns, to save a cycle per update
  gm_cbp_merge u_merge (
      .gm_cbp_row_t   (gm_cbp_state_q == ST_CAPTURE ? gm_cbp_rdata_op : gm_cbp_buf_q),
      .gm_cbp_op_t    (gm_cbp_op_q[GM_CBP_OP_W-1:GM_CBP_OP_COL_LSB]),
      .gm_cbp_uvalid_t(gm_cbp_row_uvalid_q[gm_cbp_op_row]),
      .gm_cfg_part_en (gm_cfg_part_en),
      .gm_cbp_merged_t(gm_cbp_merged)
  );

  // banks
  wire gm_cbp_trn_go;
  wire [1:0] gm_cbp_bank_ce;
  wire [1:0] gm_cbp_bank_we;
  wire [BANK_W-1:0] gm_cbp_bank_addr0;
  wire [BANK_W-1:0] gm_cbp_bank_addr1;

  assign gm_cbp_trn_go = gm_cbp_trn_port && gm_cbp_grant && !gm_cbp_flush_t;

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

  // k-3: column half by B(k-3), tag compare
  wire [ROW_W-1:0] gm_cbp_row_p3;
  wire [TAG_W-1:0] gm_cbp_tag_p3;
  wire [2:0] gm_cbp_colx_p3;
  wire [RAM_W-1:0] gm_cbp_rdata_p3;
  wire gm_cbp_half_p3;
  wire gm_cbp_rv_p3;
  wire gm_cbp_uv_p3;
  reg [4*CAND_W-1:0] gm_cbp_cands_p3;
  reg [GM_CBP_ENT_W-1:0] gm_cbp_ent_p3;
  reg [TAG_W-1:0] gm_cbp_diff_p3;
  reg gm_cbp_ok_p3;
  reg gm_cbp_rest_p3;

  assign gm_cbp_row_p3 = gm_cbp_s3_q[0+:ROW_W];
  assign gm_cbp_tag_p3 = gm_cbp_s3_q[ROW_W+:TAG_W];
  assign gm_cbp_colx_p3 = gm_cbp_s3_q[ROW_W+TAG_W+:3];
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
      gm_cbp_cands_p3[i*CAND_W+0] = gm_cbp_rest_p3 && !gm_cbp_diff_p3[TAGY] && !gm_cbp_diff_p3[TAGX];
      gm_cbp_cands_p3[i*CAND_W+1] = gm_cbp_rest_p3 && !gm_cbp_diff_p3[TAGY] && gm_cbp_diff_p3[TAGX];
      gm_cbp_cands_p3[i*CAND_W+2] = gm_cbp_rest_p3 && gm_cbp_diff_p3[TAGY] && !gm_cbp_diff_p3[TAGX];
      gm_cbp_cands_p3[i*CAND_W+3] = gm_cbp_rest_p3 && gm_cbp_diff_p3[TAGY] && gm_cbp_diff_p3[TAGX];
      gm_cbp_cands_p3[i*CAND_W+4+:6] = gm_cbp_ent_p3[GM_CBP_ENT_CTR0_LSB+:6];
      gm_cbp_cands_p3[i*CAND_W+10+:2] = (gm_cbp_ok_p3 && gm_cbp_uv_p3) ?
          gm_cbp_ent_p3[GM_CBP_ENT_U_LSB+:2] : 2'd0;
    end
  end

  assign gm_cbp_s2_next = {
    gm_cbp_cands_p3, gm_cbp_half_p3, gm_cbp_colx_p3[1:0], gm_cbp_tag_p3, gm_cbp_row_p3
  };

  // k-2: column by B(k-2)
  wire [4*CAND_W-1:0] gm_cbp_cands_p2;
  wire gm_cbp_c2_p2;

  assign gm_cbp_cands_p2 = gm_cbp_s2_q[24+:4*CAND_W];
  assign gm_cbp_c2_p2 = gm_iag_pc_p0[FLY2] ^ gm_cbp_s2_q[22];
  assign gm_cbp_s1_next = {
    gm_cbp_c2_p2 ? gm_cbp_cands_p2[2*CAND_W+:2*CAND_W] : gm_cbp_cands_p2[0+:2*CAND_W],
    gm_cbp_c2_p2,
    gm_cbp_s2_q[23],
    gm_cbp_s2_q[21],
    gm_cbp_s2_q[0+:21]
  };

  // k-1: B(k-1) and cur1 pick the hit, cur0 the column, four candidates for B(k)
  wire gm_cbp_b1_p1;
  wire gm_cbp_colx0_p1;
  wire [TAG_W-1:0] gm_cbp_tag_eff_p1;
  reg [CAND_W-1:0] gm_cbp_e_p1;
  integer c;

  assign gm_cbp_b1_p1 = gm_iag_pc_p0[FLY1];
  assign gm_cbp_colx0_p1 = gm_cbp_s1_q[21];

  always @(*) begin
    for (c = 0; c < GM_CBP_CANDS; c = c + 1) begin
      gm_cbp_e_p1 = (c[0] ^ gm_cbp_colx0_p1) ? gm_cbp_s1_q[24+CAND_W+:CAND_W] :
                    gm_cbp_s1_q[24+:CAND_W];
      gm_cbp_cands_p1[c*9+:9] = {gm_cbp_e_p1[11:4], gm_cbp_e_p1[{2'b00, c[1], gm_cbp_b1_p1}]};
    end
  end

  assign gm_cbp_tag_eff_p1 = gm_cbp_s1_q[ROW_W+:TAG_W] ^ ({{(TAG_W-1){1'b0}}, gm_cbp_b1_p1} << TAGX);
  assign gm_cbp_common_p1 = {
    gm_cbp_tag_eff_p1, gm_cbp_s1_q[23], gm_cbp_s1_q[22], gm_cbp_colx0_p1, gm_cbp_s1_q[0+:ROW_W]
  };

endmodule
