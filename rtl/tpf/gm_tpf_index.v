module gm_tpf_index (
    clk,
    rst_n,
    gm_tpf_flush,
    gm_tpf_kill,
    gm_tpf_part_en,
    gm_tpf_owner,
    gm_tpf_upd_valid,
    gm_tpf_upd_line,
    gm_tpf_upd_owner,
    gm_tpf_upd_pos,
    gm_tpf_upd_take,
    gm_tpf_lk_valid,
    gm_tpf_lk_line,
    gm_tpf_lk_take,
    gm_tpf_lk_done,
    gm_tpf_lk_hit,
    gm_tpf_lk_pos,
    gm_tpf_lk_line_out
);

  `include "gm_defs.vh"
  // the geometry is declared whole and each module uses a subset
  /* verilator lint_off UNUSEDPARAM */
  `include "gm_tpf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer SETS = GM_TPF_IDX_SETS;
  parameter integer POS_W = GM_TPF_HIST_POS_W;

  localparam integer SET_W = (SETS > 1) ? $clog2(SETS) : 1;
  localparam integer WAYS = GM_TPF_IDX_WAYS;
  localparam integer WAY_W = 3;
  localparam integer ROW_W = WAYS * GM_TPF_IDX_W;
  localparam integer TAG_W = GM_TPF_IDX_TAG_W;
  localparam integer LINE_W = GM_TPF_LINE_W;

  // an owner with privilege 2 never occurs, so it marks a way that was never written
  localparam [GM_OWNER_W-1:0] OWNER_NONE = {2'b10, {(GM_OWNER_W - 2) {1'b0}}};
  localparam [GM_TPF_IDX_W-1:0] ENTRY_NONE = {{GM_TPF_HIST_POS_W{1'b0}}, OWNER_NONE, {TAG_W{1'b0}}};

  input clk;
  input rst_n;
  input gm_tpf_flush;
  input gm_tpf_kill;
  input gm_tpf_part_en;
  input [GM_OWNER_W-1:0] gm_tpf_owner;
  input gm_tpf_upd_valid;
  input [LINE_W-1:0] gm_tpf_upd_line;
  input [GM_OWNER_W-1:0] gm_tpf_upd_owner;
  input [POS_W-1:0] gm_tpf_upd_pos;
  output gm_tpf_upd_take;
  input gm_tpf_lk_valid;
  input [LINE_W-1:0] gm_tpf_lk_line;
  output gm_tpf_lk_take;
  output gm_tpf_lk_done;
  output gm_tpf_lk_hit;
  output [POS_W-1:0] gm_tpf_lk_pos;
  output [LINE_W-1:0] gm_tpf_lk_line_out;

  reg [SETS-1:0] gm_tpf_set_valid_q;

  // stage 1: the row read in the previous cycle
  reg gm_tpf_s1_valid_q;
  reg gm_tpf_s1_update_q;
  reg gm_tpf_s1_set_valid_q;
  reg [SET_W-1:0] gm_tpf_s1_set_q;
  reg [LINE_W-1:0] gm_tpf_s1_line_q;
  reg [GM_OWNER_W-1:0] gm_tpf_s1_owner_q;
  reg [POS_W-1:0] gm_tpf_s1_pos_q;

  wire [ROW_W-1:0] gm_tpf_row;
  wire gm_tpf_writing;

  // port: the write of an update takes the cycle after its read
  assign gm_tpf_writing = gm_tpf_s1_valid_q && gm_tpf_s1_update_q && !gm_tpf_kill;

  wire gm_tpf_port_free = !(gm_tpf_s1_valid_q && gm_tpf_s1_update_q) && !gm_tpf_kill;
  assign gm_tpf_upd_take = gm_tpf_port_free && gm_tpf_upd_valid;
  assign gm_tpf_lk_take  = gm_tpf_port_free && !gm_tpf_upd_valid && gm_tpf_lk_valid;

  wire [LINE_W-1:0] gm_tpf_rd_line = gm_tpf_upd_valid ? gm_tpf_upd_line : gm_tpf_lk_line;
  // set of a line: two folded bytes of the line address
  wire [7:0] gm_tpf_rd_fold = gm_tpf_rd_line[7:0] ^ gm_tpf_rd_line[15:8];
  wire [SET_W-1:0] gm_tpf_rd_set = gm_tpf_rd_fold[SET_W-1:0];
  wire gm_tpf_reading = gm_tpf_upd_take || gm_tpf_lk_take;

  // way fields of the row just read
  wire [TAG_W-1:0] gm_tpf_s1_tag = gm_tpf_s1_line_q[8+:TAG_W];
  reg [WAYS-1:0] gm_tpf_way_valid;
  reg [WAYS-1:0] gm_tpf_way_tag;
  reg [WAYS-1:0] gm_tpf_way_owner;
  reg [WAYS*POS_W-1:0] gm_tpf_way_age;
  integer w;

  always @(*) begin
    for (w = 0; w < WAYS; w = w + 1) begin
      gm_tpf_way_valid[w] = gm_tpf_s1_set_valid_q &&
          (gm_tpf_row[w*GM_TPF_IDX_W+GM_TPF_IDX_OWNER_LSB+:GM_OWNER_W] != OWNER_NONE);
      gm_tpf_way_tag[w] = gm_tpf_row[w*GM_TPF_IDX_W+GM_TPF_IDX_TAG_LSB+:TAG_W] == gm_tpf_s1_tag;
      gm_tpf_way_owner[w] = gm_tpf_row[w*GM_TPF_IDX_W+GM_TPF_IDX_OWNER_LSB+:GM_OWNER_W] ==
          gm_tpf_owner;
      gm_tpf_way_age[w*POS_W+:POS_W] = gm_tpf_s1_pos_q - {{(POS_W - 1) {1'b0}}, 1'b1} -
          gm_tpf_row[w*GM_TPF_IDX_W+GM_TPF_IDX_POS_LSB+:POS_W];
    end
  end

  // lookup
  wire [WAYS-1:0] gm_tpf_lk_ways = gm_tpf_way_valid & gm_tpf_way_tag &
      (gm_tpf_part_en ? gm_tpf_way_owner : {WAYS{1'b1}});
  reg [POS_W-1:0] gm_tpf_lk_pos_sel;

  always @(*) begin
    gm_tpf_lk_pos_sel = {POS_W{1'b0}};
    for (w = WAYS - 1; w >= 0; w = w - 1) begin
      if (gm_tpf_lk_ways[w]) begin
        gm_tpf_lk_pos_sel = gm_tpf_row[w*GM_TPF_IDX_W+GM_TPF_IDX_POS_LSB+:POS_W];
      end
    end
  end

  assign gm_tpf_lk_done = gm_tpf_s1_valid_q && !gm_tpf_s1_update_q && !gm_tpf_kill;
  assign gm_tpf_lk_hit = gm_tpf_lk_done && (|gm_tpf_lk_ways);
  assign gm_tpf_lk_pos = gm_tpf_lk_pos_sel;
  assign gm_tpf_lk_line_out = gm_tpf_s1_line_q;

  // update way: the line's own way, else the first invalid way, else the oldest record
  wire [WAYS-1:0] gm_tpf_own_ways = gm_tpf_way_valid & gm_tpf_way_tag;
  reg [WAY_W-1:0] gm_tpf_own_way;
  reg [WAY_W-1:0] gm_tpf_free_way;
  integer o;

  always @(*) begin
    gm_tpf_own_way  = {WAY_W{1'b0}};
    gm_tpf_free_way = {WAY_W{1'b0}};
    for (o = WAYS - 1; o >= 0; o = o - 1) begin
      if (gm_tpf_own_ways[o]) begin
        gm_tpf_own_way = o[WAY_W-1:0];
      end
      if (!gm_tpf_way_valid[o]) begin
        gm_tpf_free_way = o[WAY_W-1:0];
      end
    end
  end

  // oldest by a tree of pairwise compares, the lower way winning ties
  wire [WAY_W-1:0] gm_tpf_old_way_l1[0:3];
  wire [POS_W-1:0] gm_tpf_old_age_l1[0:3];
  wire [WAY_W-1:0] gm_tpf_old_way_l2[0:1];
  wire [POS_W-1:0] gm_tpf_old_age_l2[0:1];
  wire [WAY_W-1:0] gm_tpf_old_way;

  genvar g;
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_old_l1
      wire [POS_W-1:0] gm_tpf_age_lo = gm_tpf_way_age[(2*g)*POS_W+:POS_W];
      wire [POS_W-1:0] gm_tpf_age_hi = gm_tpf_way_age[(2*g+1)*POS_W+:POS_W];
      wire gm_tpf_pick_hi = gm_tpf_age_hi > gm_tpf_age_lo;
      assign gm_tpf_old_way_l1[g] = gm_tpf_pick_hi ? (2 * g + 1) : (2 * g);
      assign gm_tpf_old_age_l1[g] = gm_tpf_pick_hi ? gm_tpf_age_hi : gm_tpf_age_lo;
    end
    for (g = 0; g < 2; g = g + 1) begin : g_old_l2
      wire gm_tpf_pick_hi = gm_tpf_old_age_l1[2*g+1] > gm_tpf_old_age_l1[2*g];
      assign gm_tpf_old_way_l2[g] = gm_tpf_pick_hi ? gm_tpf_old_way_l1[2*g+1] :
          gm_tpf_old_way_l1[2*g];
      assign gm_tpf_old_age_l2[g] = gm_tpf_pick_hi ? gm_tpf_old_age_l1[2*g+1] :
          gm_tpf_old_age_l1[2*g];
    end
  endgenerate

  assign gm_tpf_old_way = (gm_tpf_old_age_l2[1] > gm_tpf_old_age_l2[0]) ? gm_tpf_old_way_l2[1] :
      gm_tpf_old_way_l2[0];

  wire [WAY_W-1:0] gm_tpf_upd_way = (|gm_tpf_own_ways) ? gm_tpf_own_way :
      (~&gm_tpf_way_valid) ? gm_tpf_free_way : gm_tpf_old_way;

  // merged row; a set written for the first time since a flush marks its other ways unused
  wire [GM_TPF_HIST_POS_W-1:0] gm_tpf_new_pos;
  wire [GM_TPF_IDX_W-1:0] gm_tpf_new_entry;
  reg [ROW_W-1:0] gm_tpf_wr_row;

  assign gm_tpf_new_pos   = gm_tpf_s1_pos_q;
  assign gm_tpf_new_entry = {gm_tpf_new_pos, gm_tpf_s1_owner_q, gm_tpf_s1_tag};

  always @(*) begin
    for (w = 0; w < WAYS; w = w + 1) begin
      if (gm_tpf_upd_way == w[WAY_W-1:0]) begin
        gm_tpf_wr_row[w*GM_TPF_IDX_W+:GM_TPF_IDX_W] = gm_tpf_new_entry;
      end else if (!gm_tpf_s1_set_valid_q) begin
        gm_tpf_wr_row[w*GM_TPF_IDX_W+:GM_TPF_IDX_W] = ENTRY_NONE;
      end else begin
        gm_tpf_wr_row[w*GM_TPF_IDX_W+:GM_TPF_IDX_W] = gm_tpf_row[w*GM_TPF_IDX_W+:GM_TPF_IDX_W];
      end
    end
  end

  gm_ram_sp #(
      .DEPTH(SETS),
      .WIDTH(ROW_W)
  ) u_ram (
      .clk  (clk),
      .ce   (gm_tpf_reading || gm_tpf_writing),
      .we   (gm_tpf_writing),
      .addr (gm_tpf_writing ? gm_tpf_s1_set_q : gm_tpf_rd_set),
      .wdata(gm_tpf_wr_row),
      .rdata(gm_tpf_row)
  );

  // stage register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_tpf_s1_valid_q <= 1'b0;
      gm_tpf_s1_update_q <= 1'b0;
      gm_tpf_s1_set_valid_q <= 1'b0;
      gm_tpf_s1_set_q <= {SET_W{1'b0}};
      gm_tpf_s1_line_q <= {LINE_W{1'b0}};
      gm_tpf_s1_owner_q <= {GM_OWNER_W{1'b0}};
      gm_tpf_s1_pos_q <= {POS_W{1'b0}};
    end else begin
      gm_tpf_s1_valid_q  <= gm_tpf_reading;
      gm_tpf_s1_update_q <= gm_tpf_upd_take;
      if (gm_tpf_reading) begin
        gm_tpf_s1_set_valid_q <= gm_tpf_set_valid_q[gm_tpf_rd_set];
        gm_tpf_s1_set_q <= gm_tpf_rd_set;
        gm_tpf_s1_line_q <= gm_tpf_rd_line;
        gm_tpf_s1_owner_q <= gm_tpf_upd_owner;
        gm_tpf_s1_pos_q <= gm_tpf_upd_pos;
      end
    end
  end

  // set valid flops
  integer s;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_tpf_set_valid_q <= {SETS{1'b0}};
    end else if (gm_tpf_flush) begin
      gm_tpf_set_valid_q <= {SETS{1'b0}};
    end else if (gm_tpf_writing) begin
      for (s = 0; s < SETS; s = s + 1) begin
        if (gm_tpf_s1_set_q == s[SET_W-1:0]) begin
          gm_tpf_set_valid_q[s] <= 1'b1;
        end
      end
    end
  end

endmodule
