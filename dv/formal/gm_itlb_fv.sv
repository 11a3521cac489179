module gm_itlb_fv (
    input logic clk,
    input logic rst_n,
    input logic tlb_req,
    input logic [55:0] tlb_va,
    input logic pf_req,
    input logic [55:0] pf_va,
    input logic [1:0] priv,
    input logic [1:0] mode,
    input logic [15:0] asid,
    input logic ser_load,
    input logic [10:0] flush,
    input logic sfence,
    input logic sfence_addr_valid,
    input logic sfence_asid_valid,
    input logic [35:0] sfence_vpn,
    input logic [15:0] sfence_asid,
    input logic rdr_valid,
    input logic [1:0] rdr_kind,
    input logic req_ready,
    input logic resp_valid,
    input logic [43:0] resp_ppn,
    input logic [3:0] resp_perm,
    input logic resp_page_fault,
    input logic resp_access_fault
);

  `include "gm_defs.vh"

  localparam integer ENTRIES = 48;

`ifdef FORMAL
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) assume (rst_n == started);

`ifdef GM_FV_UNIQUE
  // four pages and two address spaces keep the pair check small
  always @(*) assume ((tlb_va[47:14] == '0) && (asid[15:1] == '0));
`endif
`endif

  // one fixed page table of 4 KB leaves, whose global bit is a function of the page
  logic [35:0] global_mask;
  logic global_value;
`ifdef FORMAL
  // free initial value, then held
  logic [35:0] global_mask_q;
  logic global_value_q;
  always @(posedge clk) begin
    global_mask_q <= global_mask_q;
    global_value_q <= global_value_q;
  end
  assign global_mask = global_mask_q;
  assign global_value = global_value_q;
`else
  assign global_mask = '0;
  assign global_value = 1'b0;
`endif

  logic req_valid;
  logic [35:0] req_vpn;
  logic [15:0] req_asid;
  logic [1:0] req_mode;
  logic [3:0] perm;

  // walker: one answer per accepted request, never in the cycle it is accepted
  logic outstanding_q;
  logic resp_ok;
  assign resp_ok = resp_valid && outstanding_q;
  assign perm = {^(dut.gm_itlb_walk_vpn_q & global_mask) ^ global_value, resp_perm[2:0]};

  gm_itlb #(
      .FTQ_ENTRIES(8),
      .FTQ_IDX_W  (3)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .gm_icache_tlb_req_f0(tlb_req),
      .gm_icache_tlb_va_f0(tlb_va),
      .gm_itlb_hit_f0(),
      .gm_itlb_miss_f0(),
      .gm_itlb_ppn_f0(),
      .gm_itlb_exc_f0(),
      .gm_icache_pf_tlb_req(pf_req),
      .gm_icache_pf_tlb_va(pf_va),
      .gm_itlb_pf_hit(),
      .gm_itlb_pf_ppn(),
      .gm_cfg_ser_load(ser_load),
      .gm_cfg_ser_priv(priv),
      .gm_cfg_ser_mode(mode),
      .gm_cfg_ser_asid(asid),
      .gm_cfg_flush(flush),
      .gm_cfg_sfence(sfence),
      .gm_cfg_sfence_addr_valid(sfence_addr_valid),
      .gm_cfg_sfence_asid_valid(sfence_asid_valid),
      .gm_cfg_sfence_vpn(sfence_vpn),
      .gm_cfg_sfence_asid(sfence_asid),
      .gm_iag_rdr_valid(rdr_valid),
      .gm_iag_rdr_kind(rdr_kind),
      .gm_ifu_ptw_req_valid(req_valid),
      .gm_ifu_ptw_req_ready(req_ready),
      .gm_ifu_ptw_req_vpn(req_vpn),
      .gm_ifu_ptw_req_asid(req_asid),
      .gm_ifu_ptw_req_mode(req_mode),
      .gm_ifu_ptw_resp_valid(resp_ok),
      .gm_ifu_ptw_resp_ppn(resp_ppn),
      .gm_ifu_ptw_resp_level(GM_LVL_4K),
      .gm_ifu_ptw_resp_perm(perm),
      .gm_ifu_ptw_resp_page_fault(resp_page_fault),
      .gm_ifu_ptw_resp_access_fault(resp_access_fault)
  );

  // walks in flight seen at the port
  logic [1:0] walks_q;
  logic held_q;
  logic [35:0] held_vpn_q;
  logic [15:0] held_asid_q;
  logic [1:0] held_mode_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= 1'b0;
      walks_q <= '0;
      held_q <= 1'b0;
      held_vpn_q <= '0;
      held_asid_q <= '0;
      held_mode_q <= '0;
    end else begin
      outstanding_q <= (outstanding_q && !resp_valid) || (req_valid && req_ready);
      walks_q <= walks_q + 2'(req_valid && req_ready) - 2'(resp_ok);
      held_q <= req_valid && !req_ready;
      held_vpn_q <= req_vpn;
      held_asid_q <= req_asid;
      held_mode_q <= req_mode;
    end
  end

  // no two valid entries answer one address, checked on a pair of entries picked freely
  logic [5:0] first;
  logic [5:0] second;
