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
    gm_iag_ahead_p0,
    gm_iag_ahead_btb,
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
  input gm_iag_ahead_p0;
  input [GM_BTB_AHEAD_W-1:0] gm_iag_ahead_btb;
  input gm_iag_restore_p0;
  input [GM_BTB_SNAP_W-1:0] gm_iag_restore_btb;
  input gm_ghm_trn_btb_valid;
  input [GM_TR_W-1:0] gm_ghm_trn_btb_rec;
  input gm_ghm_trn_urgent;
  output gm_btb_trn_ready;

  localparam integer ROWS = BTB_ENTRIES / 8;
  localparam integer ROW_W = $clog2(ROWS);
  localparam integer BANK_ROWS = ROWS / 2;
  localparam integer BANK_W = ROW_W - 1;
  localparam integer PAD_W = GM_BTB_ROW_MAX_W - ROW_W;
  localparam integer FOLD_W = 3 * ROW_W;
  localparam integer E_W = GM_BTB_E_W;
  localparam integer P_W = GM_BTB_P_W;
  localparam integer RB = GM_BTB_ROW_BITS;

  // control
  wire gm_btb_en;
  wire gm_btb_flush;
  wire gm_btb_cold;
  wire gm_btb_restore;
  reg  gm_btb_cold_q;

  assign gm_btb_en = gm_cfg_enable[GM_EN_BTB];
  assign gm_btb_flush = gm_cfg_flush[GM_FL_BTB];
  // a flush also empties the stages, whose entries passed the row-valid check before it
  assign gm_btb_cold = (gm_iag_rdr_valid && gm_iag_rdr_cold && (gm_iag_rdr_kind != GM_RDR_REFETCH)) ||
      gm_btb_flush;

  // a restore right after a cold restart would bring back state read under the old mode
  assign gm_btb_restore = gm_iag_restore_p0 && !gm_btb_cold_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_btb_cold_q <= 1'b0;
    end else begin
      gm_btb_cold_q <= gm_btb_cold;
    end
  end

  // ahead index hash per way
  wire [FOLD_W-1:0] gm_btb_path_ext;
  wire [FOLD_W-1:0] gm_btb_path_rev_ext;
  wire [GM_PATH_W-1:0] gm_btb_path_rev;
  wire [ROW_W-1:0] gm_btb_pc_mid_rev;
  wire [ROW_W-1:0] gm_btb_path_fold0;
  wire [ROW_W-1:0] gm_btb_path_fold1;
  wire [ROW_W-1:0] gm_btb_hash0_p3;
  wire [ROW_W-1:0] gm_btb_hash1_p3;

  genvar i;
  generate
    for (i = 0; i < GM_PATH_W; i = i + 1) begin : g_path_rev
      assign gm_btb_path_rev[i] = gm_ghm_path[GM_PATH_W-1-i];
    end
    for (i = 0; i < ROW_W; i = i + 1) begin : g_pc_rev
      assign gm_btb_pc_mid_rev[i] = gm_iag_pc_p0[2*ROW_W-i];
    end
  endgenerate

  assign gm_btb_path_ext = {{(FOLD_W - GM_PATH_W) {1'b0}}, gm_ghm_path};
  assign gm_btb_path_rev_ext = {{(FOLD_W - GM_PATH_W) {1'b0}}, gm_btb_path_rev};
  assign gm_btb_path_fold0 = gm_btb_path_ext[0+:ROW_W] ^ gm_btb_path_ext[ROW_W+:ROW_W] ^
      gm_btb_path_ext[2*ROW_W+:ROW_W];
  assign gm_btb_path_fold1 = gm_btb_path_rev_ext[0+:ROW_W] ^ gm_btb_path_rev_ext[ROW_W+:ROW_W] ^
      gm_btb_path_rev_ext[2*ROW_W+:ROW_W];
  assign gm_btb_hash0_p3 = gm_iag_pc_p0[1+:ROW_W] ^ gm_iag_pc_p0[1+ROW_W+:ROW_W] ^
      gm_btb_path_fold0;
  assign gm_btb_hash1_p3 = gm_iag_pc_p0[1+:ROW_W] ^ gm_btb_pc_mid_rev ^
      gm_iag_pc_p0[1+2*ROW_W+:ROW_W] ^ gm_btb_path_fold1;

  // pipeline registers
  reg [ROW_W-1:0] gm_btb_rd_row0_p2_q;
  reg [ROW_W-1:0] gm_btb_rd_row1_p2_q;
  reg gm_btb_rd_vld_p2_q;
  reg [1:0] gm_btb_rd_ok_p2_q;
  reg [2*P_W-1:0] gm_btb_mid0_p1_q;
  reg [2*P_W-1:0] gm_btb_mid1_p1_q;
  reg [ROW_W-1:0] gm_btb_mid_row0_p1_q;
  reg [ROW_W-1:0] gm_btb_mid_row1_p1_q;
  reg [1:0] gm_btb_mid_col_p1_q;
  reg gm_btb_mid_vld_p1_q;
  reg [P_W-1:0] gm_btb_out0_p0_q;
  reg [P_W-1:0] gm_btb_out1_p0_q;
  reg [ROW_W-1:0] gm_btb_out_row0_p0_q;
  reg [ROW_W-1:0] gm_btb_out_row1_p0_q;
  reg [3:0] gm_btb_out_col_p0_q;
  reg gm_btb_out_vld_p0_q;

  // read stage kept for entry m, loaded in the arbitration cycle
  wire gm_btb_ahead;
  wire [ROW_W-1:0] gm_btb_ahead_row0;
  wire [ROW_W-1:0] gm_btb_ahead_row1;
  wire gm_btb_ahead_vld;

  assign gm_btb_ahead = gm_iag_ahead_p0;
  assign gm_btb_ahead_row0 = gm_iag_ahead_btb[0+:ROW_W];
  assign gm_btb_ahead_row1 = gm_iag_ahead_btb[GM_BTB_ROW_MAX_W+:ROW_W];
  assign gm_btb_ahead_vld = gm_iag_ahead_btb[2*GM_BTB_ROW_MAX_W];

  // later stages of row m, used straight from the checkpoint output in the restart cycle
  wire [2*P_W-1:0] gm_btb_mid0_e;
  wire [2*P_W-1:0] gm_btb_mid1_e;
  wire [ROW_W-1:0] gm_btb_mid_row0_e;
  wire [ROW_W-1:0] gm_btb_mid_row1_e;
  wire [1:0] gm_btb_mid_col_e;
  wire gm_btb_mid_vld_e;
  wire [P_W-1:0] gm_btb_out0_e;
  wire [P_W-1:0] gm_btb_out1_e;
  wire [ROW_W-1:0] gm_btb_out_row0_e;
  wire [ROW_W-1:0] gm_btb_out_row1_e;
  wire [3:0] gm_btb_out_col_e;
  wire gm_btb_out_vld_e;

  assign gm_btb_mid0_e = gm_btb_restore ? gm_iag_restore_btb[GM_BTB_S_MID_E_LSB+:2*P_W] :
      gm_btb_mid0_p1_q;
  assign gm_btb_mid1_e = gm_btb_restore ? gm_iag_restore_btb[GM_BTB_S_MID_E_LSB+2*P_W+:2*P_W] :
      gm_btb_mid1_p1_q;
  assign gm_btb_mid_row0_e = gm_btb_restore ? gm_iag_restore_btb[GM_BTB_S_MID_ROW_LSB+:ROW_W] :
      gm_btb_mid_row0_p1_q;
  assign gm_btb_mid_row1_e = gm_btb_restore ?
      gm_iag_restore_btb[GM_BTB_S_MID_ROW_LSB+GM_BTB_ROW_MAX_W+:ROW_W] : gm_btb_mid_row1_p1_q;
  assign gm_btb_mid_col_e = gm_btb_restore ? gm_iag_restore_btb[GM_BTB_S_MID_COL_LSB+:2] :
      gm_btb_mid_col_p1_q;
  assign gm_btb_mid_vld_e = gm_btb_restore ? gm_iag_restore_btb[GM_BTB_S_MID_VLD_BIT] :
      gm_btb_mid_vld_p1_q;
  assign gm_btb_out0_e = gm_btb_restore ? gm_iag_restore_btb[GM_BTB_S_OUT_E_LSB+:P_W] :
      gm_btb_out0_p0_q;
  assign gm_btb_out1_e = gm_btb_restore ? gm_iag_restore_btb[GM_BTB_S_OUT_E_LSB+P_W+:P_W] :
      gm_btb_out1_p0_q;
  assign gm_btb_out_row0_e = gm_btb_restore ? gm_iag_restore_btb[GM_BTB_S_OUT_ROW_LSB+:ROW_W] :
      gm_btb_out_row0_p0_q;
  assign gm_btb_out_row1_e = gm_btb_restore ?
      gm_iag_restore_btb[GM_BTB_S_OUT_ROW_LSB+GM_BTB_ROW_MAX_W+:ROW_W] : gm_btb_out_row1_p0_q;
  assign gm_btb_out_col_e = gm_btb_restore ? gm_iag_restore_btb[GM_BTB_S_OUT_COL_LSB+:4] :
      gm_btb_out_col_p0_q;
  assign gm_btb_out_vld_e = gm_btb_restore ? gm_iag_restore_btb[GM_BTB_S_OUT_VLD_BIT] :
      gm_btb_out_vld_p0_q;

  // read address for the next edge
  wire [ROW_W-1:0] gm_btb_next_row0;
  wire [ROW_W-1:0] gm_btb_next_row1;
  wire gm_btb_next_vld;
  wire gm_btb_adv;
  wire [1:0] gm_btb_pred_read;
  wire [1:0] gm_btb_pred_bank;
  wire [1:0] gm_btb_stole;

  assign gm_btb_adv = gm_iag_adv_p0 && gm_iag_valid_p0;
  assign gm_btb_next_row0 = gm_btb_ahead ? gm_btb_ahead_row0 :
      gm_btb_adv ? gm_btb_hash0_p3 : gm_btb_rd_row0_p2_q;
  assign gm_btb_next_row1 = gm_btb_ahead ? gm_btb_ahead_row1 :
      gm_btb_adv ? gm_btb_hash1_p3 : gm_btb_rd_row1_p2_q;
  assign gm_btb_next_vld = gm_btb_en && !gm_btb_cold &&
      (gm_btb_ahead ? gm_btb_ahead_vld : (gm_btb_adv || gm_btb_rd_vld_p2_q));
  assign gm_btb_pred_read = {2{gm_btb_next_vld}};
  assign gm_btb_pred_bank = {gm_btb_next_row1[0], gm_btb_next_row0[0]};

  // row-valid flops
  reg [ROWS-1:0] gm_btb_rowv0_q;
  reg [ROWS-1:0] gm_btb_rowv1_q;
  wire gm_btb_trn_wr_go;
  wire gm_btb_trn_wr_way;
  wire [ROW_W-1:0] gm_btb_trn_wr_row;
  wire [RB-1:0] gm_btb_trn_wr_data;
  wire [1:0] gm_btb_trn_rd_go;
  wire [ROW_W-1:0] gm_btb_trn_rd_row0;
  wire [ROW_W-1:0] gm_btb_trn_rd_row1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_btb_rowv0_q <= {ROWS{1'b0}};
      gm_btb_rowv1_q <= {ROWS{1'b0}};
    end else if (gm_btb_flush) begin
      gm_btb_rowv0_q <= {ROWS{1'b0}};
      gm_btb_rowv1_q <= {ROWS{1'b0}};
    end else if (gm_btb_trn_wr_go) begin
      if (gm_btb_trn_wr_way) begin
        gm_btb_rowv1_q[gm_btb_trn_wr_row] <= 1'b1;
      end else begin
        gm_btb_rowv0_q[gm_btb_trn_wr_row] <= 1'b1;
      end
    end
  end

  // banks: way w, bank b holds rows whose low bit is b
  wire [ 4*RB-1:0] gm_btb_rdata;
  wire [ROW_W-1:0] gm_btb_next_row  [0:1];
  wire [ROW_W-1:0] gm_btb_trn_rd_row[0:1];

  assign gm_btb_next_row[0]   = gm_btb_next_row0;
  assign gm_btb_next_row[1]   = gm_btb_next_row1;
  assign gm_btb_trn_rd_row[0] = gm_btb_trn_rd_row0;
  assign gm_btb_trn_rd_row[1] = gm_btb_trn_rd_row1;

  genvar w;
  genvar b;
  generate
    for (w = 0; w < 2; w = w + 1) begin : g_way
      for (b = 0; b < 2; b = b + 1) begin : g_bank
        wire gm_btb_pred_sel;
        wire gm_btb_rd_sel;
        wire gm_btb_wr_sel;
        wire gm_btb_ce;
        wire [BANK_W-1:0] gm_btb_addr;

        // a stolen cycle selects the bank anyway, so the steal only steers the address
        assign gm_btb_pred_sel = gm_btb_pred_read[w] && (gm_btb_pred_bank[w] == b);
        assign gm_btb_rd_sel = gm_btb_trn_rd_go[w] && (gm_btb_trn_rd_row[w][0] == b);
        assign gm_btb_wr_sel = gm_btb_trn_wr_go && (gm_btb_trn_wr_way == w) &&
            (gm_btb_trn_wr_row[0] == b);
        assign gm_btb_ce = gm_btb_pred_sel || gm_btb_rd_sel || gm_btb_wr_sel;
        assign gm_btb_addr = gm_btb_wr_sel ? gm_btb_trn_wr_row[ROW_W-1:1] :
            gm_btb_rd_sel ? gm_btb_trn_rd_row[w][ROW_W-1:1] : gm_btb_next_row[w][ROW_W-1:1];

        gm_ram_sp #(
            .DEPTH(BANK_ROWS),
            .WIDTH(RB)
        ) u_ram (
            .clk  (clk),
            .ce   (gm_btb_ce),
            .we   (gm_btb_wr_sel),
            .addr (gm_btb_addr),
            .wdata(gm_btb_trn_wr_data),
            .rdata(gm_btb_rdata[(2*w+b)*RB+:RB])
        );
      end
    end
  endgenerate

  // rows out, first column bit from the block two ahead
  wire [RB-1:0] gm_btb_row0_p2;
  wire [RB-1:0] gm_btb_row1_p2;
  wire gm_btb_flight0;
  wire gm_btb_flight1;
  wire gm_btb_rv0_p2;
  wire gm_btb_rv1_p2;
  wire [2*P_W-1:0] gm_btb_half0_p2;
  wire [2*P_W-1:0] gm_btb_half1_p2;

  assign gm_btb_row0_p2 = gm_btb_rd_row0_p2_q[0] ? gm_btb_rdata[1*RB+:RB] : gm_btb_rdata[0+:RB];
  assign gm_btb_row1_p2 = gm_btb_rd_row1_p2_q[0] ? gm_btb_rdata[3*RB+:RB] : gm_btb_rdata[2*RB+:RB];
  assign gm_btb_flight0 = gm_iag_pc_p0[GM_BTB_W0_FLIGHT_BIT];
  assign gm_btb_flight1 = gm_iag_pc_p0[GM_BTB_W1_FLIGHT_BIT];
  assign gm_btb_rv0_p2  = gm_btb_rowv0_q[gm_btb_rd_row0_p2_q];
  assign gm_btb_rv1_p2  = gm_btb_rowv1_q[gm_btb_rd_row1_p2_q];

  generate
    for (i = 0; i < 2; i = i + 1) begin : g_half
      wire [E_W-1:0] gm_btb_e0;
      wire [E_W-1:0] gm_btb_e1;
      wire gm_btb_own0;
      wire gm_btb_own1;

      assign gm_btb_e0 = gm_btb_flight0 ? gm_btb_row0_p2[(2+i)*E_W+:E_W] : gm_btb_row0_p2[i*E_W+:E_W];
      assign gm_btb_e1 = gm_btb_flight1 ? gm_btb_row1_p2[(2+i)*E_W+:E_W] : gm_btb_row1_p2[i*E_W+:E_W];
      assign gm_btb_own0 = !gm_cfg_part_en ||
          (gm_btb_e0[GM_BTB_E_OWNER_LSB+:GM_OWNER_W] == gm_cfg_owner);
      assign gm_btb_own1 = !gm_cfg_part_en ||
          (gm_btb_e1[GM_BTB_E_OWNER_LSB+:GM_OWNER_W] == gm_cfg_owner);
      assign gm_btb_half0_p2[i*P_W+:P_W] = {
        gm_btb_e0[GM_BTB_E_VALID_BIT] && gm_btb_rv0_p2 && gm_btb_own0, gm_btb_e0[P_W-2:0]
      };
      assign gm_btb_half1_p2[i*P_W+:P_W] = {
        gm_btb_e1[GM_BTB_E_VALID_BIT] && gm_btb_rv1_p2 && gm_btb_own1, gm_btb_e1[P_W-2:0]
      };
    end
  endgenerate

  // second column bit from the block one ahead
  wire [P_W-1:0] gm_btb_sel0_p1;
  wire [P_W-1:0] gm_btb_sel1_p1;

  assign gm_btb_sel0_p1 = gm_btb_flight0 ? gm_btb_mid0_e[P_W+:P_W] : gm_btb_mid0_e[0+:P_W];
  assign gm_btb_sel1_p1 = gm_btb_flight1 ? gm_btb_mid1_e[P_W+:P_W] : gm_btb_mid1_e[0+:P_W];

  // stage registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_btb_rd_row0_p2_q <= {ROW_W{1'b0}};
      gm_btb_rd_row1_p2_q <= {ROW_W{1'b0}};
      gm_btb_rd_vld_p2_q  <= 1'b0;
      gm_btb_rd_ok_p2_q   <= 2'b00;
      gm_btb_mid_vld_p1_q <= 1'b0;
      gm_btb_out_vld_p0_q <= 1'b0;
    end else begin
      gm_btb_rd_row0_p2_q <= gm_btb_next_row0;
      gm_btb_rd_row1_p2_q <= gm_btb_next_row1;
      gm_btb_rd_vld_p2_q  <= gm_btb_next_vld;
      gm_btb_rd_ok_p2_q   <= gm_btb_pred_read & ~gm_btb_stole;
      if (gm_btb_cold) begin
        gm_btb_mid_vld_p1_q <= 1'b0;
        gm_btb_out_vld_p0_q <= 1'b0;
      end else if (gm_btb_adv) begin
        gm_btb_mid_vld_p1_q <= gm_btb_rd_vld_p2_q && gm_btb_en;
        gm_btb_out_vld_p0_q <= gm_btb_mid_vld_e && gm_btb_en;
      end else if (gm_btb_restore) begin
        gm_btb_mid_vld_p1_q <= gm_btb_mid_vld_e;
        gm_btb_out_vld_p0_q <= gm_btb_out_vld_e;
      end
    end
  end

  // stage data, qualified by the valid flops above
  // The restart cycle registers row m's stages whether or not the block advances, because the
  // checkpoint output is gone in the next cycle.
  always @(posedge clk) begin
    if (gm_btb_adv) begin
      gm_btb_mid0_p1_q <= gm_btb_half0_p2;
      gm_btb_mid1_p1_q <= gm_btb_half1_p2;
      gm_btb_mid_row0_p1_q <= gm_btb_rd_row0_p2_q;
      gm_btb_mid_row1_p1_q <= gm_btb_rd_row1_p2_q;
      gm_btb_mid_col_p1_q <= {gm_btb_flight1, gm_btb_flight0};
      gm_btb_out0_p0_q <= gm_btb_sel0_p1;
      gm_btb_out1_p0_q <= gm_btb_sel1_p1;
      gm_btb_out_row0_p0_q <= gm_btb_mid_row0_e;
      gm_btb_out_row1_p0_q <= gm_btb_mid_row1_e;
      gm_btb_out_col_p0_q <= {
        gm_btb_mid_col_e[1], gm_btb_flight1, gm_btb_mid_col_e[0], gm_btb_flight0
      };
    end else if (gm_btb_restore) begin
      gm_btb_mid0_p1_q <= gm_btb_mid0_e;
      gm_btb_mid1_p1_q <= gm_btb_mid1_e;
      gm_btb_mid_row0_p1_q <= gm_btb_mid_row0_e;
      gm_btb_mid_row1_p1_q <= gm_btb_mid_row1_e;
      gm_btb_mid_col_p1_q <= gm_btb_mid_col_e;
      gm_btb_out0_p0_q <= gm_btb_out0_e;
      gm_btb_out1_p0_q <= gm_btb_out1_e;
      gm_btb_out_row0_p0_q <= gm_btb_out_row0_e;
      gm_btb_out_row1_p0_q <= gm_btb_out_row1_e;
      gm_btb_out_col_p0_q <= gm_btb_out_col_e;
    end
  end

  // hit and outputs
  wire [GM_BTB_TAG_W-1:0] gm_btb_tag_p0;
  wire gm_btb_look_p0;

  assign gm_btb_tag_p0 = gm_iag_pc_p0[GM_BTB_TAG_LO_LSB+:GM_BTB_TAG_W] ^
      gm_iag_pc_p0[GM_BTB_TAG_HI_LSB+:GM_BTB_TAG_W];
  assign gm_btb_look_p0 = gm_btb_out_vld_e && gm_btb_en;
  assign gm_btb_hit_p0[0] = gm_btb_look_p0 && gm_btb_out0_e[GM_BTB_P_OK_BIT] &&
      (gm_btb_out0_e[GM_BTB_E_TAG_LSB+:GM_BTB_TAG_W] == gm_btb_tag_p0);
  assign gm_btb_hit_p0[1] = gm_btb_look_p0 && gm_btb_out1_e[GM_BTB_P_OK_BIT] &&
      (gm_btb_out1_e[GM_BTB_E_TAG_LSB+:GM_BTB_TAG_W] == gm_btb_tag_p0);
  assign gm_btb_way0_p0 = gm_btb_out0_e[GM_BTBE_W-1:0];
  assign gm_btb_way1_p0 = gm_btb_out1_e[GM_BTBE_W-1:0];
  assign gm_btb_stall_p0 = gm_btb_rd_vld_p2_q && (gm_btb_rd_ok_p2_q != 2'b11);

  // row fields widened to the checkpoint layout
  wire [GM_BTB_ROW_MAX_W-1:0] gm_btb_rd_row0_x;
  wire [GM_BTB_ROW_MAX_W-1:0] gm_btb_rd_row1_x;
  wire [GM_BTB_ROW_MAX_W-1:0] gm_btb_mid_row0_x;
  wire [GM_BTB_ROW_MAX_W-1:0] gm_btb_mid_row1_x;
  wire [GM_BTB_ROW_MAX_W-1:0] gm_btb_out_row0_x;
  wire [GM_BTB_ROW_MAX_W-1:0] gm_btb_out_row1_x;
  wire [GM_BTB_ROW_MAX_W-1:0] gm_btb_meta_row0_x;
  wire [GM_BTB_ROW_MAX_W-1:0] gm_btb_meta_row1_x;

  assign gm_btb_rd_row0_x[ROW_W-1:0]   = gm_btb_rd_row0_p2_q;
  assign gm_btb_rd_row1_x[ROW_W-1:0]   = gm_btb_rd_row1_p2_q;
  assign gm_btb_mid_row0_x[ROW_W-1:0]  = gm_btb_mid_row0_p1_q;
  assign gm_btb_mid_row1_x[ROW_W-1:0]  = gm_btb_mid_row1_p1_q;
  assign gm_btb_out_row0_x[ROW_W-1:0]  = gm_btb_out_row0_p0_q;
  assign gm_btb_out_row1_x[ROW_W-1:0]  = gm_btb_out_row1_p0_q;
  assign gm_btb_meta_row0_x[ROW_W-1:0] = gm_btb_out_row0_e;
  assign gm_btb_meta_row1_x[ROW_W-1:0] = gm_btb_out_row1_e;

  generate
    if (PAD_W > 0) begin : g_pad
      assign gm_btb_rd_row0_x[GM_BTB_ROW_MAX_W-1:ROW_W]   = {PAD_W{1'b0}};
      assign gm_btb_rd_row1_x[GM_BTB_ROW_MAX_W-1:ROW_W]   = {PAD_W{1'b0}};
      assign gm_btb_mid_row0_x[GM_BTB_ROW_MAX_W-1:ROW_W]  = {PAD_W{1'b0}};
      assign gm_btb_mid_row1_x[GM_BTB_ROW_MAX_W-1:ROW_W]  = {PAD_W{1'b0}};
      assign gm_btb_out_row0_x[GM_BTB_ROW_MAX_W-1:ROW_W]  = {PAD_W{1'b0}};
      assign gm_btb_out_row1_x[GM_BTB_ROW_MAX_W-1:ROW_W]  = {PAD_W{1'b0}};
      assign gm_btb_meta_row0_x[GM_BTB_ROW_MAX_W-1:ROW_W] = {PAD_W{1'b0}};
      assign gm_btb_meta_row1_x[GM_BTB_ROW_MAX_W-1:ROW_W] = {PAD_W{1'b0}};
    end
  endgenerate

  // metadata
  assign gm_btb_meta_p0[GM_BTB_M_ROW0_LSB+:GM_BTB_ROW_MAX_W] = gm_btb_meta_row0_x;
  assign gm_btb_meta_p0[GM_BTB_M_ROW1_LSB+:GM_BTB_ROW_MAX_W] = gm_btb_meta_row1_x;
  assign gm_btb_meta_p0[GM_BTB_M_COL0_LSB+:2] = gm_btb_out_col_e[1:0];
  assign gm_btb_meta_p0[GM_BTB_M_COL1_LSB+:2] = gm_btb_out_col_e[3:2];
  assign gm_btb_meta_p0[GM_BTB_M_LOOK_BIT] = gm_btb_look_p0;
  assign gm_btb_meta_p0[GM_BTB_M_HIT_LSB+:2] = gm_btb_hit_p0;
  assign gm_btb_meta_p0[GM_BTB_M_DINFO_LSB+:GM_DINFO_W] = gm_btb_hit_p0[0] ?
      gm_btb_out0_e[GM_BTBE_DINFO_LSB+:GM_DINFO_W] : gm_btb_out1_e[GM_BTBE_DINFO_LSB+:GM_DINFO_W];

  // checkpoint
  assign gm_btb_snap_p0 = {
    gm_btb_rd_vld_p2_q,
    gm_btb_rd_row1_x,
    gm_btb_rd_row0_x,
    gm_btb_mid_vld_p1_q,
    gm_btb_mid_col_p1_q,
    gm_btb_mid_row1_x,
    gm_btb_mid_row0_x,
    gm_btb_mid1_p1_q,
    gm_btb_mid0_p1_q,
    gm_btb_out_vld_p0_q,
    gm_btb_out_col_p0_q,
    gm_btb_out_row1_x,
    gm_btb_out_row0_x,
    gm_btb_out1_p0_q,
    gm_btb_out0_p0_q
  };

  // training
  gm_btb_train #(
      .ROW_W(ROW_W)
  ) u_train (
      .clk                 (clk),
      .rst_n               (rst_n),
      .gm_btb_en           (gm_btb_en),
      .gm_btb_flush        (gm_btb_flush),
      .gm_cfg_part_en      (gm_cfg_part_en),
      .gm_ghm_trn_urgent   (gm_ghm_trn_urgent),
      .gm_btb_restore      (gm_btb_restore || gm_btb_ahead),
      .gm_iag_rdr_valid    (gm_iag_rdr_valid),
      .gm_ghm_trn_btb_valid(gm_ghm_trn_btb_valid),
      .gm_ghm_trn_btb_rec  (gm_ghm_trn_btb_rec),
      .gm_btb_trn_ready    (gm_btb_trn_ready),
      .gm_btb_pred_read    (gm_btb_pred_read),
      .gm_btb_pred_bank    (gm_btb_pred_bank),
      .gm_btb_stole        (gm_btb_stole),
      .gm_btb_rdata        (gm_btb_rdata),
      .gm_btb_rowv0        (gm_btb_rowv0_q),
      .gm_btb_rowv1        (gm_btb_rowv1_q),
      .gm_btb_trn_rd_go    (gm_btb_trn_rd_go),
      .gm_btb_trn_rd_row0  (gm_btb_trn_rd_row0),
      .gm_btb_trn_rd_row1  (gm_btb_trn_rd_row1),
      .gm_btb_trn_wr_go    (gm_btb_trn_wr_go),
      .gm_btb_trn_wr_way   (gm_btb_trn_wr_way),
      .gm_btb_trn_wr_row   (gm_btb_trn_wr_row),
      .gm_btb_trn_wr_data  (gm_btb_trn_wr_data)
  );

endmodule
