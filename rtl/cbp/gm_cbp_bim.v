module gm_cbp_bim (
    clk,
    rst_n,
    gm_iag_adv_p0,
    gm_iag_pc_p0,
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
    gm_cbp_cand0_p1,
    gm_cbp_cand1_p1,
    gm_cbp_common_p1,
    gm_cbp_op_valid_t,
    gm_cbp_op_t,
    gm_cbp_op_ready_t,
    gm_cbp_flush_t,
    gm_cbp_steal_q,
    gm_cbp_wait_t,
    gm_cbp_miss_q
);

  `include "gm_defs.vh"

  localparam integer FLY3 = {28'd0, GM_CBP_FLY_BIM[3:0]};
  localparam integer FLY2 = {28'd0, GM_CBP_FLY_BIM[7:4]};
  localparam integer FLY1 = {28'd0, GM_CBP_FLY_BIM[11:8]};
  localparam integer ROW_W = GM_CBP_BIM_ROW_W;
  localparam integer ROWS = 256;
  localparam integer ENT_W = GM_CBP_BENT_W;
  localparam integer RAM_W = 64 * ENT_W;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_READ = 2'd1;
  localparam [1:0] ST_CAPTURE = 2'd2;
  localparam [1:0] ST_WRITE = 2'd3;

  input clk;
  input rst_n;
  input gm_iag_adv_p0;
  input [GM_VA_W-1:0] gm_iag_pc_p0;
  input gm_cbp_en;
  input gm_cfg_part_en;
  input [GM_OWNER_W-1:0] gm_cfg_owner;
  input gm_cbp_s3_valid;
  input gm_iag_ahead_p0;
  input gm_cbp_ahead_s3_valid;
  input [GM_CBP_BS3_W-1:0] gm_cbp_ahead_s3;
  input gm_iag_restore_p0;
  input [GM_CBP_BSNAP_W-1:0] gm_cbp_restore_snap;
  output [GM_CBP_BSNAP_W-1:0] gm_cbp_snap;
  output [ENT_W-1:0] gm_cbp_cand0_p1;
  output [ENT_W-1:0] gm_cbp_cand1_p1;
  output [GM_CBP_BC_W-1:0] gm_cbp_common_p1;
  input gm_cbp_op_valid_t;
  input [GM_CBP_BOP_W-1:0] gm_cbp_op_t;
  output gm_cbp_op_ready_t;
  input gm_cbp_flush_t;
  input gm_cbp_steal_q;
  output gm_cbp_wait_t;
  output gm_cbp_miss_q;

  integer i;

  // index; the bank bit mixes in a low pc bit so that the blocks of one loop spread over both banks
  wire [GM_CBP_BS3_W-1:0] gm_cbp_s3_next;

  assign gm_cbp_s3_next[GM_CBP_BS3_ROW_LSB+:ROW_W] = gm_iag_pc_p0[8:1] ^ gm_iag_pc_p0[16:9];
  assign gm_cbp_s3_next[GM_CBP_BS3_COLP_LSB+:2] = {
    gm_iag_pc_p0[18] ^ gm_iag_pc_p0[2], gm_iag_pc_p0[17] ^ gm_iag_pc_p0[4]
  };

  // stage registers
  wire [GM_CBP_BS3_W-1:0] gm_cbp_s3_q;
  wire [GM_CBP_BS2_W-1:0] gm_cbp_s2_e;
  wire [GM_CBP_BS1_W-1:0] gm_cbp_s1_e;
  wire [GM_CBP_BS2_W-1:0] gm_cbp_s2_next;
  wire [GM_CBP_BS1_W-1:0] gm_cbp_s1_next;
  wire [ROW_W-1:0] gm_cbp_ahead_row;
  wire gm_cbp_ahead_bank;

  assign gm_cbp_ahead_row  = gm_cbp_ahead_s3[GM_CBP_BS3_ROW_LSB+:ROW_W];
  assign gm_cbp_ahead_bank = gm_cbp_ahead_s3[GM_CBP_BS3_COLP_LSB+1];

  gm_cbp_stages #(
      .S3_W(GM_CBP_BS3_W),
      .S2_W(GM_CBP_BS2_W),
      .S1_W(GM_CBP_BS1_W)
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

  // split each row over two banks by the upper pc column bit, so training finds a free bank
  // in most cycles, and keep a valid per half
  localparam integer HALF_W = RAM_W / 2;

  reg [2*ROWS-1:0] gm_cbp_half_valid_q;
  reg [GM_OWNER_W-1:0] gm_cbp_row_owner_q[0:ROWS-1];

  // prediction port use
  wire gm_cbp_pred_read;
  wire [ROW_W-1:0] gm_cbp_pred_row;
  wire gm_cbp_pred_bank;

  assign gm_cbp_pred_read = gm_cbp_en && (gm_iag_ahead_p0 ? gm_cbp_ahead_s3_valid :
                                          (gm_iag_adv_p0 || gm_cbp_s3_valid));
  assign gm_cbp_pred_row = gm_iag_ahead_p0 ? gm_cbp_ahead_row :
      gm_iag_adv_p0 ? gm_cbp_s3_next[GM_CBP_BS3_ROW_LSB+:ROW_W] : gm_cbp_s3_q[GM_CBP_BS3_ROW_LSB+:ROW_W];
  assign gm_cbp_pred_bank = gm_iag_ahead_p0 ? gm_cbp_ahead_bank :
      gm_iag_adv_p0 ? gm_cbp_s3_next[GM_CBP_BS3_COLP_LSB+1] : gm_cbp_s3_q[GM_CBP_BS3_COLP_LSB+1];

  // training engine: one operation in read or write, one waiting behind it
  reg [1:0] gm_cbp_state_q;
  reg [1:0] gm_cbp_state_next;
  reg [GM_CBP_BOP_W-1:0] gm_cbp_op_q;
  reg [GM_CBP_BOP_W-1:0] gm_cbp_pend_q;
  reg gm_cbp_pend_valid_q;
  reg [HALF_W-1:0] gm_cbp_buf_q;
  reg [ROW_W:0] gm_cbp_buf_half_q;
  reg gm_cbp_buf_valid_q;
  reg gm_cbp_miss_q;
  reg [HALF_W-1:0] gm_cbp_merged;
  wire [HALF_W-1:0] gm_cbp_rdata0;
  wire [HALF_W-1:0] gm_cbp_rdata1;
  wire [ROW_W-1:0] gm_cbp_op_row;
  wire gm_cbp_op_bank;
  wire [ROW_W:0] gm_cbp_op_half;
  wire [GM_OWNER_W-1:0] gm_cbp_op_owner;
  wire gm_cbp_foreign;
  wire gm_cbp_writing;
  wire [HALF_W-1:0] gm_cbp_rdata_op;
  wire [HALF_W-1:0] gm_cbp_base;
  wire gm_cbp_same;
  wire gm_cbp_port_need;
  wire gm_cbp_conflict;
  wire gm_cbp_grant;
  wire gm_cbp_trn_go;
  wire gm_cbp_write;
  wire gm_cbp_done;

  assign gm_cbp_op_row = gm_cbp_op_q[GM_CBP_BOP_ROW_LSB+:ROW_W];
  assign gm_cbp_op_bank = gm_cbp_op_q[GM_CBP_BOP_COL_LSB+5];
  assign gm_cbp_op_half = {gm_cbp_op_row, gm_cbp_op_bank};
  assign gm_cbp_op_owner = gm_cbp_op_q[GM_CBP_BOP_OWNER_LSB+:GM_OWNER_W];
  assign gm_cbp_foreign = gm_cfg_part_en && (gm_cbp_row_owner_q[gm_cbp_op_row] != gm_cbp_op_owner);
  assign gm_cbp_writing = (gm_cbp_state_q == ST_CAPTURE) || (gm_cbp_state_q == ST_WRITE);
  assign gm_cbp_rdata_op = gm_cbp_op_bank ? gm_cbp_rdata1 : gm_cbp_rdata0;
  assign gm_cbp_base = (gm_cbp_state_q == ST_CAPTURE) ? gm_cbp_rdata_op : gm_cbp_buf_q;

  // a half that the update leaves as it was read is not written back
  assign gm_cbp_same = gm_cbp_writing && (gm_cbp_merged == gm_cbp_base);
  assign gm_cbp_port_need = (gm_cbp_state_q == ST_READ) || (gm_cbp_writing && !gm_cbp_same);
  assign gm_cbp_conflict = gm_cbp_pred_read && (gm_cbp_pred_bank == gm_cbp_op_bank);
  assign gm_cbp_grant = !gm_cbp_conflict || (gm_cbp_steal_q && !gm_iag_restore_p0 && !gm_iag_ahead_p0);
  assign gm_cbp_trn_go = gm_cbp_port_need && gm_cbp_grant && !gm_cbp_flush_t;
  assign gm_cbp_write = gm_cbp_trn_go && gm_cbp_writing;
  assign gm_cbp_done = gm_cbp_writing && (gm_cbp_same || gm_cbp_grant) && !gm_cbp_flush_t;
  assign gm_cbp_wait_t = gm_cbp_port_need && !gm_cbp_grant && !gm_cbp_flush_t;
  assign gm_cbp_op_ready_t = !gm_cbp_pend_valid_q;

  // next operation, the waiting one first; one on the row just written waits a cycle unless it
  // continues the same half for the same owner, because the write may take the row for its owner
  wire gm_cbp_from_wait;
  wire [GM_CBP_BOP_W-1:0] gm_cbp_start_op;
  wire [ROW_W-1:0] gm_cbp_start_row;
  wire [ROW_W:0] gm_cbp_start_half;
  wire [GM_OWNER_W-1:0] gm_cbp_start_owner;
  wire gm_cbp_follow;
  wire gm_cbp_clash;
  wire gm_cbp_start;
  wire gm_cbp_fresh;
  wire gm_cbp_match;

  assign gm_cbp_from_wait = gm_cbp_pend_valid_q;
  assign gm_cbp_start_op = gm_cbp_from_wait ? gm_cbp_pend_q : gm_cbp_op_t;
  assign gm_cbp_start_row = gm_cbp_start_op[GM_CBP_BOP_ROW_LSB+:ROW_W];
  assign gm_cbp_start_half = {gm_cbp_start_row, gm_cbp_start_op[GM_CBP_BOP_COL_LSB+5]};
  assign gm_cbp_start_owner = gm_cbp_start_op[GM_CBP_BOP_OWNER_LSB+:GM_OWNER_W];
  assign gm_cbp_follow = (gm_cbp_start_half == gm_cbp_op_half) &&
      (gm_cbp_start_owner == gm_cbp_op_owner);
  assign gm_cbp_clash = gm_cbp_done && (gm_cbp_start_row == gm_cbp_op_row) && !gm_cbp_follow;
  assign gm_cbp_start = ((gm_cbp_state_q == ST_IDLE) || gm_cbp_done) &&
      (gm_cbp_from_wait || gm_cbp_op_valid_t) && !gm_cbp_clash && !gm_cbp_flush_t;
  assign gm_cbp_fresh = !(gm_cbp_done && gm_cbp_follow) &&
      (!gm_cbp_half_valid_q[gm_cbp_start_half] ||
       (gm_cfg_part_en && gm_cbp_row_owner_q[gm_cbp_start_row] != gm_cbp_start_owner));
  assign gm_cbp_match = gm_cbp_done ? gm_cbp_follow :
      (gm_cbp_buf_valid_q && gm_cbp_buf_half_q == gm_cbp_start_half);

  always @(*) begin
    gm_cbp_state_next = gm_cbp_state_q;
    case (gm_cbp_state_q)
      ST_IDLE: gm_cbp_state_next = ST_IDLE;
      ST_READ: if (gm_cbp_grant) gm_cbp_state_next = ST_CAPTURE;
      default: gm_cbp_state_next = gm_cbp_done ? ST_IDLE : ST_WRITE;
    endcase
    if (gm_cbp_start) begin
      gm_cbp_state_next = (gm_cbp_fresh || gm_cbp_match) ? ST_WRITE : ST_READ;
    end
    if (gm_cbp_flush_t) begin
      gm_cbp_state_next = ST_IDLE;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_cbp_state_q <= ST_IDLE;
      gm_cbp_op_q <= {GM_CBP_BOP_W{1'b0}};
      gm_cbp_pend_valid_q <= 1'b0;
      gm_cbp_buf_half_q <= {(ROW_W + 1) {1'b0}};
      gm_cbp_buf_valid_q <= 1'b0;
      gm_cbp_miss_q <= 1'b0;
      gm_cbp_half_valid_q <= {(2 * ROWS) {1'b0}};
    end else begin
      gm_cbp_state_q <= gm_cbp_state_next;
      gm_cbp_miss_q  <= gm_cbp_trn_go && gm_cbp_conflict;
      if (gm_cbp_flush_t) begin
        gm_cbp_buf_valid_q  <= 1'b0;
        gm_cbp_pend_valid_q <= 1'b0;
        gm_cbp_half_valid_q <= {(2 * ROWS) {1'b0}};
      end else begin
        if (gm_cbp_start && gm_cbp_fresh) begin
          gm_cbp_buf_half_q  <= gm_cbp_start_half;
          gm_cbp_buf_valid_q <= 1'b1;
        end else if (gm_cbp_done || gm_cbp_state_q == ST_CAPTURE) begin
          gm_cbp_buf_half_q  <= gm_cbp_op_half;
          gm_cbp_buf_valid_q <= 1'b1;
        end
        if (gm_cbp_start) begin
          gm_cbp_op_q <= gm_cbp_start_op;
        end
        if (gm_cbp_op_valid_t && !(gm_cbp_start && !gm_cbp_from_wait)) begin
          gm_cbp_pend_valid_q <= 1'b1;
        end else if (gm_cbp_start) begin
          gm_cbp_pend_valid_q <= 1'b0;
        end

        // a write from another owner takes the row, so invalidate the other half
        if (gm_cbp_write) begin
          gm_cbp_half_valid_q[gm_cbp_op_half] <= 1'b1;
          if (gm_cbp_foreign) begin
            gm_cbp_half_valid_q[{gm_cbp_op_row, !gm_cbp_op_bank}] <= 1'b0;
          end
        end
      end
    end
  end

  // owner, waiting operation and row buffer hold data only
  always @(posedge clk) begin
    if (gm_cbp_write) begin
      gm_cbp_row_owner_q[gm_cbp_op_row] <= gm_cbp_op_owner;
    end
    if (gm_cbp_op_valid_t && !(gm_cbp_start && !gm_cbp_from_wait)) begin
      gm_cbp_pend_q <= gm_cbp_op_t;
    end
    if (gm_cbp_start && gm_cbp_fresh) begin
      gm_cbp_buf_q <= {32{GM_CBP_BENT_INIT}};
    end else if (gm_cbp_done) begin
      gm_cbp_buf_q <= gm_cbp_merged;
    end else if (gm_cbp_state_q == ST_CAPTURE) begin
      gm_cbp_buf_q <= gm_cbp_rdata_op;
    end
  end

  // counter update, merged straight from the macro in the cycle its data returns
  wire [4:0] gm_cbp_op_col;
  wire [1:0] gm_cbp_op_en;
  wire [1:0] gm_cbp_op_dir;
  reg  [1:0] gm_cbp_ctr;

  assign gm_cbp_op_col = gm_cbp_op_q[GM_CBP_BOP_COL_LSB+:5];
  assign gm_cbp_op_en  = gm_cbp_op_q[GM_CBP_BOP_EN_LSB+:2];
  assign gm_cbp_op_dir = gm_cbp_op_q[GM_CBP_BOP_DIR_LSB+:2];

  always @(*) begin
    gm_cbp_merged = gm_cbp_base;
    for (i = 0; i < 2; i = i + 1) begin
      gm_cbp_ctr = gm_cbp_base[gm_cbp_op_col*ENT_W+i*2+:2];
      if (gm_cbp_op_en[i]) begin
        if (gm_cbp_op_dir[i] && gm_cbp_ctr != 2'd3) gm_cbp_ctr = gm_cbp_ctr + 2'd1;
        if (!gm_cbp_op_dir[i] && gm_cbp_ctr != 2'd0) gm_cbp_ctr = gm_cbp_ctr - 2'd1;
      end
      gm_cbp_merged[gm_cbp_op_col*ENT_W+i*2+:2] = gm_cbp_ctr;
    end
  end

  // banks
  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      wire gm_cbp_trn_here;
      wire gm_cbp_pred_here;
      wire [HALF_W-1:0] gm_cbp_rdata;
      assign gm_cbp_trn_here  = gm_cbp_trn_go && (gm_cbp_op_bank == bank);
      assign gm_cbp_pred_here = gm_cbp_pred_read && (gm_cbp_pred_bank == bank);

      gm_ram_sp #(
          .DEPTH(ROWS),
          .WIDTH(HALF_W)
      ) u_ram (
          .clk  (clk),
          .ce   (gm_cbp_trn_here || gm_cbp_pred_here),
          .we   (gm_cbp_trn_here && gm_cbp_writing),
          .addr (gm_cbp_trn_here ? gm_cbp_op_row : gm_cbp_pred_row),
          .wdata(gm_cbp_merged),
          .rdata(gm_cbp_rdata)
      );
    end
  endgenerate

  assign gm_cbp_rdata0 = g_bank[0].gm_cbp_rdata;
  assign gm_cbp_rdata1 = g_bank[1].gm_cbp_rdata;

  // k-3: eight entries by pc bits of B(k-4) and B(k-3)
  wire [ROW_W-1:0] gm_cbp_row_p3;
  wire [1:0] gm_cbp_colp_p3;
  wire gm_cbp_b3_p3;
  wire gm_cbp_ok_p3;
  wire [HALF_W-1:0] gm_cbp_rdata_p3;
  wire [8*ENT_W-1:0] gm_cbp_ents_p3;

  assign gm_cbp_row_p3 = gm_cbp_s3_q[GM_CBP_BS3_ROW_LSB+:ROW_W];
  assign gm_cbp_colp_p3 = gm_cbp_s3_q[GM_CBP_BS3_COLP_LSB+:2];
  assign gm_cbp_b3_p3 = gm_iag_pc_p0[FLY3];
  assign gm_cbp_rdata_p3 = gm_cbp_colp_p3[1] ? gm_cbp_rdata1 : gm_cbp_rdata0;
  assign gm_cbp_ok_p3 = gm_cbp_en && gm_cbp_half_valid_q[{gm_cbp_row_p3, gm_cbp_colp_p3[1]}] &&
      (!gm_cfg_part_en || gm_cbp_row_owner_q[gm_cbp_row_p3] == gm_cfg_owner);
  assign gm_cbp_ents_p3 = gm_cbp_ok_p3 ?
      gm_cbp_rdata_p3[{gm_cbp_colp_p3[0], gm_cbp_b3_p3}*8*ENT_W+:8*ENT_W] : {8{GM_CBP_BENT_INIT}};
  assign gm_cbp_s2_next[GM_CBP_BS2_ROW_LSB+:ROW_W] = gm_cbp_row_p3;
  assign gm_cbp_s2_next[GM_CBP_BS2_COLP_LSB+:2] = gm_cbp_colp_p3;
  assign gm_cbp_s2_next[GM_CBP_BS2_B3_BIT] = gm_cbp_b3_p3;
  assign gm_cbp_s2_next[GM_CBP_BS2_OK_BIT] = gm_cbp_ok_p3;
  assign gm_cbp_s2_next[GM_CBP_BS2_ENT_LSB+:8*ENT_W] = gm_cbp_ents_p3;

  // k-2: column by B(k-2)
  wire gm_cbp_b2_p2;

  assign gm_cbp_b2_p2 = gm_iag_pc_p0[FLY2];
  assign gm_cbp_s1_next[0+:GM_CBP_BS2_B3_BIT+1] = gm_cbp_s2_e[0+:GM_CBP_BS2_B3_BIT+1];
  assign gm_cbp_s1_next[GM_CBP_BS1_B2_BIT] = gm_cbp_b2_p2;
  assign gm_cbp_s1_next[GM_CBP_BS1_OK_BIT] = gm_cbp_s2_e[GM_CBP_BS2_OK_BIT];
  assign gm_cbp_s1_next[GM_CBP_BS1_ENT_LSB+:4*ENT_W] =
      gm_cbp_s2_e[GM_CBP_BS2_ENT_LSB+gm_cbp_b2_p2*4*ENT_W+:4*ENT_W];

  // k-1: column by B(k-1), both candidates for B(k)
  wire gm_cbp_b1_p1;

  assign gm_cbp_b1_p1 = gm_iag_pc_p0[FLY1];
  assign gm_cbp_cand0_p1 = gm_cbp_s1_e[GM_CBP_BS1_ENT_LSB+gm_cbp_b1_p1*2*ENT_W+:ENT_W];
  assign gm_cbp_cand1_p1 = gm_cbp_s1_e[GM_CBP_BS1_ENT_LSB+(gm_cbp_b1_p1*2+1)*ENT_W+:ENT_W];
  assign gm_cbp_common_p1[0+:GM_CBP_BC_B2_BIT+1] = gm_cbp_s1_e[0+:GM_CBP_BS1_B2_BIT+1];
  assign gm_cbp_common_p1[GM_CBP_BC_B1_BIT] = gm_cbp_b1_p1;
  assign gm_cbp_common_p1[GM_CBP_BC_OK_BIT] = gm_cbp_s1_e[GM_CBP_BS1_OK_BIT];

endmodule
