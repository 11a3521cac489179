module gm_lp_fv (
    input logic clk,
    input logic rst_n,
    input logic lp_en,
    input logic part_en,
    input logic [5:0] owner,
    input logic [10:0] flush,
    input logic [55:0] pc,
    input logic dinfo_valid,
    input logic [20:0] dinfo,
    input logic adv,
    input logic [1:0] reach,
    input logic [1:0] taken,
    input logic load,
    input logic [383:0] counts,
    input logic fix,
    input logic [61:0] fix_meta,
    input logic [5:0] fix_owner,
    input logic [1:0] fix_reach,
    input logic [1:0] fix_taken,
    input logic [55:0] fix_pc,
    input logic [1:0] fix_look,
    input logic [7:0] fix_look_off,
    input logic [1:0] fix_look_reach,
    input logic [1:0] fix_look_taken,
    input logic trn_valid,
    input logic [1023:0] trn_rec
);

  `include "gm_defs.vh"

`ifdef FORMAL
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) assume (rst_n == started);
`endif

  logic [1:0] hit;
  logic [GM_LP_META_W-1:0] meta;
  logic [3:0] way_hit;
  logic [2*GM_LP_META_W-1:0] way_meta;

  // one decode information, presented as way 0's
  assign hit  = way_hit[1:0];
  assign meta = way_meta[GM_LP_META_W-1:0];

  gm_lp dut (
      .clk(clk),
      .rst_n(rst_n),
      .gm_cfg_lp_en(lp_en),
      .gm_cfg_part_en(part_en),
      .gm_cfg_owner(owner),
      .gm_cfg_flush(flush),
      .gm_iag_lp_pc(pc),
      .gm_iag_lp_way_dinfo_valid({1'b0, dinfo_valid}),
      .gm_iag_lp_way_dinfo({dinfo, dinfo}),
      .gm_lp_way_hit_p0(way_hit),
      .gm_lp_way_ovr_p0(),
      .gm_lp_way_dir_p0(),
      .gm_lp_way_meta_p0(way_meta),
      .gm_iag_lp_sel(2'b01),
      .gm_iag_lp_adv(adv),
      .gm_iag_lp_reach(reach),
      .gm_iag_lp_taken(taken),
      .gm_lp_snap_p0(),
      .gm_iag_lp_load(load),
      .gm_iag_lp_counts(counts),
      .gm_iag_lp_fix(fix),
      .gm_iag_lp_fix_meta(fix_meta),
      .gm_iag_lp_fix_owner(fix_owner),
      .gm_iag_lp_fix_reach(fix_reach),
      .gm_iag_lp_fix_taken(fix_taken),
      .gm_iag_lp_fix_pc(fix_pc),
      .gm_iag_lp_fix_look(fix_look),
      .gm_iag_lp_fix_look_off(fix_look_off),
      .gm_iag_lp_fix_look_reach(fix_look_reach),
      .gm_iag_lp_fix_look_taken(fix_look_taken),
      .gm_lp_fix_found_meta(),
      .gm_lp_fix_found_ovr(),
      .gm_lp_fix_found_dir(),
      .gm_ghm_trn_lp_valid(trn_valid),
      .gm_ghm_trn_lp_rec(trn_rec[GM_TR_W-1:0]),
      .gm_lp_trn_ready(),
      .gm_lp_stat_ovr(),
      .gm_lp_stat_wrong()
  );

  // entry named by each slot: the set of its branch address and the way in its metadata
  logic [4:0] entry[2];
  logic [1:0] allowed;
  always @(*) begin
    for (int s = 0; s < 2; s++) begin
      logic [4:0] hw;
      logic [8:1] addr;
      hw = pc[5:1] + 5'(dinfo[s*GM_SLOT_W+:GM_HW_OFF_W]);
      addr = {pc[8:6], hw};
      entry[s] = {addr[3:1] ^ addr[8:6], meta[s*GM_LP_MS_W+GM_LP_MS_WAY_LSB+:GM_LP_WAY_W]};
      allowed[s] = dut.gm_lp_valid_q[entry[s]] &&
          (!part_en || (dut.gm_lp_owner_q[entry[s]*GM_OWNER_W+:GM_OWNER_W] == owner));
    end
  end

`ifdef FORMAL
  always @(*) begin
    if (rst_n) begin
      a_hit_owner: assert ((hit & ~allowed) == 2'b00);
    end
  end
`else
  a_hit_owner_sva : assert property (@(posedge clk) disable iff (!rst_n) (hit & ~allowed) == 2'b00);
`endif

endmodule
