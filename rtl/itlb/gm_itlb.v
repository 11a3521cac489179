module gm_itlb (
    clk,
    rst_n,
    gm_icache_tlb_req_f0,
    gm_icache_tlb_va_f0,
    gm_itlb_hit_f0,
    gm_itlb_miss_f0,
    gm_itlb_ppn_f0,
    gm_itlb_exc_f0,
    gm_icache_pf_tlb_req,
    gm_icache_pf_tlb_va,
    gm_itlb_pf_hit,
    gm_itlb_pf_ppn,
    gm_cfg_priv,
    gm_cfg_mode,
    gm_cfg_asid,
    gm_cfg_flush,
    gm_cfg_sfence,
    gm_cfg_sfence_addr_valid,
    gm_cfg_sfence_asid_valid,
    gm_cfg_sfence_vpn,
    gm_cfg_sfence_asid,
    gm_iag_rdr_valid,
    gm_iag_rdr_kind,
    gm_ifu_ptw_req_valid,
    gm_ifu_ptw_req_ready,
    gm_ifu_ptw_req_vpn,
    gm_ifu_ptw_req_asid,
    gm_ifu_ptw_req_mode,
    gm_ifu_ptw_resp_valid,
    gm_ifu_ptw_resp_ppn,
    gm_ifu_ptw_resp_level,
    gm_ifu_ptw_resp_perm,
    gm_ifu_ptw_resp_page_fault,
    gm_ifu_ptw_resp_access_fault
);

`include "gm_defs.vh"

  parameter integer FTQ_ENTRIES = 32;
  parameter integer FTQ_IDX_W = 5;

  input clk;
  input rst_n;
  input gm_icache_tlb_req_f0;
  input [GM_VA_W-1:0] gm_icache_tlb_va_f0;
  output gm_itlb_hit_f0;
  output gm_itlb_miss_f0;
  output [GM_PPN_W-1:0] gm_itlb_ppn_f0;
  output [GM_EXC_W-1:0] gm_itlb_exc_f0;
  input gm_icache_pf_tlb_req;
  input [GM_VA_W-1:0] gm_icache_pf_tlb_va;
  output gm_itlb_pf_hit;
  output [GM_PPN_W-1:0] gm_itlb_pf_ppn;
  input [GM_PRIV_W-1:0] gm_cfg_priv;
  input [GM_MODE_W-1:0] gm_cfg_mode;
  input [GM_ASID_W-1:0] gm_cfg_asid;
  input [GM_FL_W-1:0] gm_cfg_flush;
  input gm_cfg_sfence;
  input gm_cfg_sfence_addr_valid;
  input gm_cfg_sfence_asid_valid;
  input [GM_VPN_W-1:0] gm_cfg_sfence_vpn;
  input [GM_ASID_W-1:0] gm_cfg_sfence_asid;
  input gm_iag_rdr_valid;
  input [GM_RDR_W-1:0] gm_iag_rdr_kind;
  output gm_ifu_ptw_req_valid;
  input gm_ifu_ptw_req_ready;
  output [GM_VPN_W-1:0] gm_ifu_ptw_req_vpn;
  output [GM_ASID_W-1:0] gm_ifu_ptw_req_asid;
  output [GM_MODE_W-1:0] gm_ifu_ptw_req_mode;
  input gm_ifu_ptw_resp_valid;
  input [GM_PPN_W-1:0] gm_ifu_ptw_resp_ppn;
  input [GM_LVL_W-1:0] gm_ifu_ptw_resp_level;
  input [GM_PERM_W-1:0] gm_ifu_ptw_resp_perm;
  input gm_ifu_ptw_resp_page_fault;
  input gm_ifu_ptw_resp_access_fault;

endmodule
