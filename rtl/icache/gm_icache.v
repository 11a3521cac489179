module gm_icache (
    clk,
    rst_n,
    gm_ftq_fetch_valid_f0,
    gm_ftq_fetch_pc_f0,
    gm_ftq_fetch_idx_f0,
    gm_ftq_fetch_offset_f0,
    gm_ftq_fetch_epoch_f0,
    gm_ftq_fetch_fault_f0,
    gm_icache_fetch_ready_f0,
    gm_icache_fetch_fire_f0,
    gm_icache_fetch_pc_f0,
    gm_ftq_pf_valid,
    gm_ftq_pf_pc,
    gm_icache_pf_ready,
    gm_iag_rdr_valid,
    gm_iag_rdr_kind,
    gm_iag_epoch,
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
    gm_cfg_enable,
    gm_cfg_fencei,
    gm_cfg_priv,
    gm_icache_valid_f1,
    gm_icache_data_f1,
    gm_icache_pc_f1,
    gm_icache_ftq_idx_f1,
    gm_icache_offset_f1,
    gm_icache_epoch_f1,
    gm_icache_exc_f1,
    gm_align_ready_f1,
    gm_ifu_ar_valid,
    gm_ifu_ar_ready,
    gm_ifu_ar_id,
    gm_ifu_ar_addr,
    gm_ifu_ar_len,
    gm_ifu_ar_size,
    gm_ifu_ar_burst,
    gm_ifu_ar_prot,
    gm_ifu_ar_cache,
    gm_ifu_r_valid,
    gm_ifu_r_ready,
    gm_ifu_r_id,
    gm_ifu_r_data,
    gm_ifu_r_resp,
    gm_ifu_r_last
);

`include "gm_defs.vh"

  parameter integer FTQ_ENTRIES = 32;
  parameter integer FTQ_IDX_W = 5;
  parameter integer IC_WAYS = 4;

  input clk;
  input rst_n;
  input gm_ftq_fetch_valid_f0;
  input [GM_VA_W-1:0] gm_ftq_fetch_pc_f0;
  input [FTQ_IDX_W-1:0] gm_ftq_fetch_idx_f0;
  input [GM_HW_OFF_W-1:0] gm_ftq_fetch_offset_f0;
  input [GM_EPOCH_W-1:0] gm_ftq_fetch_epoch_f0;
  input gm_ftq_fetch_fault_f0;
  output gm_icache_fetch_ready_f0;
  output gm_icache_fetch_fire_f0;
  output [GM_VA_W-1:0] gm_icache_fetch_pc_f0;
  input gm_ftq_pf_valid;
  input [GM_VA_W-1:0] gm_ftq_pf_pc;
  output gm_icache_pf_ready;
  input gm_iag_rdr_valid;
  input [GM_RDR_W-1:0] gm_iag_rdr_kind;
  input [GM_EPOCH_W-1:0] gm_iag_epoch;
  output gm_icache_tlb_req_f0;
  output [GM_VA_W-1:0] gm_icache_tlb_va_f0;
  input gm_itlb_hit_f0;
  input gm_itlb_miss_f0;
  input [GM_PPN_W-1:0] gm_itlb_ppn_f0;
  input [GM_EXC_W-1:0] gm_itlb_exc_f0;
  output gm_icache_pf_tlb_req;
  output [GM_VA_W-1:0] gm_icache_pf_tlb_va;
  input gm_itlb_pf_hit;
  input [GM_PPN_W-1:0] gm_itlb_pf_ppn;
  input [GM_EN_W-1:0] gm_cfg_enable;
  input gm_cfg_fencei;
  input [GM_PRIV_W-1:0] gm_cfg_priv;
  output gm_icache_valid_f1;
  output [255:0] gm_icache_data_f1;
  output [GM_VA_W-1:0] gm_icache_pc_f1;
  output [FTQ_IDX_W-1:0] gm_icache_ftq_idx_f1;
  output [GM_HW_OFF_W-1:0] gm_icache_offset_f1;
  output [GM_EPOCH_W-1:0] gm_icache_epoch_f1;
  output [GM_EXC_W-1:0] gm_icache_exc_f1;
  input gm_align_ready_f1;
  output gm_ifu_ar_valid;
  input gm_ifu_ar_ready;
  output [GM_AXI_ID_W-1:0] gm_ifu_ar_id;
  output [GM_PA_W-1:0] gm_ifu_ar_addr;
  output [7:0] gm_ifu_ar_len;
  output [2:0] gm_ifu_ar_size;
  output [1:0] gm_ifu_ar_burst;
  output [2:0] gm_ifu_ar_prot;
  output [3:0] gm_ifu_ar_cache;
  input gm_ifu_r_valid;
  output gm_ifu_r_ready;
  input [GM_AXI_ID_W-1:0] gm_ifu_r_id;
  input [GM_AXI_DATA_W-1:0] gm_ifu_r_data;
  input [1:0] gm_ifu_r_resp;
  input gm_ifu_r_last;

endmodule
