module gm_ram_sp (
    clk,
    ce,
    we,
    addr,
    wdata,
    rdata
);

  parameter integer DEPTH = 256;
  parameter integer WIDTH = 256;
  parameter integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  input clk;
  input ce;
  input we;
  input [ADDR_W-1:0] addr;
  input [WIDTH-1:0] wdata;
  output [WIDTH-1:0] rdata;

  localparam integer BITS = DEPTH * WIDTH;
  localparam integer USE_FLOPS = (BITS <= 4096) ? 1 : 0;

  generate
    if (USE_FLOPS != 0) begin : g_flops
      gm_ram_sp_flops #(
          .DEPTH (DEPTH),
          .WIDTH (WIDTH),
          .ADDR_W(ADDR_W)
      ) u_flops (
          .clk  (clk),
          .ce   (ce),
          .we   (we),
          .addr (addr),
          .wdata(wdata),
          .rdata(rdata)
      );
    end else begin : g_macros
      gm_ram_sp_tiled #(
          .DEPTH (DEPTH),
          .WIDTH (WIDTH),
          .ADDR_W(ADDR_W)
      ) u_tiled (
          .clk  (clk),
          .ce   (ce),
          .we   (we),
          .addr (addr),
          .wdata(wdata),
          .rdata(rdata)
      );
    end
  endgenerate

endmodule
