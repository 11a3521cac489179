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
    gm_cfg_ser_load,
    gm_cfg_ser_priv,
    gm_cfg_ser_mode,
    gm_cfg_ser_asid,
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
  input gm_cfg_ser_load;
  input [GM_PRIV_W-1:0] gm_cfg_ser_priv;
  input [GM_MODE_W-1:0] gm_cfg_ser_mode;
  input [GM_ASID_W-1:0] gm_cfg_ser_asid;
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

  localparam integer ENTRIES = 48;
  localparam integer FTQ_unused = FTQ_ENTRIES + FTQ_IDX_W;
  localparam integer LFSR_W = 6;
  localparam [1:0] SIZE_4K = 2'd0;
  localparam [1:0] SIZE_2M = 2'd1;
  localparam [1:0] SIZE_1G = 2'd2;

  // entry array
  // the VPN and ASID are stored with the page-size and global masks applied (masked bits are
  // zero) beside must-be-zero flags, and the PPN with its superpage offset bits cleared
  reg [ENTRIES-1:0] gm_itlb_valid_q;
  reg [ENTRIES*GM_VPN_W-1:0] gm_itlb_vpn_q;
  reg [ENTRIES*GM_VPN_W-1:0] gm_itlb_vpn_zero_q;
  reg [ENTRIES*2-1:0] gm_itlb_size_q;
  reg [ENTRIES-1:0] gm_itlb_big_q;
  reg [ENTRIES*GM_ASID_W-1:0] gm_itlb_asid_q;
  reg [ENTRIES*GM_ASID_W-1:0] gm_itlb_asid_zero_q;
  reg [ENTRIES-1:0] gm_itlb_g_q;
  reg [ENTRIES-1:0] gm_itlb_exec_u_q;
  reg [ENTRIES-1:0] gm_itlb_exec_s_q;
  reg [ENTRIES*GM_PPN_W-1:0] gm_itlb_ppn_q;

  // walk state
  reg gm_itlb_walk_busy_q;
  reg gm_itlb_walk_req_q;
  reg gm_itlb_walk_drop_q;
  reg [GM_VPN_W-1:0] gm_itlb_walk_vpn_q;
  reg [GM_ASID_W-1:0] gm_itlb_walk_asid_q;
  reg [GM_MODE_W-1:0] gm_itlb_walk_mode_q;

  // fault answer held for the fetch that started the walk
  reg gm_itlb_fault_valid_q;
  reg [GM_VPN_W-1:0] gm_itlb_fault_vpn_q;
  reg [GM_ASID_W-1:0] gm_itlb_fault_asid_q;
  reg [GM_MODE_W-1:0] gm_itlb_fault_mode_q;
  reg [GM_EXC_W-1:0] gm_itlb_fault_exc_q;

  reg [LFSR_W-1:0] gm_itlb_lfsr_q;

  // active mode
  reg [GM_PRIV_W-1:0] gm_itlb_cur_priv_q;
  reg [GM_MODE_W-1:0] gm_itlb_cur_mode_q;
  reg [GM_ASID_W-1:0] gm_itlb_cur_asid_q;

  // registered prefetch answer
  reg gm_itlb_pf_hit_q;
  reg [GM_PPN_W-1:0] gm_itlb_pf_ppn_q;

  wire gm_itlb_translate;
  wire gm_itlb_hit_lk;
  wire gm_itlb_miss_lk;
  wire [GM_PPN_W-1:0] gm_itlb_ppn_lk;
  wire [GM_EXC_W-1:0] gm_itlb_exc_lk;
  wire [ENTRIES-1:0] gm_itlb_match_lk;
  wire gm_itlb_pf_hit_lk;
  wire gm_itlb_pf_miss_lk;
  wire [GM_PPN_W-1:0] gm_itlb_pf_ppn_lk;
  wire [GM_EXC_W-1:0] gm_itlb_pf_exc_lk;
  wire [ENTRIES-1:0] gm_itlb_pf_match_lk;

  // own copy of the active mode, loaded at the same edge as gm_cfg's, so gm_cfg stays off the
  // lookup paths
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_itlb_cur_priv_q <= GM_PRIV_M;
      gm_itlb_cur_mode_q <= GM_MODE_BARE;
      gm_itlb_cur_asid_q <= {GM_ASID_W{1'b0}};
    end else if (gm_cfg_ser_load) begin
      gm_itlb_cur_priv_q <= gm_cfg_ser_priv;
      gm_itlb_cur_mode_q <= gm_cfg_ser_mode;
      gm_itlb_cur_asid_q <= gm_cfg_ser_asid;
    end
  end

  assign gm_itlb_translate = (gm_itlb_cur_mode_q != GM_MODE_BARE) && (gm_itlb_cur_priv_q != GM_PRIV_M);

  // superpage offset fields taken from the address
  reg [ENTRIES-1:0] gm_itlb_va_lo;
  reg [ENTRIES-1:0] gm_itlb_va_mid;
  integer i;

  always @(*) begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      gm_itlb_va_lo[i]  = gm_itlb_size_q[i*2+:2] != SIZE_4K;
      gm_itlb_va_mid[i] = gm_itlb_size_q[i*2+:2] == SIZE_1G;
    end
  end

  // fetch port
  gm_itlb_lookup #(
      .ENTRIES(ENTRIES)
  ) u_lookup_f0 (
      .gm_itlb_lk_va(gm_icache_tlb_va_f0[GM_VA_W-1:12]),
      .gm_itlb_lk_translate(gm_itlb_translate),
      .gm_itlb_lk_mode(gm_itlb_cur_mode_q),
      .gm_itlb_lk_priv(gm_itlb_cur_priv_q),
      .gm_itlb_lk_asid(gm_itlb_cur_asid_q),
      .gm_itlb_lk_entry_valid(gm_itlb_valid_q),
      .gm_itlb_lk_entry_one(gm_itlb_vpn_q),
      .gm_itlb_lk_entry_zero(gm_itlb_vpn_zero_q),
      .gm_itlb_lk_entry_asid_one(gm_itlb_asid_q),
      .gm_itlb_lk_entry_asid_zero(gm_itlb_asid_zero_q),
      .gm_itlb_lk_entry_va_lo(gm_itlb_va_lo),
      .gm_itlb_lk_entry_va_mid(gm_itlb_va_mid),
      .gm_itlb_lk_entry_exec_u(gm_itlb_exec_u_q),
      .gm_itlb_lk_entry_exec_s(gm_itlb_exec_s_q),
      .gm_itlb_lk_entry_ppn(gm_itlb_ppn_q),
      .gm_itlb_lk_hit(gm_itlb_hit_lk),
      .gm_itlb_lk_miss(gm_itlb_miss_lk),
      .gm_itlb_lk_ppn(gm_itlb_ppn_lk),
      .gm_itlb_lk_exc(gm_itlb_exc_lk),
      .gm_itlb_lk_match(gm_itlb_match_lk)
  );

  // prefetch port
  gm_itlb_lookup #(
      .ENTRIES(ENTRIES)
  ) u_lookup_pf (
      .gm_itlb_lk_va(gm_icache_pf_tlb_va[GM_VA_W-1:12]),
      .gm_itlb_lk_translate(gm_itlb_translate),
      .gm_itlb_lk_mode(gm_itlb_cur_mode_q),
      .gm_itlb_lk_priv(gm_itlb_cur_priv_q),
      .gm_itlb_lk_asid(gm_itlb_cur_asid_q),
      .gm_itlb_lk_entry_valid(gm_itlb_valid_q),
      .gm_itlb_lk_entry_one(gm_itlb_vpn_q),
      .gm_itlb_lk_entry_zero(gm_itlb_vpn_zero_q),
      .gm_itlb_lk_entry_asid_one(gm_itlb_asid_q),
      .gm_itlb_lk_entry_asid_zero(gm_itlb_asid_zero_q),
      .gm_itlb_lk_entry_va_lo(gm_itlb_va_lo),
      .gm_itlb_lk_entry_va_mid(gm_itlb_va_mid),
      .gm_itlb_lk_entry_exec_u(gm_itlb_exec_u_q),
      .gm_itlb_lk_entry_exec_s(gm_itlb_exec_s_q),
      .gm_itlb_lk_entry_ppn(gm_itlb_ppn_q),
      .gm_itlb_lk_hit(gm_itlb_pf_hit_lk),
      .gm_itlb_lk_miss(gm_itlb_pf_miss_lk),
      .gm_itlb_lk_ppn(gm_itlb_pf_ppn_lk),
      .gm_itlb_lk_exc(gm_itlb_pf_exc_lk),
      .gm_itlb_lk_match(gm_itlb_pf_match_lk)
  );

  // held walk fault
  wire gm_itlb_fault_hit;

  assign gm_itlb_fault_hit = gm_itlb_fault_valid_q && gm_itlb_miss_lk &&
                             (gm_itlb_fault_vpn_q == gm_icache_tlb_va_f0[47:12]);

  assign gm_itlb_hit_f0 = gm_icache_tlb_req_f0 && gm_itlb_hit_lk;
  assign gm_itlb_miss_f0 = gm_icache_tlb_req_f0 && gm_itlb_miss_lk && !gm_itlb_fault_hit;
  assign gm_itlb_ppn_f0 = gm_itlb_ppn_lk;
  assign gm_itlb_exc_f0 = !gm_icache_tlb_req_f0 ? GM_EXC_NONE :
                          gm_itlb_fault_hit ? gm_itlb_fault_exc_q : gm_itlb_exc_lk;

  // the prefetch answer follows its request by one cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_itlb_pf_hit_q <= 1'b0;
    end else begin
      gm_itlb_pf_hit_q <= gm_icache_pf_tlb_req && gm_itlb_pf_hit_lk;
    end
  end

  always @(posedge clk) begin
    if (gm_icache_pf_tlb_req) begin
      gm_itlb_pf_ppn_q <= gm_itlb_pf_ppn_lk;
    end
  end

  assign gm_itlb_pf_hit = gm_itlb_pf_hit_q;
  assign gm_itlb_pf_ppn = gm_itlb_pf_ppn_q;

  // events that void a walk in flight
  wire gm_itlb_flush_all;
  wire gm_itlb_kill;

  assign gm_itlb_flush_all = gm_cfg_flush[GM_FL_ITLB];
  assign gm_itlb_kill = gm_iag_rdr_valid || gm_cfg_sfence || gm_itlb_flush_all ||
                        (gm_itlb_cur_mode_q != gm_itlb_walk_mode_q) ||
                        (gm_itlb_cur_asid_q != gm_itlb_walk_asid_q);

  wire gm_itlb_walk_start;
  wire gm_itlb_resp;
  wire gm_itlb_resp_use;
  wire gm_itlb_resp_fault;
  wire gm_itlb_install;

  assign gm_itlb_walk_start = gm_icache_tlb_req_f0 && gm_itlb_miss_lk && !gm_itlb_fault_hit &&
                              !gm_itlb_walk_busy_q && !gm_iag_rdr_valid && !gm_cfg_sfence &&
                              !gm_itlb_flush_all;
  assign gm_itlb_resp = gm_itlb_walk_busy_q && !gm_itlb_walk_req_q && gm_ifu_ptw_resp_valid;
  assign gm_itlb_resp_use = gm_itlb_resp && !gm_itlb_walk_drop_q && !gm_itlb_kill;
  assign gm_itlb_resp_fault = gm_ifu_ptw_resp_page_fault || gm_ifu_ptw_resp_access_fault;
  assign gm_itlb_install = gm_itlb_resp_use && !gm_itlb_resp_fault;

  assign gm_ifu_ptw_req_valid = gm_itlb_walk_req_q;
  assign gm_ifu_ptw_req_vpn = gm_itlb_walk_vpn_q;
  assign gm_ifu_ptw_req_asid = gm_itlb_walk_asid_q;
  assign gm_ifu_ptw_req_mode = gm_itlb_walk_mode_q;

  // the request fields follow the fetch port while no walk is outstanding
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_itlb_walk_busy_q <= 1'b0;
      gm_itlb_walk_req_q  <= 1'b0;
      gm_itlb_walk_drop_q <= 1'b0;
      gm_itlb_walk_vpn_q  <= {GM_VPN_W{1'b0}};
      gm_itlb_walk_asid_q <= {GM_ASID_W{1'b0}};
      gm_itlb_walk_mode_q <= GM_MODE_BARE;
    end else if (!gm_itlb_walk_busy_q) begin
      gm_itlb_walk_busy_q <= gm_itlb_walk_start;
      gm_itlb_walk_req_q  <= gm_itlb_walk_start;
      gm_itlb_walk_drop_q <= 1'b0;
      gm_itlb_walk_vpn_q  <= gm_icache_tlb_va_f0[47:12];
      gm_itlb_walk_asid_q <= gm_itlb_cur_asid_q;
      gm_itlb_walk_mode_q <= gm_itlb_cur_mode_q;
    end else begin
      if (gm_itlb_walk_req_q && gm_ifu_ptw_req_ready) begin
        gm_itlb_walk_req_q <= 1'b0;
      end
      if (gm_itlb_resp) begin
        gm_itlb_walk_busy_q <= 1'b0;
      end else if (gm_itlb_kill) begin
        gm_itlb_walk_drop_q <= 1'b1;
      end
    end
  end

  // fault answer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_itlb_fault_valid_q <= 1'b0;
      gm_itlb_fault_vpn_q   <= {GM_VPN_W{1'b0}};
      gm_itlb_fault_asid_q  <= {GM_ASID_W{1'b0}};
      gm_itlb_fault_mode_q  <= GM_MODE_BARE;
      gm_itlb_fault_exc_q   <= GM_EXC_NONE;
    end else begin
      if (gm_itlb_resp_use && gm_itlb_resp_fault) begin
        gm_itlb_fault_valid_q <= 1'b1;
        gm_itlb_fault_vpn_q   <= gm_itlb_walk_vpn_q;
        gm_itlb_fault_asid_q  <= gm_itlb_walk_asid_q;
        gm_itlb_fault_mode_q  <= gm_itlb_walk_mode_q;
        gm_itlb_fault_exc_q   <= gm_ifu_ptw_resp_access_fault ? GM_EXC_ACCESS : GM_EXC_PAGE;
      end else if (gm_iag_rdr_valid || gm_cfg_sfence || gm_itlb_flush_all ||
                   gm_itlb_walk_start || (gm_itlb_cur_mode_q != gm_itlb_fault_mode_q) ||
                   (gm_itlb_cur_asid_q != gm_itlb_fault_asid_q)) begin
        gm_itlb_fault_valid_q <= 1'b0;
      end
    end
  end

  // replacement: first free entry, else pseudo-random
  reg [5:0] gm_itlb_free_idx;
  reg gm_itlb_free_any;
  wire [5:0] gm_itlb_victim;

  always @(*) begin
    gm_itlb_free_idx = 6'd0;
    gm_itlb_free_any = 1'b0;
    for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
      if (!gm_itlb_valid_q[i]) begin
        gm_itlb_free_idx = i[5:0];
        gm_itlb_free_any = 1'b1;
      end
    end
  end

  assign gm_itlb_victim = gm_itlb_free_any ? gm_itlb_free_idx :
                          (gm_itlb_lfsr_q < ENTRIES[5:0]) ? gm_itlb_lfsr_q : gm_itlb_lfsr_q - 6'd16;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_itlb_lfsr_q <= 6'h2d;
    end else begin
      gm_itlb_lfsr_q <= {gm_itlb_lfsr_q[4:0], gm_itlb_lfsr_q[5] ^ gm_itlb_lfsr_q[4]};
    end
  end

  // new entry fields
  wire [1:0] gm_itlb_new_size;
  wire gm_itlb_new_big;
  wire [GM_PPN_W-1:0] gm_itlb_new_ppn;
  wire [GM_VPN_W-1:0] gm_itlb_new_mask;
  wire [GM_ASID_W-1:0] gm_itlb_new_asid_mask;
  wire gm_itlb_new_x;
  wire gm_itlb_new_a;
  wire gm_itlb_new_u;

  assign gm_itlb_new_big = (gm_ifu_ptw_resp_level == GM_LVL_512G);
  assign gm_itlb_new_size = (gm_ifu_ptw_resp_level == GM_LVL_4K) ? SIZE_4K :
                            (gm_ifu_ptw_resp_level == GM_LVL_2M) ? SIZE_2M : SIZE_1G;

  // a 512 GB leaf is kept as the 1 GB page that covers the walked address
  assign gm_itlb_new_ppn = gm_itlb_new_big ?
      {gm_ifu_ptw_resp_ppn[43:27], gm_itlb_walk_vpn_q[26:18], gm_ifu_ptw_resp_ppn[17:0]} :
      gm_ifu_ptw_resp_ppn;

  assign gm_itlb_new_mask = {
    {(GM_VPN_W - 18) {1'b1}}, {9{gm_itlb_new_size != SIZE_1G}}, {9{gm_itlb_new_size == SIZE_4K}}
  };
  assign gm_itlb_new_asid_mask = {GM_ASID_W{!gm_ifu_ptw_resp_perm[GM_PERM_G]}};
  assign gm_itlb_new_x = gm_ifu_ptw_resp_perm[GM_PERM_X];
  assign gm_itlb_new_a = gm_ifu_ptw_resp_perm[GM_PERM_A];
  assign gm_itlb_new_u = gm_ifu_ptw_resp_perm[GM_PERM_U];

  // sfence.vma match per entry, a 512 GB page on its top nine VPN bits
  reg [ENTRIES-1:0] gm_itlb_fence_hit;
  reg [GM_VPN_W-1:0] gm_itlb_fence_differ;
  reg gm_itlb_fence_addr;
  reg gm_itlb_fence_asid;

  always @(*) begin
    gm_itlb_fence_hit = {ENTRIES{1'b0}};
    gm_itlb_fence_differ = {GM_VPN_W{1'b0}};
    gm_itlb_fence_addr = 1'b0;
    gm_itlb_fence_asid = 1'b0;
    for (i = 0; i < ENTRIES; i = i + 1) begin
      gm_itlb_fence_differ = (gm_cfg_sfence_vpn & gm_itlb_vpn_zero_q[i*GM_VPN_W+:GM_VPN_W]) |
                             (~gm_cfg_sfence_vpn & gm_itlb_vpn_q[i*GM_VPN_W+:GM_VPN_W]);
      gm_itlb_fence_addr = ~|(gm_itlb_fence_differ &{9'h1ff, {27{!gm_itlb_big_q[i]}}});
      gm_itlb_fence_asid = !gm_itlb_g_q[i] &&
                           (gm_itlb_asid_q[i*GM_ASID_W+:GM_ASID_W] == gm_cfg_sfence_asid);
      gm_itlb_fence_hit[i] = (!gm_cfg_sfence_addr_valid || gm_itlb_fence_addr) &&
                             (!gm_cfg_sfence_asid_valid || gm_itlb_fence_asid);
    end
  end

  // entry update
  // every leaf response overwrites the victim's fields and the late drop decision only reaches
  // its valid bit, so a dropped response costs the victim entry
  wire gm_itlb_fill;
  reg [ENTRIES-1:0] gm_itlb_valid_d;

  assign gm_itlb_fill = gm_itlb_resp && !gm_itlb_resp_fault;

  always @(*) begin
    gm_itlb_valid_d = gm_itlb_valid_q;
    if (gm_itlb_fill) begin
      gm_itlb_valid_d[gm_itlb_victim] = gm_itlb_install;
    end
    if (gm_cfg_sfence) begin
      gm_itlb_valid_d = gm_itlb_valid_d & ~gm_itlb_fence_hit;
    end
    if (gm_itlb_flush_all) begin
      gm_itlb_valid_d = {ENTRIES{1'b0}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_itlb_valid_q <= {ENTRIES{1'b0}};
    end else begin
      gm_itlb_valid_q <= gm_itlb_valid_d;
    end
  end

  // payload is qualified by the valid flops
  always @(posedge clk) begin
    if (gm_itlb_fill) begin
      gm_itlb_vpn_q[gm_itlb_victim*GM_VPN_W+:GM_VPN_W] <= gm_itlb_walk_vpn_q & gm_itlb_new_mask;
      gm_itlb_vpn_zero_q[gm_itlb_victim*GM_VPN_W+:GM_VPN_W] <= ~gm_itlb_walk_vpn_q &
                                                               gm_itlb_new_mask;
      gm_itlb_size_q[gm_itlb_victim*2+:2] <= gm_itlb_new_size;
      gm_itlb_big_q[gm_itlb_victim] <= gm_itlb_new_big;
      gm_itlb_asid_q[gm_itlb_victim*GM_ASID_W+:GM_ASID_W] <= gm_itlb_walk_asid_q &
                                                             gm_itlb_new_asid_mask;
      gm_itlb_asid_zero_q[gm_itlb_victim*GM_ASID_W+:GM_ASID_W] <= ~gm_itlb_walk_asid_q &
                                                                  gm_itlb_new_asid_mask;
      gm_itlb_g_q[gm_itlb_victim] <= gm_ifu_ptw_resp_perm[GM_PERM_G];
      gm_itlb_exec_u_q[gm_itlb_victim] <= gm_itlb_new_x && gm_itlb_new_a && gm_itlb_new_u;
      gm_itlb_exec_s_q[gm_itlb_victim] <= gm_itlb_new_x && gm_itlb_new_a && !gm_itlb_new_u;
      gm_itlb_ppn_q[gm_itlb_victim*GM_PPN_W+:GM_PPN_W] <= gm_itlb_new_ppn &
                                                          {{(GM_PPN_W - 18) {1'b1}},
                                                           gm_itlb_new_mask[17:0]};
    end
  end

  wire gm_itlb_unused_ok;

  assign gm_itlb_unused_ok = &{1'b0, gm_iag_rdr_kind, gm_itlb_pf_miss_lk, gm_itlb_pf_exc_lk,
                               gm_itlb_pf_match_lk, gm_itlb_match_lk, gm_cfg_flush,
                               gm_icache_tlb_va_f0[11:0], gm_icache_pf_tlb_va[11:0]};

endmodule
