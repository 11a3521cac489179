module gm_itlb_sva #(
    parameter int ENTRIES = 48
) (
    input logic clk,
    input logic rst_n,
    input logic gm_icache_tlb_req_f0,
    input logic gm_itlb_hit_f0,
    input logic gm_itlb_miss_f0,
    input logic [1:0] gm_itlb_exc_f0,
    input logic gm_icache_pf_tlb_req,
    input logic gm_itlb_pf_hit,
    input logic gm_itlb_translate,
    input logic [ENTRIES-1:0] gm_itlb_match_lk,
    input logic [ENTRIES-1:0] gm_itlb_pf_match_lk,
    input logic gm_itlb_walk_start,
    input logic gm_itlb_walk_busy_q,
    input logic gm_itlb_walk_req_q,
    input logic gm_ifu_ptw_req_valid,
    input logic gm_ifu_ptw_req_ready,
    input logic [35:0] gm_ifu_ptw_req_vpn,
    input logic [15:0] gm_ifu_ptw_req_asid,
    input logic [1:0] gm_ifu_ptw_req_mode,
    input logic gm_ifu_ptw_resp_valid,
    input logic gm_itlb_install,
    input logic [ENTRIES-1:0] gm_itlb_valid_q,
    input logic [ENTRIES*36-1:0] gm_itlb_vpn_q,
    input logic [ENTRIES*36-1:0] gm_itlb_vpn_zero_q,
    input logic [ENTRIES*16-1:0] gm_itlb_asid_q,
    input logic [ENTRIES*16-1:0] gm_itlb_asid_zero_q
);

  default clocking @(posedge clk);
  endclocking

  a_no_walk_in_reset : assert property (!rst_n |-> !gm_ifu_ptw_req_valid);

  // one walk at a time
  a_one_walk : assert property (disable iff (!rst_n) gm_itlb_walk_start |-> !gm_itlb_walk_busy_q);
  a_req_owned : assert property (disable iff (!rst_n) gm_ifu_ptw_req_valid |-> gm_itlb_walk_busy_q);
  a_req_stable : assert property (disable iff (!rst_n)
      gm_ifu_ptw_req_valid && !gm_ifu_ptw_req_ready |=>
      gm_ifu_ptw_req_valid && $stable(gm_ifu_ptw_req_vpn) && $stable(gm_ifu_ptw_req_asid) &&
      $stable(gm_ifu_ptw_req_mode));
  a_resp_expected : assert property (disable iff (!rst_n)
      gm_ifu_ptw_resp_valid |-> gm_itlb_walk_busy_q && !gm_itlb_walk_req_q);
  a_install_from_walk : assert property (disable iff (!rst_n)
      gm_itlb_install |-> gm_ifu_ptw_resp_valid);

  // one answer per lookup
  a_one_answer : assert property (disable iff (!rst_n)
      $onehot0({gm_itlb_hit_f0, gm_itlb_miss_f0, gm_itlb_exc_f0 != 2'd0}));
  a_answer_needs_request : assert property (disable iff (!rst_n)
      !gm_icache_tlb_req_f0 |-> !gm_itlb_hit_f0 && !gm_itlb_miss_f0 && gm_itlb_exc_f0 == 2'd0);

  // the prefetch answer is registered
  a_pf_answer_needs_request : assert property (disable iff (!rst_n)
      gm_itlb_pf_hit |-> $past(gm_icache_pf_tlb_req));

  // never two entries for one page
  a_unique_f0 : assert property (disable iff (!rst_n)
      gm_icache_tlb_req_f0 && gm_itlb_translate |-> $onehot0(gm_itlb_match_lk));
  a_unique_pf : assert property (disable iff (!rst_n)
      gm_icache_pf_tlb_req && gm_itlb_translate |-> $onehot0(gm_itlb_pf_match_lk));

  // lookups match valid entries only
  a_match_valid_f0 : assert property (disable iff (!rst_n)
      (gm_itlb_match_lk & ~gm_itlb_valid_q) == '0);
  a_match_valid_pf : assert property (disable iff (!rst_n)
      (gm_itlb_pf_match_lk & ~gm_itlb_valid_q) == '0);

  // no bit of a valid entry is both must-be-1 and must-be-0
  logic [ENTRIES-1:0] flags_clash;
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      flags_clash[i] = gm_itlb_valid_q[i] &&
          (((gm_itlb_vpn_q[i*36+:36] & gm_itlb_vpn_zero_q[i*36+:36]) != '0) ||
           ((gm_itlb_asid_q[i*16+:16] & gm_itlb_asid_zero_q[i*16+:16]) != '0));
    end
  end
  a_flags_disjoint : assert property (disable iff (!rst_n) flags_clash == '0);

endmodule

`default_nettype none
bind gm_itlb gm_itlb_sva #(
    .ENTRIES(ENTRIES)
) u_gm_itlb_sva (
    .clk(clk),
    .rst_n(rst_n),
    .gm_icache_tlb_req_f0(gm_icache_tlb_req_f0),
    .gm_itlb_hit_f0(gm_itlb_hit_f0),
    .gm_itlb_miss_f0(gm_itlb_miss_f0),
    .gm_itlb_exc_f0(gm_itlb_exc_f0),
    .gm_icache_pf_tlb_req(gm_icache_pf_tlb_req),
    .gm_itlb_pf_hit(gm_itlb_pf_hit),
    .gm_itlb_translate(gm_itlb_translate),
    .gm_itlb_match_lk(gm_itlb_match_lk),
    .gm_itlb_pf_match_lk(gm_itlb_pf_match_lk),
    .gm_itlb_walk_start(gm_itlb_walk_start),
    .gm_itlb_walk_busy_q(gm_itlb_walk_busy_q),
    .gm_itlb_walk_req_q(gm_itlb_walk_req_q),
    .gm_ifu_ptw_req_valid(gm_ifu_ptw_req_valid),
    .gm_ifu_ptw_req_ready(gm_ifu_ptw_req_ready),
    .gm_ifu_ptw_req_vpn(gm_ifu_ptw_req_vpn),
    .gm_ifu_ptw_req_asid(gm_ifu_ptw_req_asid),
    .gm_ifu_ptw_req_mode(gm_ifu_ptw_req_mode),
    .gm_ifu_ptw_resp_valid(gm_ifu_ptw_resp_valid),
    .gm_itlb_install(gm_itlb_install),
    .gm_itlb_valid_q(gm_itlb_valid_q),
    .gm_itlb_vpn_q(gm_itlb_vpn_q),
    .gm_itlb_vpn_zero_q(gm_itlb_vpn_zero_q),
    .gm_itlb_asid_q(gm_itlb_asid_q),
    .gm_itlb_asid_zero_q(gm_itlb_asid_zero_q)
);
`default_nettype wire
