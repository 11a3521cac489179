module gm_btb_wq (
    clk,
    rst_n,
    gm_btb_clear,
    gm_btb_push,
    gm_btb_push_way,
    gm_btb_push_row,
    gm_btb_push_data,
    gm_btb_pop,
    gm_btb_count,
    gm_btb_head_way,
    gm_btb_head_row,
    gm_btb_head_data,
    gm_btb_look_row0,
    gm_btb_look_row1,
    gm_btb_look_hit,
    gm_btb_look_data0,
    gm_btb_look_data1
);

  `include "gm_defs.vh"

  parameter integer ROW_W = 9;

  localparam integer RB = GM_BTB_ROW_BITS;
  localparam integer DEPTH = GM_BTB_WQ_DEPTH;
  localparam integer PTR_W = $clog2(DEPTH);
  localparam integer CNT_W = PTR_W + 1;

  input clk;
  input rst_n;
  input gm_btb_clear;
  input gm_btb_push;
  input gm_btb_push_way;
  input [ROW_W-1:0] gm_btb_push_row;
  input [RB-1:0] gm_btb_push_data;
  input gm_btb_pop;
  output [CNT_W-1:0] gm_btb_count;
  output gm_btb_head_way;
  output [ROW_W-1:0] gm_btb_head_row;
  output [RB-1:0] gm_btb_head_data;
  input [ROW_W-1:0] gm_btb_look_row0;
  input [ROW_W-1:0] gm_btb_look_row1;
  output reg [1:0] gm_btb_look_hit;
  output reg [RB-1:0] gm_btb_look_data0;
  output reg [RB-1:0] gm_btb_look_data1;

  // pointers
  reg [PTR_W-1:0] gm_btb_head_tw_q;
  reg [PTR_W-1:0] gm_btb_tail_tw_q;
  reg [CNT_W-1:0] gm_btb_count_tw_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_btb_head_tw_q  <= {PTR_W{1'b0}};
      gm_btb_tail_tw_q  <= {PTR_W{1'b0}};
      gm_btb_count_tw_q <= {CNT_W{1'b0}};
    end else if (gm_btb_clear) begin
      gm_btb_head_tw_q  <= {PTR_W{1'b0}};
      gm_btb_tail_tw_q  <= {PTR_W{1'b0}};
      gm_btb_count_tw_q <= {CNT_W{1'b0}};
    end else begin
      if (gm_btb_pop) begin
        gm_btb_head_tw_q <= gm_btb_head_tw_q + 1'b1;
      end
      if (gm_btb_push) begin
        gm_btb_tail_tw_q <= gm_btb_tail_tw_q + 1'b1;
      end
      gm_btb_count_tw_q <= gm_btb_count_tw_q + {{PTR_W{1'b0}}, gm_btb_push} -
          {{PTR_W{1'b0}}, gm_btb_pop};
    end
  end

  // entries, qualified by the count
  reg gm_btb_way_tw_q[0:DEPTH-1];
  reg [ROW_W-1:0] gm_btb_row_tw_q[0:DEPTH-1];
  reg [RB-1:0] gm_btb_data_tw_q[0:DEPTH-1];

  always @(posedge clk) begin
    if (gm_btb_push) begin
      gm_btb_way_tw_q[gm_btb_tail_tw_q]  <= gm_btb_push_way;
      gm_btb_row_tw_q[gm_btb_tail_tw_q]  <= gm_btb_push_row;
      gm_btb_data_tw_q[gm_btb_tail_tw_q] <= gm_btb_push_data;
    end
  end

  assign gm_btb_count = gm_btb_count_tw_q;
  assign gm_btb_head_way = gm_btb_way_tw_q[gm_btb_head_tw_q];
  assign gm_btb_head_row = gm_btb_row_tw_q[gm_btb_head_tw_q];
  assign gm_btb_head_data = gm_btb_data_tw_q[gm_btb_head_tw_q];

  // newest pending row per way, scanned from the head so the youngest match wins
  reg [PTR_W-1:0] gm_btb_idx;
  integer k;

  always @* begin
    gm_btb_look_hit   = 2'b00;
    gm_btb_look_data0 = gm_btb_data_tw_q[gm_btb_head_tw_q];
    gm_btb_look_data1 = gm_btb_data_tw_q[gm_btb_head_tw_q];
    for (k = 0; k < DEPTH; k = k + 1) begin
      gm_btb_idx = gm_btb_head_tw_q + k[PTR_W-1:0];
      if (k < gm_btb_count_tw_q) begin
        if (!gm_btb_way_tw_q[gm_btb_idx] && (gm_btb_row_tw_q[gm_btb_idx] == gm_btb_look_row0)) begin
          gm_btb_look_hit[0] = 1'b1;
          gm_btb_look_data0  = gm_btb_data_tw_q[gm_btb_idx];
        end
        if (gm_btb_way_tw_q[gm_btb_idx] && (gm_btb_row_tw_q[gm_btb_idx] == gm_btb_look_row1)) begin
          gm_btb_look_hit[1] = 1'b1;
          gm_btb_look_data1  = gm_btb_data_tw_q[gm_btb_idx];
        end
      end
    end
  end

endmodule
