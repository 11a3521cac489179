`define GM_FV_NAME "lp"
module tb_gm_lp_fv;
  `include "tb_formal_sva.svh"
  `include "gm_defs.vh"

  logic lp_en, part_en, dinfo_valid, adv, load, fix, trn_valid;
  logic [1:0] reach, taken, fix_reach, fix_taken, fix_look, fix_look_reach, fix_look_taken;
  logic [7:0] fix_look_off;
  logic [55:0] fix_pc;
  logic [5:0] owner, fix_owner;
  logic [10:0] flush;
  logic [20:0] dinfo;
  logic [61:0] fix_meta;
  logic [55:0] pc;
  logic [383:0] counts;
  logic [1023:0] trn_rec;

  function automatic logic [7:0] cond_slot();
    return {1'b1, 3'(($urandom % 4) == 0 ? 1 : 0), 4'($urandom)};
  endfunction

  // two lines and two owners, so branches meet in their sets and entries change hands
  always @(negedge clk) begin
    lp_en = ($urandom % 64) != 0;
    if (($urandom % 200) == 0) part_en = !part_en;
    if (($urandom % 100) == 0) owner = 6'($urandom % 2);
    flush = (($urandom % 500) == 0) ? 11'h200 : 11'($urandom % 2);
    pc = {47'h40_0000_0000 + 47'($urandom % 2), 9'($urandom)};
    dinfo_valid = ($urandom % 8) != 0;
    dinfo = {5'($urandom), cond_slot(), cond_slot()};
    {adv, reach, taken} = 5'($urandom);
    load = ($urandom % 32) == 0;
    counts = {12{$urandom}};
    fix = ($urandom % 16) == 0;
    fix_meta = {$urandom, $urandom};
    fix_owner = 6'($urandom % 2);
    {fix_reach, fix_taken} = 4'($urandom);
    fix_pc = {47'h40_0000_0000 + 47'($urandom % 2), 9'($urandom)};
    {fix_look, fix_look_off, fix_look_reach, fix_look_taken} = 14'($urandom);
    trn_valid = ($urandom % 2) == 0;
    for (int i = 0; i < 32; i++) trn_rec[i*32+:32] = $urandom;
    trn_rec[GM_TR_PC_LSB+:GM_VA_W] = {47'h40_0000_0000 + 47'($urandom % 2), 9'($urandom)};
    trn_rec[GM_TR_PDIV_BIT] = 1'b1;
    trn_rec[GM_TR_PDI_LSB+:GM_DINFO_W] = {5'($urandom), cond_slot(), cond_slot()};
    trn_rec[GM_TR_OWNER_LSB+:GM_OWNER_W] = 6'($urandom % 2);
    trn_rec[GM_TR_RVALID_LSB+:2] = 2'b11;
    if (($urandom % 2) == 0) trn_rec[GM_TR_LPM_LSB+:GM_LP_META_W] = '0;
  end

  initial begin
    part_en = 1'b1;
    owner = 6'd0;
  end

  gm_lp_fv dut (.*);

  // the run must see hits, with partitioning on and off
  int hits_part = 0;
  int hits_shared = 0;
  always @(posedge clk) begin
    if (rst_n && |dut.hit) begin
      if (part_en) hits_part++;
      else hits_shared++;
    end
  end
  final begin
    $display("lp: %0d hits with partitioning on, %0d with it off", hits_part, hits_shared);
    if (hits_part == 0 || hits_shared == 0) $error("Assertion failed in tb.a_hit_owner_sva: no hits");
  end
endmodule
