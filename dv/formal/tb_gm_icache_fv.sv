`define GM_FV_NAME "icache"
module tb_gm_icache_fv;
  `include "tb_formal_sva.svh"

  logic fetch_valid, fetch_fault, pf_valid, rdr_valid, tlb_hit, tlb_miss, pf_tlb_hit, fencei, align_ready;
  logic ar_ready, r_valid;
  logic [1:0] rdr_kind, tlb_exc, priv, r_id, r_resp;
  logic [2:0] fetch_idx;
  logic [3:0] fetch_offset, fetch_epoch, epoch;
  logic [6:0] enable;
  logic pf_en;
  logic [43:0] tlb_ppn, pf_tlb_ppn;
  logic [55:0] fetch_pc, pf_pc;
  logic [255:0] r_data;

  // two sets and pages that keep address bits 13:12, as in the proofs
  always @(negedge clk) begin
    {fetch_valid, pf_valid, align_ready, ar_ready, r_valid, pf_tlb_hit} = 6'($urandom);
    fetch_fault = ($urandom % 32) == 0;
    rdr_valid = ($urandom % 32) == 0;
    fencei = ($urandom % 64) == 0;
    tlb_hit = ($urandom % 4) != 0;
    tlb_miss = !tlb_hit && (($urandom % 2) == 0);
    tlb_exc = 2'd0;
    {rdr_kind, priv, r_id, r_resp, fetch_idx, fetch_offset} = 17'($urandom);
    r_resp = (($urandom % 16) == 0) ? r_resp : 2'b00;
    fetch_epoch = 4'd0;
    epoch = 4'd0;
    enable = (($urandom % 64) == 0) ? 7'h00 : 7'h7f;
    pf_en = ($urandom % 64) != 0;
    fetch_pc = {42'($urandom % 4), 7'd0, 1'($urandom), 6'($urandom)};
    pf_pc = {42'($urandom % 4), 7'd0, 1'($urandom), 6'($urandom)};
    tlb_ppn = {42'($urandom % 2), 2'd0};
    pf_tlb_ppn = {42'($urandom % 2), 2'd0};
    r_data = {8{$urandom}};
  end

  gm_icache_fv dut (.*);
endmodule
