module gm_fifo (
    clk,
    rst_n,
    gm_fifo_clear,
    gm_fifo_push,
    gm_fifo_push_data,
    gm_fifo_pop,
    gm_fifo_head,
    gm_fifo_full,
    gm_fifo_empty,
    gm_fifo_count
);

  // DEPTH is a power of two, at least 2
  parameter integer DEPTH = 4;
  parameter integer WIDTH = 8;

  // a clear keeps the head entry unless it is popped in the same cycle, so a presented valid
  // never drops
  parameter integer CLEAR_KEEPS_HEAD = 0;

  localparam integer PTR_W = $clog2(DEPTH);
  localparam integer COUNT_W = $clog2(DEPTH + 1);

  input clk;
  input rst_n;
  input gm_fifo_clear;
  input gm_fifo_push;
  input [WIDTH-1:0] gm_fifo_push_data;
  input gm_fifo_pop;
  output [WIDTH-1:0] gm_fifo_head;
  output gm_fifo_full;
  output gm_fifo_empty;
  output [COUNT_W-1:0] gm_fifo_count;

  reg [DEPTH*WIDTH-1:0] gm_fifo_data_q;
  reg [PTR_W-1:0] gm_fifo_rd_q;
  reg [PTR_W-1:0] gm_fifo_wr_q;
  reg [COUNT_W-1:0] gm_fifo_count_q;

  wire [PTR_W-1:0] gm_fifo_ptr_one = {{(PTR_W - 1) {1'b0}}, 1'b1};
  wire [PTR_W-1:0] gm_fifo_pop_step = {{(PTR_W - 1) {1'b0}}, gm_fifo_pop};
  wire gm_fifo_kept = (CLEAR_KEEPS_HEAD != 0) && !gm_fifo_empty && !gm_fifo_pop;

  // pointers and count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_fifo_rd_q <= {PTR_W{1'b0}};
      gm_fifo_wr_q <= {PTR_W{1'b0}};
      gm_fifo_count_q <= {COUNT_W{1'b0}};
    end else if (gm_fifo_clear && (CLEAR_KEEPS_HEAD != 0)) begin
      gm_fifo_rd_q <= gm_fifo_rd_q + gm_fifo_pop_step;
      gm_fifo_wr_q <= gm_fifo_rd_q + gm_fifo_pop_step + {{(PTR_W - 1) {1'b0}}, gm_fifo_kept};
      gm_fifo_count_q <= {{(COUNT_W - 1) {1'b0}}, gm_fifo_kept};
    end else if (gm_fifo_clear) begin
      gm_fifo_rd_q <= {PTR_W{1'b0}};
      gm_fifo_wr_q <= {PTR_W{1'b0}};
      gm_fifo_count_q <= {COUNT_W{1'b0}};
    end else begin
      if (gm_fifo_push) begin
        gm_fifo_wr_q <= gm_fifo_wr_q + gm_fifo_ptr_one;
      end
      if (gm_fifo_pop) begin
        gm_fifo_rd_q <= gm_fifo_rd_q + gm_fifo_ptr_one;
      end
      gm_fifo_count_q <= gm_fifo_count_q + {{(COUNT_W - 1) {1'b0}}, gm_fifo_push} -
          {{(COUNT_W - 1) {1'b0}}, gm_fifo_pop};
    end
  end

  // entries, not reset
  always @(posedge clk) begin
    if (gm_fifo_push) begin
      gm_fifo_data_q[gm_fifo_wr_q*WIDTH+:WIDTH] <= gm_fifo_push_data;
    end
  end

  assign gm_fifo_head  = gm_fifo_data_q[gm_fifo_rd_q*WIDTH+:WIDTH];
  assign gm_fifo_full  = gm_fifo_count_q == DEPTH[COUNT_W-1:0];
  assign gm_fifo_empty = gm_fifo_count_q == {COUNT_W{1'b0}};
  assign gm_fifo_count = gm_fifo_count_q;

endmodule