`ifdef FORMAL
  logic [5:0] first_q;
  logic [5:0] second_q;
  always @(posedge clk) begin
    first_q <= first_q;
    second_q <= second_q;
  end
  assign first = first_q;
  assign second = second_q;
  always @(*) assume ((first < second) && (second < 6'(ENTRIES)));
`else
  assign first = 6'd0;
  assign second = 6'd1;
`endif

  logic overlap;
  assign overlap = dut.gm_itlb_valid_q[first] && dut.gm_itlb_valid_q[second] &&
      (dut.gm_itlb_vpn_q[first*GM_VPN_W+:GM_VPN_W] == dut.gm_itlb_vpn_q[second*GM_VPN_W+:GM_VPN_W]) &&
      (dut.gm_itlb_g_q[first] || dut.gm_itlb_g_q[second] ||
       (dut.gm_itlb_asid_q[first*GM_ASID_W+:GM_ASID_W] == dut.gm_itlb_asid_q[second*GM_ASID_W+:GM_ASID_W]));

  // entries hold 4 KB pages with the table's global bit and compare flags that agree with the
  // stored page, and a live walk targets a page not yet held
  logic [ENTRIES-1:0] shape;
  logic [ENTRIES-1:0] walk_match;
  always @(*) begin
    for (int i = 0; i < ENTRIES; i++) begin
      shape[i] = !dut.gm_itlb_valid_q[i] || ((dut.gm_itlb_size_q[i*2+:2] == 2'd0) && !dut.gm_itlb_big_q[i] &&
          (dut.gm_itlb_g_q[i] == (^(dut.gm_itlb_vpn_q[i*GM_VPN_W+:GM_VPN_W] & global_mask) ^ global_value)) &&
          (dut.gm_itlb_vpn_zero_q[i*GM_VPN_W+:GM_VPN_W] == ~dut.gm_itlb_vpn_q[i*GM_VPN_W+:GM_VPN_W]) &&
          ((dut.gm_itlb_asid_q[i*GM_ASID_W+:GM_ASID_W] & {GM_ASID_W{dut.gm_itlb_g_q[i]}}) == '0) &&
          (dut.gm_itlb_asid_zero_q[i*GM_ASID_W+:GM_ASID_W] ==
           (~dut.gm_itlb_asid_q[i*GM_ASID_W+:GM_ASID_W] & {GM_ASID_W{!dut.gm_itlb_g_q[i]}})));
      walk_match[i] = dut.gm_itlb_valid_q[i] &&
          (dut.gm_itlb_vpn_q[i*GM_VPN_W+:GM_VPN_W] == dut.gm_itlb_walk_vpn_q) &&
          (dut.gm_itlb_g_q[i] || (dut.gm_itlb_asid_q[i*GM_ASID_W+:GM_ASID_W] == dut.gm_itlb_walk_asid_q));
    end
  end

  logic [ENTRIES-1:0] in_domain;
  always @(*) begin
    for (int i = 0; i < ENTRIES; i++) begin
      in_domain[i] = !dut.gm_itlb_valid_q[i] || ((dut.gm_itlb_vpn_q[i*GM_VPN_W+2+:GM_VPN_W-2] == '0) &&
          (dut.gm_itlb_asid_q[i*GM_ASID_W+1+:GM_ASID_W-1] == '0));
    end
  end

  logic walk_live;
  assign walk_live = dut.gm_itlb_walk_busy_q && !dut.gm_itlb_walk_drop_q;

`ifdef FORMAL
  always @(*) begin
    if (rst_n) begin
      a_one_walk: assert ((walks_q <= 2'd1) && !(req_valid && (walks_q != 2'd0)));
      a_req_stable: assert (!held_q || (req_valid && (req_vpn == held_vpn_q) && (req_asid == held_asid_q) &&
                                        (req_mode == held_mode_q)));
      a_unique: assert (!overlap);
`ifdef GM_FV_UNIQUE
      h_shape: assert (&shape);
      h_walk: assert (!walk_live || (walk_match == '0));
      h_domain: assert ((&in_domain) && (dut.gm_itlb_walk_vpn_q[GM_VPN_W-1:2] == '0) &&
                        (dut.gm_itlb_walk_asid_q[GM_ASID_W-1:1] == '0) &&
                        (dut.gm_itlb_cur_asid_q[GM_ASID_W-1:1] == '0));
`endif
      h_busy: assert ((walks_q == 2'(outstanding_q)) && (!outstanding_q || (dut.gm_itlb_walk_busy_q &&
                                                                               !dut.gm_itlb_walk_req_q)) &&
                      (!dut.gm_itlb_walk_req_q || dut.gm_itlb_walk_busy_q) &&
                      (outstanding_q || !dut.gm_itlb_walk_busy_q || dut.gm_itlb_walk_req_q));
    end
  end
`else
  a_one_walk_sva : assert property (@(posedge clk) disable iff (!rst_n)
      (walks_q <= 2'd1) && !(req_valid && (walks_q != 2'd0)));
  a_req_stable_sva : assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready |=> req_valid && $stable(req_vpn) && $stable(req_asid) && $stable(req_mode));
  a_unique_sva : assert property (@(posedge clk) disable iff (!rst_n) !overlap);
`endif

endmodule
