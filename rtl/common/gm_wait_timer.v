module gm_wait_timer (
    clk,
    rst_n,
    gm_wait,
    gm_wait_expired
);

  parameter integer LIMIT = 31;
  localparam integer COUNT_W = $clog2(LIMIT + 1);

  input clk;
  input rst_n;
  input gm_wait;
  output gm_wait_expired;

  reg [COUNT_W-1:0] gm_wait_count_q;

  // count waiting cycles, hold at the limit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_wait_count_q <= {COUNT_W{1'b0}};
    end else if (!gm_wait) begin
      gm_wait_count_q <= {COUNT_W{1'b0}};
    end else if (!gm_wait_expired) begin
      gm_wait_count_q <= gm_wait_count_q + {{(COUNT_W - 1) {1'b0}}, 1'b1};
    end
  end

  assign gm_wait_expired = gm_wait_count_q == LIMIT[COUNT_W-1:0];

endmodule
