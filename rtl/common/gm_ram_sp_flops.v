module gm_ram_sp_flops (
    clk,
    ce,
    we,
    addr,
    wdata,
    rdata
);

  parameter integer DEPTH = 16;
  parameter integer WIDTH = 32;
  parameter integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  input clk;
  input ce;
  input we;
  input [ADDR_W-1:0] addr;
  input [WIDTH-1:0] wdata;
  output [WIDTH-1:0] rdata;

  reg [WIDTH-1:0] gm_ram_mem[0:DEPTH-1];
  reg [WIDTH-1:0] gm_ram_rdata_q;

  // contents are data, never reset
  always @(posedge clk) begin
    if (ce && we) begin
      gm_ram_mem[addr] <= wdata;
    end
  end

  always @(posedge clk) begin
    if (ce && !we) begin
      gm_ram_rdata_q <= gm_ram_mem[addr];
    end
  end

`ifdef GM_SYNTH
  assign rdata = gm_ram_rdata_q;
`else
  reg gm_ram_rd_q;

  always @(posedge clk) begin
    gm_ram_rd_q <= ce && !we;
  end

  // read data is not held, so the model scrambles it when no read was made
  assign rdata = gm_ram_rd_q ? gm_ram_rdata_q : ~gm_ram_rdata_q;
`endif

endmodule
