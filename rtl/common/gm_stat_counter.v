module gm_stat_counter (
    clk,
    rst_n,
    gm_stat_inc,
    gm_stat_clear,
    gm_stat_value
);

  parameter integer WIDTH = 32;
  parameter integer INC_W = 1;
  parameter integer SATURATE = 1;

  // a read sees the register, or with READ_OWN_CYCLE set the count with the increment of the
  // read's own cycle
  parameter integer READ_OWN_CYCLE = 0;

  input clk;
  input rst_n;
  input [INC_W-1:0] gm_stat_inc;
  input gm_stat_clear;
  output [WIDTH-1:0] gm_stat_value;

  reg [WIDTH-1:0] gm_stat_count_q;

  wire [WIDTH:0] gm_stat_sum = {1'b0, gm_stat_count_q} + {{(WIDTH + 1 - INC_W) {1'b0}}, gm_stat_inc};
  wire [WIDTH-1:0] gm_stat_now = ((SATURATE != 0) && gm_stat_sum[WIDTH]) ? {WIDTH{1'b1}} :
      gm_stat_sum[WIDTH-1:0];

  // a clear keeps the increment of its own cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_stat_count_q <= {WIDTH{1'b0}};
    end else if (gm_stat_clear) begin
      gm_stat_count_q <= {{(WIDTH - INC_W) {1'b0}}, gm_stat_inc};
    end else begin
      gm_stat_count_q <= gm_stat_now;
    end
  end

  assign gm_stat_value = (READ_OWN_CYCLE != 0) ? gm_stat_now : gm_stat_count_q;

endmodule
