`timescale 1ps / 1ps

module gm_gate_reset_tb;

`include "gm_defs.vh"

  localparam integer FTQ_IDX_W = 5;
  localparam integer RESET_CYCLES = 8;
  localparam integer RUN_CYCLES = 64;

  reg clk;
  reg rst_n;
  reg [GM_VA_W-1:0] gm_ifu_reset_pc;
  reg gm_ifu_psel;
  reg gm_ifu_penable;
  reg gm_ifu_pwrite;
  reg [11:0] gm_ifu_paddr;
  reg [31:0] gm_ifu_pwdata;
  reg [3:0] gm_ifu_pstrb;
  reg [2:0] gm_ifu_pprot;
  wire [31:0] gm_ifu_prdata;
  wire gm_ifu_pready;
  wire gm_ifu_pslverr;
  reg gm_ifu_ser_valid;
  reg [FTQ_IDX_W-1:0] gm_ifu_ser_ftq_idx;
  reg [GM_HW_OFF_W-1:0] gm_ifu_ser_offset;
  reg [GM_XLEN-1:0] gm_ifu_ser_pc;
  reg [GM_PRIV_W-1:0] gm_ifu_ser_priv;
  reg [3:0] gm_ifu_ser_satp_mode;
  reg [GM_ASID_W-1:0] gm_ifu_ser_asid;
  reg [GM_SER_W-1:0] gm_ifu_ser_cmd;
  reg gm_ifu_ser_sfence_addr_valid;
  reg gm_ifu_ser_sfence_asid_valid;
  reg [GM_XLEN-1:0] gm_ifu_ser_sfence_addr;
  reg [GM_ASID_W-1:0] gm_ifu_ser_sfence_asid;
  reg [1:0] gm_ifu_res_valid;
  reg [2*FTQ_IDX_W-1:0] gm_ifu_res_ftq_idx;
  reg [2*GM_HW_OFF_W-1:0] gm_ifu_res_offset;
  reg [1:0] gm_ifu_res_slot;
  reg [2*GM_RES_W-1:0] gm_ifu_res_kind;
  reg [1:0] gm_ifu_res_taken;
  reg [2*GM_XLEN-1:0] gm_ifu_res_target;
  reg [1:0] gm_ifu_cmt_valid;
  reg [2*FTQ_IDX_W-1:0] gm_ifu_cmt_ftq_idx;
  reg [9:0] gm_ifu_cmt_count;
  wire gm_ifu_ar_valid;
  reg gm_ifu_ar_ready;
  wire [GM_AXI_ID_W-1:0] gm_ifu_ar_id;
  wire [GM_PA_W-1:0] gm_ifu_ar_addr;
  wire [7:0] gm_ifu_ar_len;
  wire [2:0] gm_ifu_ar_size;
  wire [1:0] gm_ifu_ar_burst;
  wire [2:0] gm_ifu_ar_prot;
  wire [3:0] gm_ifu_ar_cache;
  reg gm_ifu_r_valid;
  wire gm_ifu_r_ready;
  reg [GM_AXI_ID_W-1:0] gm_ifu_r_id;
  reg [GM_AXI_DATA_W-1:0] gm_ifu_r_data;
  reg [1:0] gm_ifu_r_resp;
  reg gm_ifu_r_last;
  reg [0:0] gm_ifu_r_user;
  wire gm_ifu_hint_valid;
  reg gm_ifu_hint_ready;
  wire [55:0] gm_ifu_hint_addr;
  wire gm_ifu_ptw_req_valid;
  reg gm_ifu_ptw_req_ready;
  wire [GM_VPN_W-1:0] gm_ifu_ptw_req_vpn;
  wire [GM_ASID_W-1:0] gm_ifu_ptw_req_asid;
  wire [GM_MODE_W-1:0] gm_ifu_ptw_req_mode;
  reg gm_ifu_ptw_resp_valid;
  reg [GM_PPN_W-1:0] gm_ifu_ptw_resp_ppn;
  reg [GM_LVL_W-1:0] gm_ifu_ptw_resp_level;
  reg [GM_PERM_W-1:0] gm_ifu_ptw_resp_perm;
  reg gm_ifu_ptw_resp_page_fault;
  reg gm_ifu_ptw_resp_access_fault;
  wire [7:0] gm_ifu_dec_valid;
  reg gm_ifu_dec_ready;
  wire [8*GM_XLEN-1:0] gm_ifu_dec_pc;
  wire [8*32-1:0] gm_ifu_dec_instr;
  wire [7:0] gm_ifu_dec_rvc;
  wire [8*FTQ_IDX_W-1:0] gm_ifu_dec_ftq_idx;
  wire [8*GM_HW_OFF_W-1:0] gm_ifu_dec_offset;
  wire [7:0] gm_ifu_dec_slot_valid;
  wire [7:0] gm_ifu_dec_slot;
  wire [7:0] gm_ifu_dec_pred_taken;
  wire [8*GM_XLEN-1:0] gm_ifu_dec_pred_target;
  wire [7:0] gm_ifu_dec_exc;
  wire [3:0] gm_ifu_dec_exc_cause;
  wire [GM_XLEN-1:0] gm_ifu_dec_exc_tval;

  gm_ifu u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .gm_ifu_reset_pc(gm_ifu_reset_pc),
      .gm_ifu_psel(gm_ifu_psel),
      .gm_ifu_penable(gm_ifu_penable),
      .gm_ifu_pwrite(gm_ifu_pwrite),
      .gm_ifu_paddr(gm_ifu_paddr),
      .gm_ifu_pwdata(gm_ifu_pwdata),
      .gm_ifu_pstrb(gm_ifu_pstrb),
      .gm_ifu_pprot(gm_ifu_pprot),
      .gm_ifu_prdata(gm_ifu_prdata),
      .gm_ifu_pready(gm_ifu_pready),
      .gm_ifu_pslverr(gm_ifu_pslverr),
      .gm_ifu_ser_valid(gm_ifu_ser_valid),
      .gm_ifu_ser_ftq_idx(gm_ifu_ser_ftq_idx),
      .gm_ifu_ser_offset(gm_ifu_ser_offset),
      .gm_ifu_ser_pc(gm_ifu_ser_pc),
      .gm_ifu_ser_priv(gm_ifu_ser_priv),
      .gm_ifu_ser_satp_mode(gm_ifu_ser_satp_mode),
      .gm_ifu_ser_asid(gm_ifu_ser_asid),
      .gm_ifu_ser_cmd(gm_ifu_ser_cmd),
      .gm_ifu_ser_sfence_addr_valid(gm_ifu_ser_sfence_addr_valid),
      .gm_ifu_ser_sfence_asid_valid(gm_ifu_ser_sfence_asid_valid),
      .gm_ifu_ser_sfence_addr(gm_ifu_ser_sfence_addr),
      .gm_ifu_ser_sfence_asid(gm_ifu_ser_sfence_asid),
      .gm_ifu_res_valid(gm_ifu_res_valid),
      .gm_ifu_res_ftq_idx(gm_ifu_res_ftq_idx),
      .gm_ifu_res_offset(gm_ifu_res_offset),
      .gm_ifu_res_slot(gm_ifu_res_slot),
      .gm_ifu_res_kind(gm_ifu_res_kind),
      .gm_ifu_res_taken(gm_ifu_res_taken),
      .gm_ifu_res_target(gm_ifu_res_target),
      .gm_ifu_cmt_valid(gm_ifu_cmt_valid),
      .gm_ifu_cmt_ftq_idx(gm_ifu_cmt_ftq_idx),
      .gm_ifu_cmt_count(gm_ifu_cmt_count),
      .gm_ifu_ar_valid(gm_ifu_ar_valid),
      .gm_ifu_ar_ready(gm_ifu_ar_ready),
      .gm_ifu_ar_id(gm_ifu_ar_id),
      .gm_ifu_ar_addr(gm_ifu_ar_addr),
      .gm_ifu_ar_len(gm_ifu_ar_len),
      .gm_ifu_ar_size(gm_ifu_ar_size),
      .gm_ifu_ar_burst(gm_ifu_ar_burst),
      .gm_ifu_ar_prot(gm_ifu_ar_prot),
      .gm_ifu_ar_cache(gm_ifu_ar_cache),
      .gm_ifu_r_valid(gm_ifu_r_valid),
      .gm_ifu_r_ready(gm_ifu_r_ready),
      .gm_ifu_r_id(gm_ifu_r_id),
      .gm_ifu_r_data(gm_ifu_r_data),
      .gm_ifu_r_resp(gm_ifu_r_resp),
      .gm_ifu_r_last(gm_ifu_r_last),
      .gm_ifu_r_user(gm_ifu_r_user),
      .gm_ifu_hint_valid(gm_ifu_hint_valid),
      .gm_ifu_hint_ready(gm_ifu_hint_ready),
      .gm_ifu_hint_addr(gm_ifu_hint_addr),
      .gm_ifu_ptw_req_valid(gm_ifu_ptw_req_valid),
      .gm_ifu_ptw_req_ready(gm_ifu_ptw_req_ready),
      .gm_ifu_ptw_req_vpn(gm_ifu_ptw_req_vpn),
      .gm_ifu_ptw_req_asid(gm_ifu_ptw_req_asid),
      .gm_ifu_ptw_req_mode(gm_ifu_ptw_req_mode),
      .gm_ifu_ptw_resp_valid(gm_ifu_ptw_resp_valid),
      .gm_ifu_ptw_resp_ppn(gm_ifu_ptw_resp_ppn),
      .gm_ifu_ptw_resp_level(gm_ifu_ptw_resp_level),
      .gm_ifu_ptw_resp_perm(gm_ifu_ptw_resp_perm),
      .gm_ifu_ptw_resp_page_fault(gm_ifu_ptw_resp_page_fault),
      .gm_ifu_ptw_resp_access_fault(gm_ifu_ptw_resp_access_fault),
      .gm_ifu_dec_valid(gm_ifu_dec_valid),
      .gm_ifu_dec_ready(gm_ifu_dec_ready),
      .gm_ifu_dec_pc(gm_ifu_dec_pc),
      .gm_ifu_dec_instr(gm_ifu_dec_instr),
      .gm_ifu_dec_rvc(gm_ifu_dec_rvc),
      .gm_ifu_dec_ftq_idx(gm_ifu_dec_ftq_idx),
      .gm_ifu_dec_offset(gm_ifu_dec_offset),
      .gm_ifu_dec_slot_valid(gm_ifu_dec_slot_valid),
      .gm_ifu_dec_slot(gm_ifu_dec_slot),
      .gm_ifu_dec_pred_taken(gm_ifu_dec_pred_taken),
      .gm_ifu_dec_pred_target(gm_ifu_dec_pred_target),
      .gm_ifu_dec_exc(gm_ifu_dec_exc),
      .gm_ifu_dec_exc_cause(gm_ifu_dec_exc_cause),
      .gm_ifu_dec_exc_tval(gm_ifu_dec_exc_tval)
  );

  // control outputs, each of which must be 0 or 1 from late in reset on
  wire [13:0] gm_gate_controls = {
    gm_ifu_pready,
    gm_ifu_pslverr,
    gm_ifu_ar_valid,
    gm_ifu_r_ready,
    gm_ifu_ptw_req_valid,
    gm_ifu_hint_valid,
    gm_ifu_dec_valid
  };
  integer gm_gate_unknown = 0;
  integer gm_gate_requests = 0;
  integer cycle;

  always #1250 clk = !clk;

  task check_controls;
    begin
      if ($isunknown(gm_gate_controls)) begin
        gm_gate_unknown = gm_gate_unknown + 1;
        $error("cycle %0d: unknown control output pready=%b pslverr=%b ar_valid=%b r_ready=%b ptw_req_valid=%b hint_valid=%b dec_valid=%b",
               cycle, gm_ifu_pready, gm_ifu_pslverr, gm_ifu_ar_valid, gm_ifu_r_ready,
               gm_ifu_ptw_req_valid, gm_ifu_hint_valid, gm_ifu_dec_valid);
      end
    end
  endtask

  // idle back end, L2 and walker that accept every request
  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    gm_ifu_reset_pc = 0;
    gm_ifu_psel = 0;
    gm_ifu_penable = 0;
    gm_ifu_pwrite = 0;
    gm_ifu_paddr = 0;
    gm_ifu_pwdata = 0;
    gm_ifu_pstrb = 0;
    gm_ifu_pprot = 0;
    gm_ifu_ser_valid = 0;
    gm_ifu_ser_ftq_idx = 0;
    gm_ifu_ser_offset = 0;
    gm_ifu_ser_pc = 0;
    gm_ifu_ser_priv = 0;
    gm_ifu_ser_satp_mode = 0;
    gm_ifu_ser_asid = 0;
    gm_ifu_ser_cmd = 0;
    gm_ifu_ser_sfence_addr_valid = 0;
    gm_ifu_ser_sfence_asid_valid = 0;
    gm_ifu_ser_sfence_addr = 0;
    gm_ifu_ser_sfence_asid = 0;
    gm_ifu_res_valid = 0;
    gm_ifu_res_ftq_idx = 0;
    gm_ifu_res_offset = 0;
    gm_ifu_res_slot = 0;
    gm_ifu_res_kind = 0;
    gm_ifu_res_taken = 0;
    gm_ifu_res_target = 0;
    gm_ifu_cmt_valid = 0;
    gm_ifu_cmt_ftq_idx = 0;
    gm_ifu_cmt_count = 0;
    gm_ifu_ar_ready = 0;
    gm_ifu_r_valid = 0;
    gm_ifu_r_id = 0;
    gm_ifu_r_data = 0;
    gm_ifu_r_resp = 0;
    gm_ifu_r_last = 0;
    gm_ifu_r_user = 0;
    gm_ifu_hint_ready = 1;
    gm_ifu_ptw_req_ready = 0;
    gm_ifu_ptw_resp_valid = 0;
    gm_ifu_ptw_resp_ppn = 0;
    gm_ifu_ptw_resp_level = 0;
    gm_ifu_ptw_resp_perm = 0;
    gm_ifu_ptw_resp_page_fault = 0;
    gm_ifu_ptw_resp_access_fault = 0;
    gm_ifu_dec_ready = 0;
    gm_ifu_reset_pc = 'h8000_0000;
    gm_ifu_ar_ready = 1'b1;
    gm_ifu_ptw_req_ready = 1'b1;
    gm_ifu_dec_ready = 1'b1;

    // registers start unknown; the reset is asserted from time 0, unless +no_reset asks for the
    // control run in which the check has to fail
    if ($test$plusargs("no_reset")) rst_n = 1'b1;
    for (cycle = 0; cycle < RESET_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if (cycle >= RESET_CYCLES - 2) check_controls();
    end
    rst_n = 1'b1;
    for (cycle = RESET_CYCLES; cycle < RESET_CYCLES + RUN_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      check_controls();
      if (gm_ifu_ar_valid === 1'b1) gm_gate_requests = gm_gate_requests + 1;
    end

    $display("gate_reset: %0d cycles with a cache line request after the reset", gm_gate_requests);
    if (gm_gate_unknown == 0) $display("PASS gate_reset: control outputs known from reset on");
    else $display("FAIL gate_reset: %0d cycles with an unknown control output", gm_gate_unknown);
    $finish;
  end

endmodule
