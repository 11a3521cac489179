module gm_stat_counter_sva #(
    parameter int WIDTH = 32,
    parameter int INC_W = 1,
    parameter int SATURATE = 1,
    parameter int READ_OWN_CYCLE = 0
) (
    input logic clk,
    input logic rst_n,
    input logic [INC_W-1:0] gm_stat_inc,
    input logic gm_stat_clear,
    input logic [WIDTH-1:0] gm_stat_value,
    input logic [WIDTH-1:0] gm_stat_count_q
);

  function automatic logic [WIDTH-1:0] add(input logic [WIDTH-1:0] count,
                                           input logic [INC_W-1:0] inc);
    logic [WIDTH:0] sum;
    sum = {1'b0, count} + (WIDTH + 1)'(inc);
    return (SATURATE != 0 && sum[WIDTH]) ? '1 : sum[WIDTH-1:0];
  endfunction

  // a clear keeps the increment of its own cycle
  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> gm_stat_count_q == ($past(gm_stat_clear) ? WIDTH'($past(gm_stat_inc)) :
      add($past(gm_stat_count_q), $past(gm_stat_inc))));

  // read rule
  a_read_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      gm_stat_value == (READ_OWN_CYCLE != 0 ? add(gm_stat_count_q, gm_stat_inc) : gm_stat_count_q));

endmodule

`default_nettype none
bind gm_stat_counter gm_stat_counter_sva #(
    .WIDTH(WIDTH),
    .INC_W(INC_W),
    .SATURATE(SATURATE),
    .READ_OWN_CYCLE(READ_OWN_CYCLE)
) u_gm_stat_counter_sva (
    .clk(clk),
    .rst_n(rst_n),
    .gm_stat_inc(gm_stat_inc),
    .gm_stat_clear(gm_stat_clear),
    .gm_stat_value(gm_stat_value),
    .gm_stat_count_q(gm_stat_count_q)
);
`default_nettype wire
