module gm_ram_sp_tiled (
    clk,
    ce,
    we,
    addr,
    wdata,
    rdata
);

  parameter integer DEPTH = 256;
  parameter integer WIDTH = 256;
  parameter integer ADDR_W = $clog2(DEPTH);

  input clk;
  input ce;
  input we;
  input [ADDR_W-1:0] addr;
  input [WIDTH-1:0] wdata;
  output [WIDTH-1:0] rdata;

  // macro choice by shape
  localparam integer KIND_256X64 = 0;
  localparam integer KIND_256X128 = 1;
  localparam integer KIND_256X256 = 2;
  localparam integer KIND_64X256 = 3;
  localparam integer KIND = (DEPTH % 256 != 0) ? KIND_64X256 :
                            (WIDTH <= 64) ? KIND_256X64 :
                            (WIDTH <= 128) ? KIND_256X128 : KIND_256X256;
  localparam integer MACRO_DEPTH = (KIND == KIND_64X256) ? 64 : 256;
  localparam integer MACRO_WIDTH = (KIND == KIND_256X64) ? 64 :
                                   (KIND == KIND_256X128) ? 128 : 256;
  localparam integer MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam integer ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam integer COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam integer PAD_W = COLS * MACRO_WIDTH;

  wire [MACRO_ADDR_W-1:0] gm_ram_macro_addr;
  wire [ROW_W-1:0] gm_ram_row;
  wire [PAD_W-1:0] gm_ram_wdata_pad;
  wire [ROWS*PAD_W-1:0] gm_ram_rdata_rows;

  generate
    if (ADDR_W >= MACRO_ADDR_W) begin : g_addr_full
      assign gm_ram_macro_addr = addr[MACRO_ADDR_W-1:0];
    end else begin : g_addr_pad
      assign gm_ram_macro_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, addr};
    end
  endgenerate
  assign gm_ram_wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, wdata};

  generate
    if (ROWS > 1) begin : g_row_sel
      assign gm_ram_row = addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_row_one
      assign gm_ram_row = {ROW_W{1'b0}};
    end
  endgenerate

  genvar row;
  genvar col;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      for (col = 0; col < COLS; col = col + 1) begin : g_col
        wire gm_ram_ce_tile;
        wire [MACRO_WIDTH-1:0] gm_ram_rd_tile;
        assign gm_ram_ce_tile = ce && (gm_ram_row == row);
        if (KIND == KIND_256X64) begin : g_m
          fakeram_256x64 u_macro (
              .clk    (clk),
              .ce_in  (gm_ram_ce_tile),
              .we_in  (we),
              .addr_in(gm_ram_macro_addr),
              .wd_in  (gm_ram_wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (gm_ram_rd_tile)
          );
        end else if (KIND == KIND_256X128) begin : g_m
          fakeram_256x128 u_macro (
              .clk    (clk),
              .ce_in  (gm_ram_ce_tile),
              .we_in  (we),
              .addr_in(gm_ram_macro_addr),
              .wd_in  (gm_ram_wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (gm_ram_rd_tile)
          );
        end else if (KIND == KIND_256X256) begin : g_m
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (gm_ram_ce_tile),
              .we_in  (we),
              .addr_in(gm_ram_macro_addr),
              .wd_in  (gm_ram_wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (gm_ram_rd_tile)
          );
        end else begin : g_m
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (gm_ram_ce_tile),
              .we_in  (we),
              .addr_in(gm_ram_macro_addr),
              .wd_in  (gm_ram_wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (gm_ram_rd_tile)
          );
        end
        assign gm_ram_rdata_rows[row*PAD_W+col*MACRO_WIDTH+:MACRO_WIDTH] = gm_ram_rd_tile;
      end
    end
  endgenerate

  // the padding columns of the last tile are read but not used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PAD_W-1:0] gm_ram_rdata_pad;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    if (ROWS > 1) begin : g_out_mux
      reg [ROW_W-1:0] gm_ram_row_q;

      // row of the last access picks the output
      always @(posedge clk) begin
        if (ce) begin
          gm_ram_row_q <= gm_ram_row;
        end
      end

      assign gm_ram_rdata_pad = gm_ram_rdata_rows[gm_ram_row_q*PAD_W+:PAD_W];
    end else begin : g_out_one
      assign gm_ram_rdata_pad = gm_ram_rdata_rows;
    end
  endgenerate

  assign rdata = gm_ram_rdata_pad[WIDTH-1:0];

endmodule
