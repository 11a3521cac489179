module gm_ram_1r1w (
    clk,
    re,
    raddr,
    rdata,
    we,
    waddr,
    wdata
);

  parameter integer DEPTH = 16;
  parameter integer WIDTH = 32;
  parameter integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  input clk;
  input re;
  input [ADDR_W-1:0] raddr;
  output [WIDTH-1:0] rdata;
  input we;
  input [ADDR_W-1:0] waddr;
  input [WIDTH-1:0] wdata;

  reg [WIDTH-1:0] gm_ram_mem[0:DEPTH-1];
  reg [WIDTH-1:0] gm_ram_rdata_q;

  // contents are data, never reset
  always @(posedge clk) begin
    if (we) begin
      gm_ram_mem[waddr] <= wdata;
    end
  end

  // a read of the address written in the same cycle returns the old data
  always @(posedge clk) begin
    if (re) begin
      gm_ram_rdata_q <= gm_ram_mem[raddr];
    end
  end

`ifdef GM_SYNTH
  assign rdata = gm_ram_rdata_q;
`else
  reg gm_ram_rd_q;

  always @(posedge clk) begin
    gm_ram_rd_q <= re;
  end

  assign rdata = gm_ram_rd_q ? gm_ram_rdata_q : ~gm_ram_rdata_q;
`endif

endmodule
