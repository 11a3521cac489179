module gm_icache_lines (
    clk,
    rst_n,
    gm_cfg_fencei,
    gm_icache_tag_wr_q,
    gm_icache_tag_wr_set_q,
    gm_icache_tag_wr_way_q,
    gm_icache_fill_install,
    gm_icache_fill_install_set,
    gm_icache_fill_install_way,
    gm_icache_free_f1,
    gm_icache_set_f0,
    gm_icache_set_f1,
    gm_icache_pf_set,
    gm_icache_nru_touch,
    gm_icache_nru_way,
    gm_icache_valid_row_f1,
    gm_icache_nru_row_f1,
    gm_icache_valid_row_pf,
    gm_icache_nru_row_pf
);

  parameter integer IC_WAYS = 4;
  parameter integer WAY_W = 2;

  localparam integer SETS = 256;

  input clk;
  input rst_n;
  input gm_cfg_fencei;
  input gm_icache_tag_wr_q;
  input [7:0] gm_icache_tag_wr_set_q;
  input [WAY_W-1:0] gm_icache_tag_wr_way_q;
  input gm_icache_fill_install;
  input [7:0] gm_icache_fill_install_set;
  input [WAY_W-1:0] gm_icache_fill_install_way;
  input gm_icache_free_f1;
  input [7:0] gm_icache_set_f0;
  input [7:0] gm_icache_set_f1;
  input [7:0] gm_icache_pf_set;
  input gm_icache_nru_touch;
  input [IC_WAYS-1:0] gm_icache_nru_way;
  output [IC_WAYS-1:0] gm_icache_valid_row_f1;
  output [IC_WAYS-1:0] gm_icache_nru_row_f1;
  output [IC_WAYS-1:0] gm_icache_valid_row_pf;
  output [IC_WAYS-1:0] gm_icache_nru_row_pf;

  reg [IC_WAYS*SETS-1:0] gm_icache_line_valid_q;
  reg [IC_WAYS-1:0] gm_icache_valid_row_f1_q;
  reg [IC_WAYS*SETS-1:0] gm_icache_nru_q;
  reg [IC_WAYS-1:0] gm_icache_nru_row_read_f1;
  reg [IC_WAYS-1:0] gm_icache_valid_row_read_pf;
  reg [IC_WAYS-1:0] gm_icache_nru_row_read_pf;
  integer w;

  // valid bits: fence.i clears all, a new miss clears its victim, a clean fill sets it
  reg [IC_WAYS*SETS-1:0] gm_icache_line_valid_d;

  always @(*) begin
    gm_icache_line_valid_d = gm_icache_line_valid_q;
    if (gm_icache_tag_wr_q) begin
      gm_icache_line_valid_d[gm_icache_tag_wr_way_q*SETS+{24'd0, gm_icache_tag_wr_set_q}] = 1'b0;
    end
    if (gm_icache_fill_install) begin
      gm_icache_line_valid_d[gm_icache_fill_install_way*SETS+{24'd0, gm_icache_fill_install_set}] = 1'b1;
    end
    if (gm_cfg_fencei) begin
      gm_icache_line_valid_d = {(IC_WAYS * SETS) {1'b0}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_icache_line_valid_q <= {(IC_WAYS * SETS) {1'b0}};
    end else begin
      gm_icache_line_valid_q <= gm_icache_line_valid_d;
    end
  end

  // the valid row of the set held in f1 is kept in its own register to shorten the hit path
  reg [IC_WAYS-1:0] gm_icache_valid_row_f0;
  reg [IC_WAYS-1:0] gm_icache_valid_row_hold;

  always @(*) begin
    for (w = 0; w < IC_WAYS; w = w + 1) begin
      gm_icache_valid_row_f0[w] = !gm_cfg_fencei &&
          ((gm_icache_line_valid_q[w*SETS+{24'd0, gm_icache_set_f0}] &&
            !(gm_icache_tag_wr_q && (gm_icache_tag_wr_way_q == w[WAY_W-1:0]) &&
              (gm_icache_tag_wr_set_q == gm_icache_set_f0))) ||
           (gm_icache_fill_install && (gm_icache_fill_install_way == w[WAY_W-1:0]) &&
            (gm_icache_fill_install_set == gm_icache_set_f0)));
      gm_icache_valid_row_hold[w] = !gm_cfg_fencei &&
          ((gm_icache_valid_row_f1_q[w] &&
            !(gm_icache_tag_wr_q && (gm_icache_tag_wr_way_q == w[WAY_W-1:0]) &&
              (gm_icache_tag_wr_set_q == gm_icache_set_f1))) ||
           (gm_icache_fill_install && (gm_icache_fill_install_way == w[WAY_W-1:0]) &&
            (gm_icache_fill_install_set == gm_icache_set_f1)));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_icache_valid_row_f1_q <= {IC_WAYS{1'b0}};
    end else begin
      gm_icache_valid_row_f1_q <= gm_icache_free_f1 ? gm_icache_valid_row_f0 :
                                                      gm_icache_valid_row_hold;
    end
  end

  // not-recently-used bits, updated a cycle after a demand hit or demand allocation
  reg gm_icache_nru_upd_q;
  reg [7:0] gm_icache_nru_set_q;
  reg [IC_WAYS-1:0] gm_icache_nru_way_q;
  reg [IC_WAYS-1:0] gm_icache_nru_row;
  wire [IC_WAYS-1:0] gm_icache_nru_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_icache_nru_upd_q <= 1'b0;
      gm_icache_nru_set_q <= 8'd0;
      gm_icache_nru_way_q <= {IC_WAYS{1'b0}};
    end else begin
      gm_icache_nru_upd_q <= gm_icache_nru_touch;
      gm_icache_nru_set_q <= gm_icache_set_f1;
      gm_icache_nru_way_q <= gm_icache_nru_way;
    end
  end

  always @(*) begin
    for (w = 0; w < IC_WAYS; w = w + 1) begin
      gm_icache_nru_row[w] = gm_icache_nru_q[w*SETS+{24'd0, gm_icache_nru_set_q}];
    end
  end

  assign gm_icache_nru_next = (&(gm_icache_nru_row | gm_icache_nru_way_q)) ? gm_icache_nru_way_q :
                              (gm_icache_nru_row | gm_icache_nru_way_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_icache_nru_q <= {(IC_WAYS * SETS) {1'b0}};
    end else if (gm_icache_nru_upd_q) begin
      for (w = 0; w < IC_WAYS; w = w + 1) begin
        gm_icache_nru_q[w*SETS+{24'd0, gm_icache_nru_set_q}] <= gm_icache_nru_next[w];
      end
    end
  end

  // rows read for the f1 and prefetch sets
  always @(*) begin
    for (w = 0; w < IC_WAYS; w = w + 1) begin
      gm_icache_nru_row_read_f1[w]   = gm_icache_nru_q[w*SETS+{24'd0, gm_icache_set_f1}];
      gm_icache_valid_row_read_pf[w] = gm_icache_line_valid_q[w*SETS+{24'd0, gm_icache_pf_set}];
      gm_icache_nru_row_read_pf[w]   = gm_icache_nru_q[w*SETS+{24'd0, gm_icache_pf_set}];
    end
  end

  assign gm_icache_valid_row_f1 = gm_icache_valid_row_f1_q;
  assign gm_icache_nru_row_f1   = gm_icache_nru_row_read_f1;
  assign gm_icache_valid_row_pf = gm_icache_valid_row_read_pf;
  assign gm_icache_nru_row_pf   = gm_icache_nru_row_read_pf;

endmodule
