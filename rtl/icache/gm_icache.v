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
    gm_cfg_pf_en,
    gm_cfg_fencei,
    gm_cfg_priv,
    gm_cfg_owner,
    gm_cfg_tpf_flush,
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
    gm_ifu_r_last,
    gm_ifu_r_user,
    gm_icache_tpf_trig_valid,
    gm_icache_tpf_trig_line,
    gm_tpf_trig_hit,
    gm_icache_tpf_fill_valid,
    gm_icache_tpf_fill_line,
    gm_icache_tpf_fill_owner,
    gm_icache_tpf_fill_hinted,
    gm_icache_tpf_fill_rec_en,
    gm_icache_tpf_fill_l2miss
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
  input gm_cfg_pf_en;
  input gm_cfg_fencei;
  input [GM_PRIV_W-1:0] gm_cfg_priv;
  input [GM_OWNER_W-1:0] gm_cfg_owner;
  input gm_cfg_tpf_flush;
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
  input [GM_AXI_RUSER_W-1:0] gm_ifu_r_user;
  output gm_icache_tpf_trig_valid;
  output [GM_PA_W-7:0] gm_icache_tpf_trig_line;
  input gm_tpf_trig_hit;
  output gm_icache_tpf_fill_valid;
  output [GM_PA_W-7:0] gm_icache_tpf_fill_line;
  output [GM_OWNER_W-1:0] gm_icache_tpf_fill_owner;
  output gm_icache_tpf_fill_hinted;
  output gm_icache_tpf_fill_rec_en;
  output gm_icache_tpf_fill_l2miss;

  localparam integer SETS = 256;
  localparam integer MSHRS = 4;
  localparam integer WAY_W = (IC_WAYS > 4) ? 3 : (IC_WAYS > 2) ? 2 : 1;
  localparam integer PLINE_W = GM_PA_W - 6;
  localparam integer TAG_W = GM_PA_W - 12;
  localparam integer HALF_W = GM_AXI_DATA_W;
  localparam integer LINE_W = 2 * HALF_W;
  localparam integer FTQ_unused = FTQ_ENTRIES;

  // fetch stage states
  localparam integer ST_W = 3;
  localparam [2:0] ST_LOOKUP = 3'd0;
  localparam [2:0] ST_REREAD = 3'd1;
  localparam [2:0] ST_WAIT = 3'd2;
  localparam [2:0] ST_POISON = 3'd3;
  localparam [2:0] ST_FAULT = 3'd4;

  // memory attributes: write-back read-allocate for fills, normal non-cacheable when disabled
  localparam [3:0] CACHE_FILL = 4'b1111;
  localparam [3:0] CACHE_BYPASS = 4'b0011;

  // an address that is non-canonical in Sv39 and Sv48 and legal when untranslated
  localparam [GM_VA_W-1:0] FAULT_PROBE_VA = {1'b1, {(GM_VA_W - 1) {1'b0}}};

  wire gm_icache_enabled;
  wire gm_icache_alive;

  // the reset is released synchronously, so it can gate the handshakes directly
  assign gm_icache_alive   = rst_n;
  assign gm_icache_enabled = gm_cfg_enable[GM_EN_IC];

  // miss status registers and read master
  wire gm_icache_alloc;
  wire gm_icache_alloc_load;
  wire gm_icache_cand_f1;
  reg [PLINE_W-1:0] gm_icache_alloc_pline;
  reg gm_icache_alloc_crit;
  reg [7:0] gm_icache_alloc_set;
  reg [WAY_W-1:0] gm_icache_alloc_way;
  reg gm_icache_alloc_install;
  wire [MSHRS-1:0] gm_icache_waiter;
  wire [GM_AXI_ID_W-1:0] gm_icache_free_idx;
  wire gm_icache_free_any;
  wire gm_icache_free_two;
  wire [MSHRS-1:0] gm_icache_mshr_valid;
  wire [MSHRS*PLINE_W-1:0] gm_icache_mshr_pline;
  wire [MSHRS*8-1:0] gm_icache_mshr_set;
  wire [MSHRS*WAY_W-1:0] gm_icache_mshr_way;
  wire [MSHRS-1:0] gm_icache_mshr_install;
  wire [MSHRS-1:0] gm_icache_mshr_poison;
  wire [MSHRS-1:0] gm_icache_mshr_done;
  wire [MSHRS-1:0] gm_icache_mshr_err;
  wire [MSHRS*LINE_W-1:0] gm_icache_mshr_fill;
  wire gm_icache_fill_wr;
  wire [WAY_W-1:0] gm_icache_fill_wr_way;
  wire [7:0] gm_icache_fill_wr_set;
  wire gm_icache_fill_wr_bank;
  wire [HALF_W-1:0] gm_icache_fill_wr_data;
  wire gm_icache_fill_install;
  wire [7:0] gm_icache_fill_install_set;
  wire [WAY_W-1:0] gm_icache_fill_install_way;
  wire [2:0] gm_icache_alloc_prot;
  wire [3:0] gm_icache_alloc_cache;

  assign gm_icache_alloc_prot  = {1'b1, 1'b0, gm_cfg_priv != GM_PRIV_U};
  assign gm_icache_alloc_cache = gm_icache_alloc_install ? CACHE_FILL : CACHE_BYPASS;

  gm_icache_mshr #(
      .WAY_W(WAY_W),
      .MSHRS(MSHRS)
  ) u_mshr (
      .clk(clk),
      .rst_n(rst_n),
      .gm_icache_alloc(gm_icache_alloc),
      .gm_icache_alloc_load(gm_icache_alloc_load),
      .gm_icache_alloc_pline(gm_icache_alloc_pline),
      .gm_icache_alloc_crit(gm_icache_alloc_crit),
      .gm_icache_alloc_set(gm_icache_alloc_set),
      .gm_icache_alloc_way(gm_icache_alloc_way),
      .gm_icache_alloc_install(gm_icache_alloc_install),
      .gm_icache_alloc_demand(gm_icache_cand_f1),
      .gm_icache_alloc_prot(gm_icache_alloc_prot),
      .gm_icache_alloc_cache(gm_icache_alloc_cache),
      .gm_icache_alloc_owner(gm_cfg_owner),
      .gm_icache_alloc_hinted(gm_tpf_trig_hit),
      .gm_icache_fencei(gm_cfg_fencei),
      .gm_icache_tpf_flush(gm_cfg_tpf_flush),
      .gm_icache_waiter(gm_icache_waiter),
      .gm_icache_mshr_free_idx(gm_icache_free_idx),
      .gm_icache_mshr_free_any(gm_icache_free_any),
      .gm_icache_mshr_free_two(gm_icache_free_two),
      .gm_icache_mshr_valid(gm_icache_mshr_valid),
      .gm_icache_mshr_pline(gm_icache_mshr_pline),
      .gm_icache_mshr_set(gm_icache_mshr_set),
      .gm_icache_mshr_way(gm_icache_mshr_way),
      .gm_icache_mshr_install(gm_icache_mshr_install),
      .gm_icache_mshr_poison(gm_icache_mshr_poison),
      .gm_icache_mshr_done(gm_icache_mshr_done),
      .gm_icache_mshr_err(gm_icache_mshr_err),
      .gm_icache_mshr_fill(gm_icache_mshr_fill),
      .gm_icache_fill_wr(gm_icache_fill_wr),
      .gm_icache_fill_wr_way(gm_icache_fill_wr_way),
      .gm_icache_fill_wr_set(gm_icache_fill_wr_set),
      .gm_icache_fill_wr_bank(gm_icache_fill_wr_bank),
      .gm_icache_fill_wr_data(gm_icache_fill_wr_data),
      .gm_icache_fill_install(gm_icache_fill_install),
      .gm_icache_fill_install_set(gm_icache_fill_install_set),
      .gm_icache_fill_install_way(gm_icache_fill_install_way),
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
      .gm_icache_tpf_fill_valid(gm_icache_tpf_fill_valid),
      .gm_icache_tpf_fill_line(gm_icache_tpf_fill_line),
      .gm_icache_tpf_fill_owner(gm_icache_tpf_fill_owner),
      .gm_icache_tpf_fill_hinted(gm_icache_tpf_fill_hinted),
      .gm_icache_tpf_fill_rec_en(gm_icache_tpf_fill_rec_en),
      .gm_icache_tpf_fill_l2miss(gm_icache_tpf_fill_l2miss)
  );

  // fetch stage registers
  reg gm_icache_valid_f1_q;
  reg [ST_W-1:0] gm_icache_state_f1_q;
  reg [GM_VA_W-1:0] gm_icache_pc_f1_q;
  reg [FTQ_IDX_W-1:0] gm_icache_idx_f1_q;
  reg [GM_HW_OFF_W-1:0] gm_icache_off_f1_q;
  reg [GM_EPOCH_W-1:0] gm_icache_epoch_f1_q;
  reg [GM_EXC_W-1:0] gm_icache_exc_f1_q;
  reg [PLINE_W-1:0] gm_icache_pline_f1_q;
  reg [GM_AXI_ID_W-1:0] gm_icache_mshr_f1_q;

  // output register
  reg gm_icache_out_valid_q;
  reg [HALF_W-1:0] gm_icache_out_data_q;
  reg [GM_VA_W-1:0] gm_icache_out_pc_q;
  reg [FTQ_IDX_W-1:0] gm_icache_out_idx_q;
  reg [GM_HW_OFF_W-1:0] gm_icache_out_off_q;
  reg [GM_EPOCH_W-1:0] gm_icache_out_epoch_q;
  reg [GM_EXC_W-1:0] gm_icache_out_exc_q;

  // prefetch probe stage
  reg gm_icache_pf_valid_q;
  reg [5:0] gm_icache_pf_vline_q;
  reg [7:0] gm_icache_pf_set_q;
  reg gm_icache_pf_crit_q;

  // tag write one cycle after allocation
  reg gm_icache_tag_wr_q;
  reg [7:0] gm_icache_tag_wr_set_q;
  reg [WAY_W-1:0] gm_icache_tag_wr_way_q;
  reg [TAG_W-1:0] gm_icache_tag_wr_tag_q;

  // valid and not-recently-used rows of the sets in use
  wire [IC_WAYS-1:0] gm_icache_valid_row_f1;
  wire [IC_WAYS-1:0] gm_icache_nru_row_f1;
  wire [IC_WAYS-1:0] gm_icache_valid_row_pf;
  wire [IC_WAYS-1:0] gm_icache_nru_row_pf;

  // f0 request
  wire [GM_EXC_W-1:0] gm_icache_exc_f0;
  wire gm_icache_need_lo_f0;
  wire gm_icache_need_hi_f0;
  wire gm_icache_ram_ok_f0;
  wire gm_icache_leave_f1;
  wire gm_icache_free_f1;
  wire gm_icache_ready_f0;
  wire gm_icache_fire_f0;
  wire gm_icache_read_f0;

  // the fault probe tells Bare or M-mode (access fault) from translated mode (page fault)
  assign gm_icache_tlb_req_f0 = gm_ftq_fetch_valid_f0;
  assign gm_icache_tlb_va_f0 = gm_ftq_fetch_fault_f0 ? FAULT_PROBE_VA : gm_ftq_fetch_pc_f0;
  assign gm_icache_exc_f0 = !gm_ftq_fetch_fault_f0 ? gm_itlb_exc_f0 :
                            (gm_itlb_exc_f0 == GM_EXC_PAGE) ? GM_EXC_PAGE : GM_EXC_ACCESS;

  assign gm_icache_need_lo_f0 = !gm_ftq_fetch_pc_f0[5];
  assign gm_icache_need_hi_f0 = gm_ftq_fetch_pc_f0[5] || (gm_ftq_fetch_pc_f0[4:1] != 4'd0);

  // a fill write or tag write takes the bank first
  wire gm_icache_banks_f0;

  assign gm_icache_banks_f0 = !gm_icache_tag_wr_q &&
      !(gm_icache_fill_wr && (gm_icache_fill_wr_bank == 1'b0) && gm_icache_need_lo_f0) &&
      !(gm_icache_fill_wr && (gm_icache_fill_wr_bank == 1'b1) && gm_icache_need_hi_f0);
  assign gm_icache_ram_ok_f0 = (gm_icache_exc_f0 != GM_EXC_NONE) || gm_icache_banks_f0;

  assign gm_icache_ready_f0 = gm_icache_alive && !gm_iag_rdr_valid && gm_icache_free_f1 &&
                              (gm_ftq_fetch_fault_f0 || !gm_itlb_miss_f0) &&
                              (gm_ftq_fetch_fault_f0 || gm_itlb_hit_f0 ||
                               (gm_itlb_exc_f0 != GM_EXC_NONE)) &&
                              gm_icache_ram_ok_f0;
  assign gm_icache_fire_f0 = gm_ftq_fetch_valid_f0 && gm_icache_ready_f0;
  // the rams are read before the translation is known, and a read for a block that does not
  // enter f1 is simply dropped
  assign gm_icache_read_f0 = gm_ftq_fetch_valid_f0 && gm_icache_alive && !gm_iag_rdr_valid &&
                             gm_icache_free_f1 && gm_icache_banks_f0;

  assign gm_icache_fetch_ready_f0 = gm_icache_ready_f0;
  assign gm_icache_fetch_fire_f0 = gm_icache_fire_f0;
  assign gm_icache_fetch_pc_f0 = gm_ftq_fetch_pc_f0;

  // f1 re-read
  wire [7:0] gm_icache_set_f1;
  wire gm_icache_need_lo_f1;
  wire gm_icache_need_hi_f1;
  wire gm_icache_reread_f1;

  assign gm_icache_set_f1 = gm_icache_pc_f1_q[13:6];
  assign gm_icache_need_lo_f1 = !gm_icache_pc_f1_q[5];
  assign gm_icache_need_hi_f1 = gm_icache_pc_f1_q[5] || (gm_icache_pc_f1_q[4:1] != 4'd0);
  assign gm_icache_reread_f1 = gm_icache_valid_f1_q && (gm_icache_state_f1_q == ST_REREAD) &&
      !gm_iag_rdr_valid && !gm_icache_tag_wr_q &&
      !(gm_icache_fill_wr && (gm_icache_fill_wr_bank == 1'b0) && gm_icache_need_lo_f1) &&
      !(gm_icache_fill_wr && (gm_icache_fill_wr_bank == 1'b1) && gm_icache_need_hi_f1);

  // prefetch probe in every cycle the tag rams are free
  // The fetch read waits on the f1 decision, so the f1 hit now reaches the prefetch handshake.
  wire gm_icache_pf_idle;
  wire gm_icache_pf_fire;
  wire gm_icache_pf_probe;

  assign gm_icache_pf_idle = gm_icache_alive && !gm_iag_rdr_valid && !gm_icache_tag_wr_q &&
                             !gm_icache_reread_f1 && !gm_icache_read_f0;
  assign gm_icache_pf_ready = gm_icache_pf_idle;
  assign gm_icache_pf_fire = gm_ftq_pf_valid && gm_icache_pf_idle;
  // the tags are read before the translation is known, to keep the lookup off the ram enables
  assign gm_icache_pf_probe = gm_icache_pf_fire && gm_icache_enabled && gm_cfg_pf_en &&
                              !gm_cfg_fencei;
  assign gm_icache_pf_tlb_req = gm_ftq_pf_valid && gm_cfg_pf_en;
  assign gm_icache_pf_tlb_va = gm_ftq_pf_pc;

  // ram ports
  wire [7:0] gm_icache_rd_set;
  wire gm_icache_tag_rd;
  wire gm_icache_rd_lo;
  wire gm_icache_rd_hi;
  wire [IC_WAYS*64-1:0] gm_icache_tag_q;
  wire [IC_WAYS*LINE_W-1:0] gm_icache_data_q;

  assign gm_icache_rd_set = gm_icache_reread_f1 ? gm_icache_set_f1 :
                            gm_icache_read_f0 ? gm_ftq_fetch_pc_f0[13:6] : gm_ftq_pf_pc[13:6];
  assign gm_icache_tag_rd = gm_icache_read_f0 || gm_icache_reread_f1 || gm_icache_pf_probe;
  assign gm_icache_rd_lo = (gm_icache_read_f0 && gm_icache_need_lo_f0) ||
                           (gm_icache_reread_f1 && gm_icache_need_lo_f1);
  assign gm_icache_rd_hi = (gm_icache_read_f0 && gm_icache_need_hi_f0) ||
                           (gm_icache_reread_f1 && gm_icache_need_hi_f1);

  genvar way;
  genvar bank;
  generate
    for (way = 0; way < IC_WAYS; way = way + 1) begin : g_way
      wire gm_icache_tag_we;

      assign gm_icache_tag_we = gm_icache_tag_wr_q && (gm_icache_tag_wr_way_q == way);

      gm_ram_sp #(
          .DEPTH(SETS),
          .WIDTH(64)
      ) u_tag (
          .clk  (clk),
          .ce   (gm_icache_tag_rd || gm_icache_tag_we),
          .we   (gm_icache_tag_we),
          .addr (gm_icache_tag_we ? gm_icache_tag_wr_set_q : gm_icache_rd_set),
          .wdata({{(64 - TAG_W) {1'b0}}, gm_icache_tag_wr_tag_q}),
          .rdata(gm_icache_tag_q[way*64+:64])
      );

      for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
        wire gm_icache_data_we;
        wire gm_icache_data_rd;

        assign gm_icache_data_we = gm_icache_fill_wr && (gm_icache_fill_wr_way == way) &&
                                   (gm_icache_fill_wr_bank == bank);
        assign gm_icache_data_rd = (bank == 0) ? gm_icache_rd_lo : gm_icache_rd_hi;

        gm_ram_sp #(
            .DEPTH(SETS),
            .WIDTH(HALF_W)
        ) u_data (
            .clk  (clk),
            .ce   (gm_icache_data_rd || gm_icache_data_we),
            .we   (gm_icache_data_we),
            .addr (gm_icache_data_we ? gm_icache_fill_wr_set : gm_icache_rd_set),
            .wdata(gm_icache_fill_wr_data),
            .rdata(gm_icache_data_q[way*LINE_W+bank*HALF_W+:HALF_W])
        );
      end
    end
  endgenerate

  // tag compare and way select
  reg [IC_WAYS-1:0] gm_icache_way_hit_f1;
  reg [IC_WAYS-1:0] gm_icache_held_f1;
  reg [LINE_W-1:0] gm_icache_hit_line_f1;
  reg [IC_WAYS-1:0] gm_icache_pf_way_hit;
  reg [IC_WAYS-1:0] gm_icache_held_pf;
  wire [7:0] gm_icache_pf_set;
  integer w;
  integer m;

  assign gm_icache_pf_set = gm_icache_pf_set_q;

  // the ITLB answers a probe in the next cycle, from its own register
  wire gm_icache_pf_valid;
  wire [PLINE_W-1:0] gm_icache_pf_pline;

  assign gm_icache_pf_valid = gm_icache_pf_valid_q && gm_itlb_pf_hit;
  assign gm_icache_pf_pline = {gm_itlb_pf_ppn, gm_icache_pf_vline_q};

  always @(*) begin
    gm_icache_hit_line_f1 = {LINE_W{1'b0}};
    for (w = 0; w < IC_WAYS; w = w + 1) begin
      gm_icache_way_hit_f1[w] = gm_icache_valid_row_f1[w] &&
          (gm_icache_tag_q[w*64+:TAG_W] == gm_icache_pline_f1_q[PLINE_W-1:6]);
      if (gm_icache_way_hit_f1[w]) begin
        gm_icache_hit_line_f1 = gm_icache_hit_line_f1 | gm_icache_data_q[w*LINE_W+:LINE_W];
      end
      gm_icache_pf_way_hit[w] = gm_icache_valid_row_pf[w] &&
          (gm_icache_tag_q[w*64+:TAG_W] == gm_icache_pf_pline[PLINE_W-1:6]);
    end
  end

  // ways that an outstanding miss owns
  always @(*) begin
    gm_icache_held_f1 = {IC_WAYS{1'b0}};
    gm_icache_held_pf = {IC_WAYS{1'b0}};
    for (m = 0; m < MSHRS; m = m + 1) begin
      for (w = 0; w < IC_WAYS; w = w + 1) begin
        if (gm_icache_mshr_valid[m] && gm_icache_mshr_install[m] &&
            (gm_icache_mshr_way[m*WAY_W+:WAY_W] == w[WAY_W-1:0])) begin
          if (gm_icache_mshr_set[m*8+:8] == gm_icache_set_f1) begin
            gm_icache_held_f1[w] = 1'b1;
          end
          if (gm_icache_mshr_set[m*8+:8] == gm_icache_pf_set) begin
            gm_icache_held_pf[w] = 1'b1;
          end
        end
      end
    end
  end

  // outstanding miss to the same line
  reg gm_icache_join_f1;
  reg [GM_AXI_ID_W-1:0] gm_icache_join_idx_f1;
  reg gm_icache_inflight_f1;
  reg gm_icache_pf_inflight;

  always @(*) begin
    gm_icache_join_f1 = 1'b0;
    gm_icache_join_idx_f1 = {GM_AXI_ID_W{1'b0}};
    gm_icache_inflight_f1 = 1'b0;
    gm_icache_pf_inflight = 1'b0;
    for (m = 0; m < MSHRS; m = m + 1) begin
      if (gm_icache_mshr_valid[m] && gm_icache_mshr_install[m] &&
          (gm_icache_mshr_pline[m*PLINE_W+:PLINE_W] == gm_icache_pline_f1_q)) begin
        gm_icache_join_f1 = 1'b1;
        gm_icache_join_idx_f1 = m[GM_AXI_ID_W-1:0];
      end
      if (gm_icache_mshr_valid[m] &&
          (gm_icache_mshr_pline[m*PLINE_W+:PLINE_W] == gm_icache_pline_f1_q)) begin
        gm_icache_inflight_f1 = 1'b1;
      end
      if (gm_icache_mshr_valid[m] &&
          (gm_icache_mshr_pline[m*PLINE_W+:PLINE_W] == gm_icache_pf_pline)) begin
        gm_icache_pf_inflight = 1'b1;
      end
    end
  end

  // victims: an invalid way, else a not-recently-used way, else any way no miss owns
  wire [WAY_W-1:0] gm_icache_victim_f1;
  wire gm_icache_victim_ok_f1;
  wire [WAY_W-1:0] gm_icache_victim_pf;
  wire gm_icache_victim_ok_pf;

  gm_icache_victim #(
      .IC_WAYS(IC_WAYS),
      .WAY_W  (WAY_W)
  ) u_victim_f1 (
      .gm_icache_vc_valid_row(gm_icache_valid_row_f1),
      .gm_icache_vc_nru_row(gm_icache_nru_row_f1),
      .gm_icache_vc_held(gm_icache_held_f1),
      .gm_icache_vc_victim(gm_icache_victim_f1),
      .gm_icache_vc_victim_ok(gm_icache_victim_ok_f1)
  );

  gm_icache_victim #(
      .IC_WAYS(IC_WAYS),
      .WAY_W  (WAY_W)
  ) u_victim_pf (
      .gm_icache_vc_valid_row(gm_icache_valid_row_pf),
      .gm_icache_vc_nru_row(gm_icache_nru_row_pf),
      .gm_icache_vc_held(gm_icache_held_pf),
      .gm_icache_vc_victim(gm_icache_victim_pf),
      .gm_icache_vc_victim_ok(gm_icache_victim_ok_pf)
  );

  // f1 decisions
  wire gm_icache_out_free;
  wire gm_icache_ok_f1;
  wire gm_icache_live_f1;
  wire gm_icache_lookup_f1;
  wire gm_icache_hit_f1;
  wire gm_icache_deliver_hit;
  wire gm_icache_deliver_fill;
  wire gm_icache_deliver_fault;
  wire gm_icache_deliver;
  wire gm_icache_alloc_f1;
  wire gm_icache_alloc_pf;
  wire gm_icache_wait_done;

  assign gm_icache_out_free = !gm_icache_out_valid_q || gm_align_ready_f1;
  // a stale block is dropped on entry and the epoch moves only with a redirect, which clears the
  // stage, so the redirect is kept off the allocation and data enables
  assign gm_icache_ok_f1 = gm_icache_valid_f1_q;
  assign gm_icache_live_f1 = gm_icache_ok_f1 && !gm_iag_rdr_valid;
  assign gm_icache_lookup_f1 = gm_icache_ok_f1 && (gm_icache_state_f1_q == ST_LOOKUP);
  assign gm_icache_hit_f1 = gm_icache_enabled && (|gm_icache_way_hit_f1);
  assign gm_icache_wait_done = gm_icache_mshr_done[gm_icache_mshr_f1_q] &&
                               !gm_icache_mshr_poison[gm_icache_mshr_f1_q];

  assign gm_icache_deliver_hit = gm_icache_lookup_f1 && gm_icache_hit_f1 && gm_icache_out_free;
  assign gm_icache_deliver_fill = gm_icache_ok_f1 && (gm_icache_state_f1_q == ST_WAIT) &&
                                  gm_icache_wait_done && gm_icache_out_free;
  assign gm_icache_deliver_fault = gm_icache_ok_f1 && (gm_icache_state_f1_q == ST_FAULT) &&
                                   gm_icache_out_free;
  assign gm_icache_deliver = gm_icache_deliver_hit || gm_icache_deliver_fill ||
                             gm_icache_deliver_fault;

  // a line gets at most one MSHR, so a miss that cannot join a filling MSHR for its line
  // (cache disabled, or an uncached read in flight) re-reads until that MSHR retires
  assign gm_icache_alloc_f1 = gm_icache_lookup_f1 && !gm_icache_hit_f1 && gm_icache_free_any &&
      !gm_icache_inflight_f1 && (!gm_icache_enabled || gm_icache_victim_ok_f1);
  assign gm_icache_alloc_pf = gm_icache_pf_valid && gm_icache_enabled &&
                              !gm_icache_alloc_f1 && !(|gm_icache_pf_way_hit) &&
                              !gm_icache_pf_inflight && gm_icache_free_two &&
                              gm_icache_victim_ok_pf;
  assign gm_icache_alloc = gm_icache_alloc_f1 || gm_icache_alloc_pf;

  // every cacheable allocation is a trigger of the temporal prefetcher
  assign gm_icache_tpf_trig_valid = gm_icache_alloc && gm_icache_alloc_install;
  assign gm_icache_tpf_trig_line = gm_icache_alloc_pline;

  assign gm_icache_leave_f1 = gm_icache_deliver || !gm_icache_live_f1;

  // the candidate is chosen from registered state, so only the flags wait for the decision
  assign gm_icache_cand_f1 = gm_icache_valid_f1_q && (gm_icache_state_f1_q == ST_LOOKUP);
  assign gm_icache_alloc_load = gm_icache_cand_f1 || gm_icache_pf_valid_q;

  always @(*) begin
    if (gm_icache_cand_f1) begin
      gm_icache_alloc_pline = gm_icache_pline_f1_q;
      gm_icache_alloc_crit = gm_icache_pc_f1_q[5];
      gm_icache_alloc_set = gm_icache_set_f1;
      gm_icache_alloc_way = gm_icache_victim_f1;
      gm_icache_alloc_install = gm_icache_enabled;
    end else begin
      gm_icache_alloc_pline = gm_icache_pf_pline;
      gm_icache_alloc_crit = gm_icache_pf_crit_q;
      gm_icache_alloc_set = gm_icache_pf_set;
      gm_icache_alloc_way = gm_icache_victim_pf;
      gm_icache_alloc_install = 1'b1;
    end
  end

  genvar mi;
  generate
    for (mi = 0; mi < MSHRS; mi = mi + 1) begin : g_waiter
      assign gm_icache_waiter[mi] = (gm_icache_live_f1 && (gm_icache_state_f1_q == ST_WAIT) &&
                                     (gm_icache_mshr_f1_q == mi) && !gm_icache_deliver_fill) ||
                                    (gm_icache_lookup_f1 && !gm_icache_hit_f1 && gm_icache_enabled &&
                                     gm_icache_join_f1 && (gm_icache_join_idx_f1 == mi));
    end
  endgenerate

  // f1 state
  // the stage loads whenever it is free, which keeps the request inputs off the payload enables
  assign gm_icache_free_f1 = !gm_icache_valid_f1_q || gm_icache_leave_f1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_icache_valid_f1_q <= 1'b0;
      gm_icache_state_f1_q <= ST_LOOKUP;
      gm_icache_pc_f1_q <= {GM_VA_W{1'b0}};
      gm_icache_idx_f1_q <= {FTQ_IDX_W{1'b0}};
      gm_icache_off_f1_q <= {GM_HW_OFF_W{1'b0}};
      gm_icache_epoch_f1_q <= {GM_EPOCH_W{1'b0}};
      gm_icache_exc_f1_q <= GM_EXC_NONE;
      gm_icache_pline_f1_q <= {PLINE_W{1'b0}};
      gm_icache_mshr_f1_q <= {GM_AXI_ID_W{1'b0}};
    end else if (gm_icache_free_f1) begin
      gm_icache_valid_f1_q <= gm_icache_fire_f0 && (gm_ftq_fetch_epoch_f0 == gm_iag_epoch);
      gm_icache_state_f1_q <= (gm_icache_exc_f0 != GM_EXC_NONE) ? ST_FAULT : ST_LOOKUP;
      gm_icache_pc_f1_q <= gm_ftq_fetch_pc_f0;
      gm_icache_idx_f1_q <= gm_ftq_fetch_idx_f0;
      gm_icache_off_f1_q <= gm_ftq_fetch_offset_f0;
      gm_icache_epoch_f1_q <= gm_ftq_fetch_epoch_f0;
      gm_icache_exc_f1_q <= gm_icache_exc_f0;
      gm_icache_pline_f1_q <= {gm_itlb_ppn_f0, gm_ftq_fetch_pc_f0[11:6]};
    end else begin
      case (gm_icache_state_f1_q)
        ST_LOOKUP: begin
          if (gm_icache_alloc_f1) begin
            gm_icache_state_f1_q <= ST_WAIT;
            gm_icache_mshr_f1_q  <= gm_icache_free_idx;
          end else if (!gm_icache_hit_f1 && gm_icache_enabled && gm_icache_join_f1) begin
            gm_icache_state_f1_q <= gm_icache_mshr_poison[gm_icache_join_idx_f1] ?
                                    ST_POISON : ST_WAIT;
            gm_icache_mshr_f1_q <= gm_icache_join_idx_f1;
          end else begin
            gm_icache_state_f1_q <= ST_REREAD;
          end
        end
        ST_REREAD: begin
          if (gm_icache_reread_f1) begin
            gm_icache_state_f1_q <= ST_LOOKUP;
          end
        end
        ST_WAIT: begin
          if (gm_icache_mshr_poison[gm_icache_mshr_f1_q]) begin
            gm_icache_state_f1_q <= ST_POISON;
          end
        end
        ST_POISON: begin
          if (!gm_icache_mshr_valid[gm_icache_mshr_f1_q]) begin
            gm_icache_state_f1_q <= ST_REREAD;
          end
        end
        default: begin
          gm_icache_state_f1_q <= gm_icache_state_f1_q;
        end
      endcase
    end
  end

  // line source and rotation into the window
  wire [LINE_W-1:0] gm_icache_line_f1;
  reg [LINE_W-1:0] gm_icache_rot_f1;
  integer k;

  assign gm_icache_line_f1 = (gm_icache_state_f1_q == ST_WAIT) ?
                             gm_icache_mshr_fill[gm_icache_mshr_f1_q*LINE_W+:LINE_W] :
                             gm_icache_hit_line_f1;

  always @(*) begin
    gm_icache_rot_f1 = gm_icache_line_f1;
    for (k = 0; k < 5; k = k + 1) begin
      if (gm_icache_pc_f1_q[k+1]) begin
        gm_icache_rot_f1 = (gm_icache_rot_f1 >> (16 << k)) |
                           (gm_icache_rot_f1 << (LINE_W - (16 << k)));
      end
    end
  end

  // output register
  wire [GM_EXC_W-1:0] gm_icache_deliver_exc;

  assign gm_icache_deliver_exc = gm_icache_deliver_fault ? gm_icache_exc_f1_q :
                                 (gm_icache_deliver_fill && gm_icache_mshr_err[gm_icache_mshr_f1_q]) ?
                                 GM_EXC_ACCESS : GM_EXC_NONE;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_icache_out_valid_q <= 1'b0;
      gm_icache_out_pc_q <= {GM_VA_W{1'b0}};
      gm_icache_out_idx_q <= {FTQ_IDX_W{1'b0}};
      gm_icache_out_off_q <= {GM_HW_OFF_W{1'b0}};
      gm_icache_out_epoch_q <= {GM_EPOCH_W{1'b0}};
      gm_icache_out_exc_q <= GM_EXC_NONE;
    end else if (gm_iag_rdr_valid) begin
      gm_icache_out_valid_q <= 1'b0;
    end else if (gm_icache_deliver) begin
      gm_icache_out_valid_q <= 1'b1;
      gm_icache_out_pc_q <= gm_icache_pc_f1_q;
      gm_icache_out_idx_q <= gm_icache_idx_f1_q;
      gm_icache_out_off_q <= gm_icache_off_f1_q;
      gm_icache_out_epoch_q <= gm_icache_epoch_f1_q;
      gm_icache_out_exc_q <= gm_icache_deliver_exc;
    end else if (gm_align_ready_f1) begin
      gm_icache_out_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (gm_icache_deliver) begin
      gm_icache_out_data_q <= gm_icache_rot_f1[HALF_W-1:0];
    end
  end

  assign gm_icache_valid_f1 = gm_icache_out_valid_q;
  assign gm_icache_data_f1 = gm_icache_out_data_q;
  assign gm_icache_pc_f1 = gm_icache_out_pc_q;
  assign gm_icache_ftq_idx_f1 = gm_icache_out_idx_q;
  assign gm_icache_offset_f1 = gm_icache_out_off_q;
  assign gm_icache_epoch_f1 = gm_icache_out_epoch_q;
  assign gm_icache_exc_f1 = gm_icache_out_exc_q;

  // prefetch stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_icache_pf_valid_q <= 1'b0;
      gm_icache_pf_vline_q <= 6'd0;
      gm_icache_pf_set_q   <= 8'd0;
      gm_icache_pf_crit_q  <= 1'b0;
    end else begin
      gm_icache_pf_valid_q <= gm_icache_pf_probe;
      if (gm_icache_pf_probe) begin
        gm_icache_pf_vline_q <= gm_ftq_pf_pc[11:6];
        gm_icache_pf_set_q   <= gm_ftq_pf_pc[13:6];
        gm_icache_pf_crit_q  <= gm_ftq_pf_pc[5];
      end
    end
  end

  // tag write and victim clear one cycle after allocation
  // a hit on the victim in that cycle still reads the old line, because no fill data can arrive
  // before the clear
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_icache_tag_wr_q <= 1'b0;
      gm_icache_tag_wr_set_q <= 8'd0;
      gm_icache_tag_wr_way_q <= {WAY_W{1'b0}};
      gm_icache_tag_wr_tag_q <= {TAG_W{1'b0}};
    end else begin
      gm_icache_tag_wr_q <= gm_icache_alloc && gm_icache_alloc_install;
      gm_icache_tag_wr_set_q <= gm_icache_alloc_set;
      gm_icache_tag_wr_way_q <= gm_icache_alloc_way;
      gm_icache_tag_wr_tag_q <= gm_icache_alloc_pline[PLINE_W-1:6];
    end
  end

  // valid and not-recently-used bits
  wire gm_icache_nru_touch;
  wire [IC_WAYS-1:0] gm_icache_nru_way;

  assign gm_icache_nru_touch = gm_icache_deliver_hit || (gm_icache_alloc_f1 && gm_icache_enabled);
  assign gm_icache_nru_way = gm_icache_hit_f1 ? gm_icache_way_hit_f1 :
                             ({{(IC_WAYS - 1) {1'b0}}, 1'b1} << gm_icache_victim_f1);

  gm_icache_lines #(
      .IC_WAYS(IC_WAYS),
      .WAY_W  (WAY_W)
  ) u_lines (
      .clk(clk),
      .rst_n(rst_n),
      .gm_cfg_fencei(gm_cfg_fencei),
      .gm_icache_tag_wr_q(gm_icache_tag_wr_q),
      .gm_icache_tag_wr_set_q(gm_icache_tag_wr_set_q),
      .gm_icache_tag_wr_way_q(gm_icache_tag_wr_way_q),
      .gm_icache_fill_install(gm_icache_fill_install),
      .gm_icache_fill_install_set(gm_icache_fill_install_set),
      .gm_icache_fill_install_way(gm_icache_fill_install_way),
      .gm_icache_free_f1(gm_icache_free_f1),
      .gm_icache_set_f0(gm_ftq_fetch_pc_f0[13:6]),
      .gm_icache_set_f1(gm_icache_set_f1),
      .gm_icache_pf_set(gm_icache_pf_set),
      .gm_icache_nru_touch(gm_icache_nru_touch),
      .gm_icache_nru_way(gm_icache_nru_way),
      .gm_icache_valid_row_f1(gm_icache_valid_row_f1),
      .gm_icache_nru_row_f1(gm_icache_nru_row_f1),
      .gm_icache_valid_row_pf(gm_icache_valid_row_pf),
      .gm_icache_nru_row_pf(gm_icache_nru_row_pf)
  );

  wire gm_icache_unused_ok;

  assign gm_icache_unused_ok = &{1'b0, gm_iag_rdr_kind, gm_ftq_pf_pc[GM_VA_W-1:14],
                                 gm_ftq_pf_pc[0], gm_icache_pc_f1_q[0], gm_icache_tag_q,
                                 gm_ftq_fetch_pc_f0[0], gm_icache_rot_f1[LINE_W-1:HALF_W]};

endmodule
