module fakeram7_256x256 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);

  localparam integer DEPTH = 256;
  localparam integer BITS = 256;
  localparam integer ADDR_WIDTH = $clog2(DEPTH);

  input clk;
  input ce_in;
  input we_in;
  input [ADDR_WIDTH-1:0] addr_in;
  input [BITS-1:0] wd_in;
  output [BITS-1:0] rd_out;

  reg [BITS-1:0] mem[0:DEPTH-1];
  reg [BITS-1:0] rd_q;
  reg rd_valid_q;

  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_q <= mem[addr_in];
    end
    rd_valid_q <= ce_in && !we_in;
  end

  // the macro does not hold its output, so a cycle without a read shows garbage
  assign rd_out = rd_valid_q ? rd_q : ~rd_q;

endmodule
