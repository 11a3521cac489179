`define GM_FV_NAME "itlb"
module tb_gm_itlb_fv;
  `include "tb_formal_sva.svh"

  logic tlb_req, pf_req, ser_load, sfence, sfence_addr_valid, sfence_asid_valid, rdr_valid, req_ready, resp_valid;
  logic resp_page_fault, resp_access_fault;
  logic [1:0] priv, mode, rdr_kind;
  logic [3:0] resp_perm;
  logic [10:0] flush;
  logic [15:0] asid, sfence_asid;
  logic [35:0] sfence_vpn;
  logic [43:0] resp_ppn;
  logic [55:0] tlb_va, pf_va;

  // a few pages and address spaces, so entries meet
  always @(negedge clk) begin
    {tlb_req, pf_req, sfence_addr_valid, sfence_asid_valid, req_ready, resp_valid} = 6'($urandom);
    {resp_page_fault, resp_access_fault} = (($urandom % 8) == 0) ? 2'($urandom) : 2'b00;
    sfence = ($urandom % 32) == 0;
    rdr_valid = ($urandom % 16) == 0;
    ser_load = ($urandom % 16) == 0;
    priv = 2'd1;
    mode = 2'd1;
    rdr_kind = 2'($urandom);
    resp_perm = 4'($urandom);
    flush = (($urandom % 128) == 0) ? 11'h80 : 11'd0;
    asid = 16'($urandom % 2);
    sfence_asid = 16'($urandom % 2);
    sfence_vpn = 36'($urandom % 8);
    resp_ppn = {$urandom, $urandom};
    tlb_va = {20'd0, 24'($urandom % 8), 12'($urandom)};
    pf_va = {20'd0, 24'($urandom % 8), 12'($urandom)};
  end

  gm_itlb_fv dut (.*);
endmodule
