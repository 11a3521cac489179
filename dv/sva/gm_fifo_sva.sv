module gm_fifo_sva #(
    parameter int DEPTH = 4,
    parameter int WIDTH = 8,
    parameter int CLEAR_KEEPS_HEAD = 0,
    localparam int PTR_W = $clog2(DEPTH),
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic gm_fifo_clear,
    input logic gm_fifo_push,
    input logic gm_fifo_pop,
    input logic [WIDTH-1:0] gm_fifo_head,
    input logic gm_fifo_full,
    input logic gm_fifo_empty,
    input logic [COUNT_W-1:0] gm_fifo_count,
    input logic [PTR_W-1:0] gm_fifo_rd_q,
    input logic [PTR_W-1:0] gm_fifo_wr_q
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // the pointers wrap by overflow
  if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : g_depth
    $error("gm_fifo: DEPTH %0d is not a power of two of at least 2", DEPTH);
  end

  // count and flags
  a_count_bound :
  assert property (gm_fifo_count <= COUNT_W'(DEPTH));
  a_full_flag :
  assert property (gm_fifo_full == (gm_fifo_count == COUNT_W'(DEPTH)));
  a_empty_flag :
  assert property (gm_fifo_empty == (gm_fifo_count == '0));
  a_count_pointers :
  assert property (PTR_W'(gm_fifo_count) == PTR_W'(gm_fifo_wr_q - gm_fifo_rd_q));
  a_count_step :
  assert property (!gm_fifo_clear |=> gm_fifo_count == $past(
      gm_fifo_count
  ) + COUNT_W'($past(
      gm_fifo_push
  )) - COUNT_W'($past(
      gm_fifo_pop
  )));
  a_clear_count :
  assert property (gm_fifo_clear |=> gm_fifo_count == ((CLEAR_KEEPS_HEAD != 0) && $past(
      !gm_fifo_empty && !gm_fifo_pop
  ) ? COUNT_W'(1) : '0));

  // handshake: no push into a full queue unless its head leaves, no pop from an empty one
  a_no_overflow :
  assert property (gm_fifo_push && gm_fifo_full |-> gm_fifo_pop);
  a_pop_live :
  assert property (gm_fifo_pop |-> !gm_fifo_empty);

  // a waiting head stays as it is
  a_head_stable :
  assert property (!gm_fifo_empty && !gm_fifo_pop && (!gm_fifo_clear || CLEAR_KEEPS_HEAD != 0)
      |=> !gm_fifo_empty && $stable(
      gm_fifo_head
  ));

  // cover points, merged over the instances
  c_full :
  cover property (gm_fifo_full);
  c_clear_busy :
  cover property (gm_fifo_clear && !gm_fifo_empty);

endmodule

`default_nettype none
bind gm_fifo gm_fifo_sva #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH),
    .CLEAR_KEEPS_HEAD(CLEAR_KEEPS_HEAD)
) u_gm_fifo_sva (
    .clk(clk),
    .rst_n(rst_n),
    .gm_fifo_clear(gm_fifo_clear),
    .gm_fifo_push(gm_fifo_push),
    .gm_fifo_pop(gm_fifo_pop),
    .gm_fifo_head(gm_fifo_head),
    .gm_fifo_full(gm_fifo_full),
    .gm_fifo_empty(gm_fifo_empty),
    .gm_fifo_count(gm_fifo_count),
    .gm_fifo_rd_q(gm_fifo_rd_q),
    .gm_fifo_wr_q(gm_fifo_wr_q)
);
`default_nettype wire
