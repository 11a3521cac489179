module gm_tpf_hist (
    clk,
    rst_n,
    gm_tpf_app_valid,
    gm_tpf_app_line,
    gm_tpf_app_owner,
    gm_tpf_head,
    gm_tpf_rd_req,
    gm_tpf_rd_pos,
    gm_tpf_rd_grant,
    gm_tpf_rd_line,
    gm_tpf_rd_owner
);

  `include "gm_defs.vh"
  // the geometry is declared whole and each module uses a subset
  /* verilator lint_off UNUSEDPARAM */
  `include "gm_tpf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer ROWS = GM_TPF_HIST_ROWS;
  parameter integer POS_W = GM_TPF_HIST_POS_W;

  localparam integer ROW_AW = POS_W - 2;
  localparam integer LINE_W = GM_TPF_LINE_W;
  localparam integer REC_W = GM_TPF_REC_W;
  localparam integer ROW_W = GM_TPF_REC_PER_ROW * REC_W;

  input clk;
  input rst_n;
  input gm_tpf_app_valid;
  input [LINE_W-1:0] gm_tpf_app_line;
  input [GM_OWNER_W-1:0] gm_tpf_app_owner;
  output [POS_W-1:0] gm_tpf_head;
  input gm_tpf_rd_req;
  input [POS_W-1:0] gm_tpf_rd_pos;
  output gm_tpf_rd_grant;
  output [LINE_W-1:0] gm_tpf_rd_line;
  output [GM_OWNER_W-1:0] gm_tpf_rd_owner;

  reg [POS_W-1:0] gm_tpf_head_q;
  reg [ROW_W-1:0] gm_tpf_buf_q;
  reg gm_tpf_row_wr_q;
  reg [ROW_AW-1:0] gm_tpf_row_addr_q;

  // append into the write buffer
  wire [REC_W-1:0] gm_tpf_app_rec;
  assign gm_tpf_app_rec = {
    {(REC_W - LINE_W - GM_OWNER_W) {1'b0}}, gm_tpf_app_owner, gm_tpf_app_line
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_tpf_head_q <= {POS_W{1'b0}};
      gm_tpf_row_wr_q <= 1'b0;
      gm_tpf_row_addr_q <= {ROW_AW{1'b0}};
    end else begin
      gm_tpf_row_wr_q <= gm_tpf_app_valid && (gm_tpf_head_q[1:0] == 2'd3);
      if (gm_tpf_app_valid) begin
        gm_tpf_head_q <= gm_tpf_head_q + {{(POS_W - 1) {1'b0}}, 1'b1};
        gm_tpf_row_addr_q <= gm_tpf_head_q[POS_W-1:2];
      end
    end
  end

  // the buffer holds records only, each read is qualified by the head
  always @(posedge clk) begin
    if (gm_tpf_app_valid) begin
      gm_tpf_buf_q[gm_tpf_head_q[1:0]*REC_W+:REC_W] <= gm_tpf_app_rec;
    end
  end

  assign gm_tpf_head = gm_tpf_head_q;

  // stream read: a record of the head's row that is already appended comes from the buffer
  wire gm_tpf_from_buf = (gm_tpf_rd_pos[POS_W-1:2] == gm_tpf_head_q[POS_W-1:2]) &&
      (gm_tpf_rd_pos[1:0] < gm_tpf_head_q[1:0]);
  wire gm_tpf_ram_read = gm_tpf_rd_req && !gm_tpf_from_buf && !gm_tpf_row_wr_q;

  assign gm_tpf_rd_grant = gm_tpf_rd_req && (gm_tpf_from_buf || !gm_tpf_row_wr_q);

  reg gm_tpf_rd_buf_q;
  reg [1:0] gm_tpf_rd_slot_q;
  reg [REC_W-1:0] gm_tpf_rd_rec_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_tpf_rd_buf_q  <= 1'b0;
      gm_tpf_rd_slot_q <= 2'd0;
    end else if (gm_tpf_rd_grant) begin
      gm_tpf_rd_buf_q  <= gm_tpf_from_buf;
      gm_tpf_rd_slot_q <= gm_tpf_rd_pos[1:0];
    end
  end

  always @(posedge clk) begin
    if (gm_tpf_rd_grant) begin
      gm_tpf_rd_rec_q <= gm_tpf_buf_q[gm_tpf_rd_pos[1:0]*REC_W+:REC_W];
    end
  end

  wire [ROW_W-1:0] gm_tpf_ram_row;

  gm_ram_sp #(
      .DEPTH(ROWS),
      .WIDTH(ROW_W)
  ) u_ram (
      .clk  (clk),
      .ce   (gm_tpf_row_wr_q || gm_tpf_ram_read),
      .we   (gm_tpf_row_wr_q),
      .addr (gm_tpf_row_wr_q ? gm_tpf_row_addr_q : gm_tpf_rd_pos[POS_W-1:2]),
      .wdata(gm_tpf_buf_q),
      .rdata(gm_tpf_ram_row)
  );

  wire [REC_W-1:0] gm_tpf_rd_rec = gm_tpf_rd_buf_q ? gm_tpf_rd_rec_q :
      gm_tpf_ram_row[gm_tpf_rd_slot_q*REC_W+:REC_W];

  assign gm_tpf_rd_line  = gm_tpf_rd_rec[GM_TPF_REC_LINE_LSB+:LINE_W];
  assign gm_tpf_rd_owner = gm_tpf_rd_rec[GM_TPF_REC_OWNER_LSB+:GM_OWNER_W];

  wire gm_tpf_unused = &{1'b0, gm_tpf_rd_rec[REC_W-1:LINE_W+GM_OWNER_W]};

endmodule
