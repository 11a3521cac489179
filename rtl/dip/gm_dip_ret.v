module gm_dip_ret (
    clk,
    rst_n,
    gm_dip_en,
    gm_dip_flush,
    gm_dip_cold,
    gm_dip_restore,
    gm_dip_adv,
    gm_cfg_part_en,
    gm_cfg_owner,
    gm_iag_restart_pc,
    gm_iag_ret_early,
    gm_iag_ret_early_pc,
    gm_iag_rdr_early,
    gm_ras_top_p0,
    gm_dip_ret_valid_p0,
    gm_dip_ret_dinfo_p0,
    gm_dip_ret_wr_t,
    gm_dip_ret_wr_pc_t,
    gm_dip_ret_wr_owner_t,
    gm_dip_ret_wr_dinfo_t
);

  `include "gm_defs.vh"

  localparam integer N = GM_DIP_RET_ENTRIES;
  localparam integer IW = GM_DIP_RET_IDX_W;
  localparam integer TW = GM_DIP_RET_TAG_W;
  localparam integer D_W = GM_DINFO_W + TW + GM_OWNER_W;

  input clk;
  input rst_n;
  input gm_dip_en;
  input gm_dip_flush;
  input gm_dip_cold;
  input gm_dip_restore;
  input gm_dip_adv;
  input gm_cfg_part_en;
  input [GM_OWNER_W-1:0] gm_cfg_owner;
  input [GM_VA_W-1:0] gm_iag_restart_pc;
  input gm_iag_ret_early;
  input [GM_VA_W-1:0] gm_iag_ret_early_pc;
  input gm_iag_rdr_early;
  input [GM_VA_W-1:0] gm_ras_top_p0;
  output gm_dip_ret_valid_p0;
  output [GM_DINFO_W-1:0] gm_dip_ret_dinfo_p0;
  input gm_dip_ret_wr_t;
  input [GM_VA_W-1:0] gm_dip_ret_wr_pc_t;
  input [GM_OWNER_W-1:0] gm_dip_ret_wr_owner_t;
  input [GM_DINFO_W-1:0] gm_dip_ret_wr_dinfo_t;

  reg [N-1:0] gm_dip_ret_vld_q;
  reg [D_W-1:0] gm_dip_ret_mem_q[0:N-1];
  reg gm_dip_ret_out_vld_q;
  reg [GM_DINFO_W-1:0] gm_dip_ret_out_dinfo_q;

  // lookup: the stack top, or the restart block itself after a restore
  // The stack top moves once the return's block has advanced, so the result is taken only when
  // the final-selection register loads a new block and is held while that block waits.
  wire [GM_VA_W-1:0] gm_dip_ret_rd_pc;
  wire [IW-1:0] gm_dip_ret_rd_idx;
  wire [TW-1:0] gm_dip_ret_rd_tag;
  wire [D_W-1:0] gm_dip_ret_rd_e;
  wire gm_dip_ret_rd_hit;

  // A mispredicted return reads the table in its arbitration cycle with the resolved target,
  // because its corrected block is selected in the repair cycle. A corrected block that entered
  // final selection at that edge keeps the result until it advances.
  wire gm_dip_ret_take;

  assign gm_dip_ret_rd_pc = gm_iag_ret_early ? gm_iag_ret_early_pc :
      gm_dip_restore ? gm_iag_restart_pc : gm_ras_top_p0;
  assign gm_dip_ret_take = gm_iag_ret_early || gm_dip_adv || (gm_dip_restore && !gm_iag_rdr_early);
  assign gm_dip_ret_rd_idx = gm_dip_ret_rd_pc[0+:IW] ^ gm_dip_ret_rd_pc[GM_DIP_RET_IDX_HI_LSB+:IW];
  assign gm_dip_ret_rd_tag = gm_dip_ret_rd_pc[GM_DIP_RET_TAG_LSB+:TW] ^
      {{(TW - GM_VA_W + GM_DIP_RET_TAG_HI_LSB) {1'b0}},
       gm_dip_ret_rd_pc[GM_VA_W-1:GM_DIP_RET_TAG_HI_LSB]};
  assign gm_dip_ret_rd_e = gm_dip_ret_mem_q[gm_dip_ret_rd_idx];
  assign gm_dip_ret_rd_hit = gm_dip_en && gm_dip_ret_vld_q[gm_dip_ret_rd_idx] &&
      (gm_dip_ret_rd_e[GM_DINFO_W+:TW] == gm_dip_ret_rd_tag) &&
      (!gm_cfg_part_en || (gm_dip_ret_rd_e[GM_DINFO_W+TW+:GM_OWNER_W] == gm_cfg_owner));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_dip_ret_out_vld_q <= 1'b0;
    end else if (gm_dip_cold || !gm_dip_en) begin
      gm_dip_ret_out_vld_q <= 1'b0;
    end else if (gm_dip_ret_take) begin
      gm_dip_ret_out_vld_q <= gm_dip_ret_rd_hit;
    end
  end

  always @(posedge clk) begin
    if (gm_dip_ret_take) begin
      gm_dip_ret_out_dinfo_q <= gm_dip_ret_rd_e[GM_DINFO_W-1:0];
    end
  end

  assign gm_dip_ret_valid_p0 = gm_dip_ret_out_vld_q;
  assign gm_dip_ret_dinfo_p0 = gm_dip_ret_out_dinfo_q;

  // training write, skipped when the entry already holds it
  wire [IW-1:0] gm_dip_ret_wr_idx;
  wire [TW-1:0] gm_dip_ret_wr_tag;
  wire [D_W-1:0] gm_dip_ret_wr_e;
  wire gm_dip_ret_wr_go;

  assign gm_dip_ret_wr_idx = gm_dip_ret_wr_pc_t[0+:IW] ^
      gm_dip_ret_wr_pc_t[GM_DIP_RET_IDX_HI_LSB+:IW];
  assign gm_dip_ret_wr_tag = gm_dip_ret_wr_pc_t[GM_DIP_RET_TAG_LSB+:TW] ^
      {{(TW - GM_VA_W + GM_DIP_RET_TAG_HI_LSB) {1'b0}},
       gm_dip_ret_wr_pc_t[GM_VA_W-1:GM_DIP_RET_TAG_HI_LSB]};
  assign gm_dip_ret_wr_e = {gm_dip_ret_wr_owner_t, gm_dip_ret_wr_tag, gm_dip_ret_wr_dinfo_t};
  assign gm_dip_ret_wr_go = gm_dip_ret_wr_t &&
      !(gm_dip_ret_vld_q[gm_dip_ret_wr_idx] && (gm_dip_ret_mem_q[gm_dip_ret_wr_idx] == gm_dip_ret_wr_e));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_dip_ret_vld_q <= {N{1'b0}};
    end else if (gm_dip_flush) begin
      gm_dip_ret_vld_q <= {N{1'b0}};
    end else if (gm_dip_ret_wr_go) begin
      gm_dip_ret_vld_q[gm_dip_ret_wr_idx] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (gm_dip_ret_wr_go) begin
      gm_dip_ret_mem_q[gm_dip_ret_wr_idx] <= gm_dip_ret_wr_e;
    end
  end

endmodule
