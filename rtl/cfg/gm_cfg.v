module gm_cfg (
    clk,
    rst_n,
    gm_ifu_psel,
    gm_ifu_penable,
    gm_ifu_pwrite,
    gm_ifu_paddr,
    gm_ifu_pwdata,
    gm_ifu_pstrb,
    gm_ifu_pprot,
    gm_ifu_prdata,
    gm_ifu_pready,
    gm_ifu_pslverr,
    gm_ifu_ser_valid,
    gm_ifu_ser_ftq_idx,
    gm_ifu_ser_offset,
    gm_ifu_ser_pc,
    gm_ifu_ser_priv,
    gm_ifu_ser_satp_mode,
    gm_ifu_ser_asid,
    gm_ifu_ser_cmd,
    gm_ifu_ser_sfence_addr_valid,
    gm_ifu_ser_sfence_asid_valid,
    gm_ifu_ser_sfence_addr,
    gm_ifu_ser_sfence_asid,
    gm_cfg_ser_req,
    gm_cfg_ser_ftq_idx,
    gm_cfg_ser_offset,
    gm_cfg_ser_pc,
    gm_cfg_ser_cold,
    gm_iag_ser_accept,
    gm_iag_rdr_valid,
    gm_iag_rdr_kind,
    gm_cfg_enable,
    gm_cfg_policy,
    gm_cfg_part_en,
    gm_cfg_owner,
    gm_cfg_priv,
    gm_cfg_mode,
    gm_cfg_asid,
    gm_cfg_flush,
    gm_cfg_fencei,
    gm_cfg_sfence,
    gm_cfg_sfence_addr_valid,
    gm_cfg_sfence_asid_valid,
    gm_cfg_sfence_vpn,
    gm_cfg_sfence_asid,
    gm_ghm_trn_drop,
    gm_icache_fetch_fire_f0,
    gm_icache_fetch_pc_f0,
    gm_align_mf_valid
);

`include "gm_defs.vh"

  parameter integer FTQ_ENTRIES = 32;
  parameter integer FTQ_IDX_W = 5;
  parameter integer BTB_ENTRIES = 4096;
  parameter integer RAS_ENTRIES = 32;
  parameter integer IC_WAYS = 4;

  input clk;
  input rst_n;
  input gm_ifu_psel;
  input gm_ifu_penable;
  input gm_ifu_pwrite;
  input [11:0] gm_ifu_paddr;
  input [31:0] gm_ifu_pwdata;
  input [3:0] gm_ifu_pstrb;
  input [2:0] gm_ifu_pprot;
  output [31:0] gm_ifu_prdata;
  output gm_ifu_pready;
  output gm_ifu_pslverr;
  input gm_ifu_ser_valid;
  input [FTQ_IDX_W-1:0] gm_ifu_ser_ftq_idx;
  input [GM_HW_OFF_W-1:0] gm_ifu_ser_offset;
  input [GM_XLEN-1:0] gm_ifu_ser_pc;
  input [GM_PRIV_W-1:0] gm_ifu_ser_priv;
  input [3:0] gm_ifu_ser_satp_mode;
  input [GM_ASID_W-1:0] gm_ifu_ser_asid;
  input [GM_SER_W-1:0] gm_ifu_ser_cmd;
  input gm_ifu_ser_sfence_addr_valid;
  input gm_ifu_ser_sfence_asid_valid;
  input [GM_XLEN-1:0] gm_ifu_ser_sfence_addr;
  input [GM_ASID_W-1:0] gm_ifu_ser_sfence_asid;
  output gm_cfg_ser_req;
  output [FTQ_IDX_W-1:0] gm_cfg_ser_ftq_idx;
  output [GM_HW_OFF_W-1:0] gm_cfg_ser_offset;
  output [GM_XLEN-1:0] gm_cfg_ser_pc;
  output gm_cfg_ser_cold;
  input gm_iag_ser_accept;
  input gm_iag_rdr_valid;
  input [GM_RDR_W-1:0] gm_iag_rdr_kind;
  output [GM_EN_W-1:0] gm_cfg_enable;
  output gm_cfg_policy;
  output gm_cfg_part_en;
  output [GM_OWNER_W-1:0] gm_cfg_owner;
  output [GM_PRIV_W-1:0] gm_cfg_priv;
  output [GM_MODE_W-1:0] gm_cfg_mode;
  output [GM_ASID_W-1:0] gm_cfg_asid;
  output [GM_FL_W-1:0] gm_cfg_flush;
  output gm_cfg_fencei;
  output gm_cfg_sfence;
  output gm_cfg_sfence_addr_valid;
  output gm_cfg_sfence_asid_valid;
  output [GM_VPN_W-1:0] gm_cfg_sfence_vpn;
  output [GM_ASID_W-1:0] gm_cfg_sfence_asid;
  input gm_ghm_trn_drop;
  input gm_icache_fetch_fire_f0;
  input [GM_VA_W-1:0] gm_icache_fetch_pc_f0;
  input gm_align_mf_valid;

endmodule
