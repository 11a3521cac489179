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

  // undriven, made free in every cycle by the proof script
  (* anyseq *) wire [WIDTH-1:0] gm_ram_free;

  generate
    if (WIDTH <= 64) begin : g_rows
      // narrow arrays (tags) keep their first two rows, so a hit needs the tag that was written
      reg [WIDTH-1:0] gm_ram_row0_q;
      reg [WIDTH-1:0] gm_ram_row1_q;
      reg [WIDTH-1:0] gm_ram_rdata_q;
      reg gm_ram_read_q;
      reg gm_ram_low_q;

      always @(posedge clk) begin
        gm_ram_read_q <= ce && !we;
        gm_ram_low_q  <= (addr >> 1) == {ADDR_W{1'b0}};
        gm_ram_rdata_q <= addr[0] ? gm_ram_row1_q : gm_ram_row0_q;
        if (ce && we && (addr == {ADDR_W{1'b0}})) begin
          gm_ram_row0_q <= wdata;
        end
        if (ce && we && (addr == {{(ADDR_W - 1) {1'b0}}, 1'b1})) begin
          gm_ram_row1_q <= wdata;
        end
      end

      // data is not held after a cycle without a read
      assign rdata = (gm_ram_read_q && gm_ram_low_q) ? gm_ram_rdata_q : gm_ram_free;
    end else begin : g_free
      assign rdata = gm_ram_free;
    end
  endgenerate

endmodule
