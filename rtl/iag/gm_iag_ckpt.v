module gm_iag_ckpt (
    clk,
    rst_n,
    gm_iag_ckpt_rd,
    gm_iag_ckpt_rd_idx,
    gm_iag_ckpt_wr,
    gm_iag_ckpt_wr_idx,
    gm_iag_ckpt_wdata,
    gm_iag_ckpt_clr,
    gm_iag_ckpt_clr_idx,
    gm_iag_ckpt_clr2,
    gm_iag_ckpt_clr2_idx,
    gm_iag_ckpt_written,
    gm_iag_ckpt_done,
    gm_iag_ckpt_rdata
);

  parameter integer FTQ_ENTRIES = 32;
  parameter integer FTQ_IDX_W = 5;
  parameter integer SNAP_W = 1280;

  input clk;
  input rst_n;
  input gm_iag_ckpt_rd;
  input [FTQ_IDX_W-1:0] gm_iag_ckpt_rd_idx;
  input gm_iag_ckpt_wr;
  input [FTQ_IDX_W-1:0] gm_iag_ckpt_wr_idx;
  input [SNAP_W-1:0] gm_iag_ckpt_wdata;
  input gm_iag_ckpt_clr;
  input [FTQ_IDX_W-1:0] gm_iag_ckpt_clr_idx;
  input gm_iag_ckpt_clr2;
  input [FTQ_IDX_W-1:0] gm_iag_ckpt_clr2_idx;
  output gm_iag_ckpt_written;
  output gm_iag_ckpt_done;
  output [SNAP_W-1:0] gm_iag_ckpt_rdata;

  // the macro is 64 rows deep, so smaller queues leave rows unused
  localparam integer RAM_DEPTH = (FTQ_ENTRIES < 64) ? 64 : FTQ_ENTRIES;
  localparam integer RAM_ADDR_W = $clog2(RAM_DEPTH);

  reg [FTQ_ENTRIES-1:0] gm_iag_ckpt_written_q;
  wire [FTQ_IDX_W-1:0] gm_iag_ckpt_idx;
  wire [RAM_ADDR_W-1:0] gm_iag_ckpt_addr;
  wire gm_iag_ckpt_we;

  // a read owns the port in its cycle and the write waits for a later one
  assign gm_iag_ckpt_we   = gm_iag_ckpt_wr && !gm_iag_ckpt_rd;
  assign gm_iag_ckpt_done = gm_iag_ckpt_we;

  assign gm_iag_ckpt_idx  = gm_iag_ckpt_rd ? gm_iag_ckpt_rd_idx : gm_iag_ckpt_wr_idx;
  assign gm_iag_ckpt_addr = {{(RAM_ADDR_W - FTQ_IDX_W) {1'b0}}, gm_iag_ckpt_idx};

  gm_ram_sp #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(SNAP_W)
  ) u_ram (
      .clk  (clk),
      .ce   (gm_iag_ckpt_rd || gm_iag_ckpt_we),
      .we   (gm_iag_ckpt_we),
      .addr (gm_iag_ckpt_addr),
      .wdata(gm_iag_ckpt_wdata),
      .rdata(gm_iag_ckpt_rdata)
  );

  // row written since its entry was last allocated
  integer i;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_iag_ckpt_written_q <= {FTQ_ENTRIES{1'b0}};
    end else begin
      for (i = 0; i < FTQ_ENTRIES; i = i + 1) begin
        if ((gm_iag_ckpt_clr && (gm_iag_ckpt_clr_idx == i[FTQ_IDX_W-1:0])) ||
            (gm_iag_ckpt_clr2 && (gm_iag_ckpt_clr2_idx == i[FTQ_IDX_W-1:0]))) begin
          gm_iag_ckpt_written_q[i] <= 1'b0;
        end else if (gm_iag_ckpt_we && (gm_iag_ckpt_wr_idx == i[FTQ_IDX_W-1:0])) begin
          gm_iag_ckpt_written_q[i] <= 1'b1;
        end
      end
    end
  end

  assign gm_iag_ckpt_written = gm_iag_ckpt_written_q[gm_iag_ckpt_rd_idx];

endmodule
