module gm_align (
    clk,
    rst_n,
    gm_icache_valid_f1,
    gm_icache_data_f1,
    gm_icache_pc_f1,
    gm_icache_ftq_idx_f1,
    gm_icache_offset_f1,
    gm_icache_epoch_f1,
    gm_icache_exc_f1,
    gm_align_ready_f1,
    gm_align_ftq_rd_idx,
    gm_ftq_al_rec,
    gm_ftq_al_straddle_valid,
    gm_ftq_al_straddle_hw,
    gm_ftq_al_settled,
    gm_iag_rdr_valid,
    gm_iag_rdr_kind,
    gm_iag_rdr_ftq_idx,
    gm_iag_epoch,
    gm_iag_rdr_check,
    gm_iag_bad_pc,
    gm_cfg_policy,
    gm_cfg_mode,
    gm_align_mf_valid,
    gm_align_mf_ftq_idx,
    gm_align_mf_offset,
    gm_align_mf_dinfo,
    gm_align_mf_target0,
    gm_align_mf_target1,
    gm_align_pd_valid,
    gm_align_pd_idx,
    gm_align_pd_dinfo,
    gm_align_pd_target0,
    gm_align_pd_target1,
    gm_align_pd_straddle_valid,
    gm_align_pd_straddle_hw,
    gm_ifu_dec_valid,
    gm_ifu_dec_ready,
    gm_ifu_dec_pc,
    gm_ifu_dec_instr,
    gm_ifu_dec_rvc,
    gm_ifu_dec_ftq_idx,
    gm_ifu_dec_offset,
    gm_ifu_dec_slot_valid,
    gm_ifu_dec_slot,
    gm_ifu_dec_pred_taken,
    gm_ifu_dec_pred_target,
    gm_ifu_dec_exc,
    gm_ifu_dec_exc_cause,
    gm_ifu_dec_exc_tval
);

  `include "gm_defs.vh"

  parameter integer FTQ_ENTRIES = 32;
  parameter integer FTQ_IDX_W = 5;

  input clk;
  input rst_n;
  input gm_icache_valid_f1;
  input [255:0] gm_icache_data_f1;
  input [GM_VA_W-1:0] gm_icache_pc_f1;
  input [FTQ_IDX_W-1:0] gm_icache_ftq_idx_f1;
  input [GM_HW_OFF_W-1:0] gm_icache_offset_f1;
  input [GM_EPOCH_W-1:0] gm_icache_epoch_f1;
  input [GM_EXC_W-1:0] gm_icache_exc_f1;
  output gm_align_ready_f1;
  output [FTQ_IDX_W-1:0] gm_align_ftq_rd_idx;
  input [GM_FR_W-1:0] gm_ftq_al_rec;
  input gm_ftq_al_straddle_valid;
  input [15:0] gm_ftq_al_straddle_hw;
  input gm_ftq_al_settled;
  input gm_iag_rdr_valid;
  input [GM_RDR_W-1:0] gm_iag_rdr_kind;
  input [FTQ_IDX_W-1:0] gm_iag_rdr_ftq_idx;
  input [GM_EPOCH_W-1:0] gm_iag_epoch;
  input gm_iag_rdr_check;
  input [GM_XLEN-1:0] gm_iag_bad_pc;
  input gm_cfg_policy;
  input [GM_MODE_W-1:0] gm_cfg_mode;
  output gm_align_mf_valid;
  output [FTQ_IDX_W-1:0] gm_align_mf_ftq_idx;
  output [GM_HW_OFF_W-1:0] gm_align_mf_offset;
  output [GM_DINFO_W-1:0] gm_align_mf_dinfo;
  output [GM_VA_W-1:0] gm_align_mf_target0;
  output [GM_VA_W-1:0] gm_align_mf_target1;
  output gm_align_pd_valid;
  output [FTQ_IDX_W-1:0] gm_align_pd_idx;
  output [GM_DINFO_W-1:0] gm_align_pd_dinfo;
  output [GM_VA_W-1:0] gm_align_pd_target0;
  output [GM_VA_W-1:0] gm_align_pd_target1;
  output gm_align_pd_straddle_valid;
  output [15:0] gm_align_pd_straddle_hw;
  output [7:0] gm_ifu_dec_valid;
  input gm_ifu_dec_ready;
  output [8*GM_XLEN-1:0] gm_ifu_dec_pc;
  output [8*32-1:0] gm_ifu_dec_instr;
  output [7:0] gm_ifu_dec_rvc;
  output [8*FTQ_IDX_W-1:0] gm_ifu_dec_ftq_idx;
  output [8*GM_HW_OFF_W-1:0] gm_ifu_dec_offset;
  output [7:0] gm_ifu_dec_slot_valid;
  output [7:0] gm_ifu_dec_slot;
  output [7:0] gm_ifu_dec_pred_taken;
  output [8*GM_XLEN-1:0] gm_ifu_dec_pred_target;
  output [7:0] gm_ifu_dec_exc;
  output [3:0] gm_ifu_dec_exc_cause;
  output [GM_XLEN-1:0] gm_ifu_dec_exc_tval;

  // predecoded packet
  localparam integer F_DATA = 0;
  localparam integer F_PC = F_DATA + 256;
  localparam integer F_IDX = F_PC + GM_VA_W;
  localparam integer F_OFF = F_IDX + FTQ_IDX_W;
  localparam integer F_EXC = F_OFF + GM_HW_OFF_W;
  localparam integer F_RVC = F_EXC + GM_EXC_W;
  localparam integer F_ST0 = F_RVC + GM_BLK_HW;
  localparam integer F_ST1 = F_ST0 + GM_BLK_HW;
  localparam integer F_CTV = F_ST1 + GM_BLK_HW;
  localparam integer F_CTT = F_CTV + GM_BLK_HW;
  localparam integer F_AVAIL = F_CTT + GM_BLK_HW * GM_TYPE_W;
  localparam integer F_W = F_AVAIL + GM_BLK_HW;

  reg [F_W-1:0] gm_align_fifo_q[0:1];
  reg gm_align_wr_q;
  reg gm_align_rd_q;
  reg [1:0] gm_align_cnt_q;
  reg gm_align_halt_q;

  reg gm_align_hd_latched_q;
  reg gm_align_hd_sin_q;
  reg [15:0] gm_align_hd_fhw_q;
  reg gm_align_hd_wait_q;
  reg gm_align_hd_post_q;

  reg gm_align_guard_valid_q;
  reg [FTQ_IDX_W-1:0] gm_align_guard_idx_q;

  reg gm_align_cy_valid_q;
  reg [GM_VA_W-1:0] gm_align_cy_pc_q;
  reg [15:0] gm_align_cy_hw_q;

  reg gm_align_mf_valid_q;
  reg [FTQ_IDX_W-1:0] gm_align_mf_idx_q;
  reg [GM_HW_OFF_W-1:0] gm_align_mf_offset_q;
  reg [GM_DINFO_W-1:0] gm_align_mf_dinfo_q;
  reg [GM_VA_W-1:0] gm_align_mf_target0_q;
  reg [GM_VA_W-1:0] gm_align_mf_target1_q;

  reg gm_align_pd_valid_q;
  reg [FTQ_IDX_W-1:0] gm_align_pd_idx_q;
  reg [GM_DINFO_W-1:0] gm_align_pd_dinfo_q;
  reg [GM_VA_W-1:0] gm_align_pd_target0_q;
  reg [GM_VA_W-1:0] gm_align_pd_target1_q;
  reg gm_align_pd_sv_q;
  reg [15:0] gm_align_pd_shw_q;

  // predecode at the cache output
  wire [GM_BLK_HW-1:0] gm_align_in_rvc;
  wire [GM_BLK_HW-1:0] gm_align_in_st0;
  wire [GM_BLK_HW-1:0] gm_align_in_st1;
  wire [GM_BLK_HW-1:0] gm_align_in_ctv;
  wire [GM_BLK_HW*GM_TYPE_W-1:0] gm_align_in_ctt;
  wire [GM_BLK_HW-1:0] gm_align_in_avail;

  gm_align_predecode u_predecode (
      .gm_align_data  (gm_icache_data_f1),
      .gm_align_pc_low(gm_icache_pc_f1[5:1]),
      .gm_align_rvc   (gm_align_in_rvc),
      .gm_align_start0(gm_align_in_st0),
      .gm_align_start1(gm_align_in_st1),
      .gm_align_ctv   (gm_align_in_ctv),
      .gm_align_ctt   (gm_align_in_ctt),
      .gm_align_avail (gm_align_in_avail)
  );

  // accept from the cache
  // packets of an old epoch, of a redirect cycle or after a fault are taken and dropped, so the
  // cache never waits on them
  wire gm_align_ready = rst_n & (gm_align_cnt_q != 2'd2);
  wire gm_align_keep = gm_icache_valid_f1 & gm_align_ready & !gm_iag_rdr_valid &
      (gm_icache_epoch_f1 == gm_iag_epoch) & !gm_align_halt_q;
  wire [F_W-1:0] gm_align_in_packet = {
    gm_align_in_avail,
    gm_align_in_ctt,
    gm_align_in_ctv,
    gm_align_in_st1,
    gm_align_in_st0,
    gm_align_in_rvc,
    gm_icache_exc_f1,
    gm_icache_offset_f1,
    gm_icache_ftq_idx_f1,
    gm_icache_pc_f1,
    gm_icache_data_f1
  };

  assign gm_align_ready_f1 = gm_align_ready;

  // head of the check stage
  wire [F_W-1:0] gm_align_head = gm_align_fifo_q[gm_align_rd_q];
  wire gm_align_hv = gm_align_cnt_q != 2'd0;
  wire [255:0] gm_align_h_data = gm_align_head[F_DATA+:256];
  wire [GM_VA_W-1:0] gm_align_h_pc = gm_align_head[F_PC+:GM_VA_W];
  wire [FTQ_IDX_W-1:0] gm_align_h_idx = gm_align_head[F_IDX+:FTQ_IDX_W];
  wire [GM_HW_OFF_W-1:0] gm_align_h_off = gm_align_head[F_OFF+:GM_HW_OFF_W];
  wire [GM_EXC_W-1:0] gm_align_h_exc = gm_align_head[F_EXC+:GM_EXC_W];
  wire gm_align_h_fault = gm_align_h_exc != GM_EXC_NONE;

  assign gm_align_ftq_rd_idx = gm_align_hv ? gm_align_h_idx : {FTQ_IDX_W{1'b0}};

  wire [GM_DINFO_W-1:0] gm_align_p_dinfo = gm_ftq_al_rec[GM_FR_DINFO_LSB+:GM_DINFO_W];
  wire [GM_EXIT_W-1:0] gm_align_p_exit = gm_ftq_al_rec[GM_FR_EXIT_LSB+:GM_EXIT_W];
  wire [GM_VA_W-1:0] gm_align_p_next = gm_ftq_al_rec[GM_FR_NEXT_LSB+:GM_VA_W];
  wire gm_align_p_fault = gm_ftq_al_rec[GM_FR_FAULT_BIT];

  // carried first half
  // the straddle state is taken once and held with the block, because the entry's copy can be
  // rewritten by a redirect while the block waits
  wire gm_align_cy_match = gm_align_cy_valid_q & (gm_align_cy_pc_q == gm_align_h_pc);
  wire gm_align_sin = gm_align_hd_latched_q ? gm_align_hd_sin_q :
      (gm_align_cy_match | gm_ftq_al_straddle_valid);
  wire [15:0] gm_align_fhw = gm_align_hd_latched_q ? gm_align_hd_fhw_q :
      gm_align_cy_match ? gm_align_cy_hw_q : gm_ftq_al_straddle_hw;

  // predecode check
  wire [GM_BLK_HW-1:0] gm_align_endv;
  wire [GM_BLK_HW-1:0] gm_align_e32;
  wire [GM_DINFO_W-1:0] gm_align_dinfo;
  wire gm_align_so;
  wire [15:0] gm_align_so_hw;
  wire [GM_HW_OFF_W-1:0] gm_align_lim_end;
  wire gm_align_match;
  wire [GM_VA_W-1:0] gm_align_target0;
  wire [GM_VA_W-1:0] gm_align_target1;

  gm_align_check u_check (
      .gm_align_data   (gm_align_h_data),
      .gm_align_pc     (gm_align_h_pc),
      .gm_align_rvc    (gm_align_head[F_RVC+:GM_BLK_HW]),
      .gm_align_start0 (gm_align_head[F_ST0+:GM_BLK_HW]),
      .gm_align_start1 (gm_align_head[F_ST1+:GM_BLK_HW]),
      .gm_align_ctv    (gm_align_head[F_CTV+:GM_BLK_HW]),
      .gm_align_ctt    (gm_align_head[F_CTT+:GM_BLK_HW*GM_TYPE_W]),
      .gm_align_avail  (gm_align_head[F_AVAIL+:GM_BLK_HW]),
      .gm_align_sin    (gm_align_sin),
      .gm_align_fhw    (gm_align_fhw),
      .gm_align_policy (gm_cfg_policy),
      .gm_align_pdinfo (gm_align_p_dinfo),
      .gm_align_pexit  (gm_align_p_exit),
      .gm_align_endv   (gm_align_endv),
      .gm_align_e32    (gm_align_e32),
      .gm_align_dinfo  (gm_align_dinfo),
      .gm_align_so     (gm_align_so),
      .gm_align_so_hw  (gm_align_so_hw),
      .gm_align_lim_end(gm_align_lim_end),
      .gm_align_match  (gm_align_match),
      .gm_align_target0(gm_align_target0),
      .gm_align_target1(gm_align_target1)
  );

  // exit and delivered range
  wire gm_align_s0v = gm_align_dinfo[GM_DI_SLOT0_LSB+GM_SLOT_VALID_BIT];
  wire gm_align_s1v = gm_align_dinfo[GM_DI_SLOT1_LSB+GM_SLOT_VALID_BIT];
  wire [GM_HW_OFF_W-1:0] gm_align_s0off = gm_align_dinfo[GM_DI_SLOT0_LSB+GM_SLOT_OFF_LSB+:GM_HW_OFF_W];
  wire [GM_HW_OFF_W-1:0] gm_align_s1off = gm_align_dinfo[GM_DI_SLOT1_LSB+GM_SLOT_OFF_LSB+:GM_HW_OFF_W];
  wire [GM_HW_OFF_W-1:0] gm_align_dend = gm_align_dinfo[GM_DI_END_LSB+:GM_HW_OFF_W];
  wire gm_align_exit0 = (gm_align_p_exit == GM_EXIT_SLOT0) & gm_align_s0v;
  wire gm_align_exit1 = (gm_align_p_exit == GM_EXIT_SLOT1) & gm_align_s1v;
  wire gm_align_exit_valid = gm_align_exit0 | gm_align_exit1;
  wire [GM_HW_OFF_W-1:0] gm_align_exit_off = gm_align_exit0 ? gm_align_s0off : gm_align_s1off;
  wire [GM_HW_OFF_W-1:0] gm_align_last = gm_align_exit0 ? gm_align_s0off : gm_align_dend;

  // a block corrected by a misfetch is delivered to its corrected exit, so when the restart sends
  // the same entry again before the next one, none of it is delivered
  wire gm_align_guard_hit = gm_align_guard_valid_q & (gm_align_h_idx == gm_align_guard_idx_q) &
      !gm_align_h_fault;

  reg [GM_BLK_HW-1:0] gm_align_mask;
  reg [GM_BLK_HW-1:0] gm_align_fault_mask;
  reg [4:0] gm_align_count;
  integer e;
  always @(*) begin
    gm_align_count = 5'd0;
    for (e = 0; e < GM_BLK_HW; e = e + 1) begin
      gm_align_mask[e] = gm_align_endv[e] & !gm_align_guard_hit &
          (e[GM_HW_OFF_W-1:0] >= gm_align_h_off) &
          (e[GM_HW_OFF_W-1:0] <= gm_align_last);
      gm_align_fault_mask[e] = e[GM_HW_OFF_W-1:0] == gm_align_h_off;
      gm_align_count = gm_align_count + {4'd0, gm_align_mask[e]};
    end
  end

  `include "gm_va_func.vh"

  // 32-bit instruction ends of each delivered block
  // A refetch names the last halfword of an instruction and a faulting fetch brings no bytes, so
  // the fault address of a 32-bit instruction comes from the ends kept at delivery.
  localparam integer WIDE_W = GM_BLK_HW - 1;

  reg [FTQ_ENTRIES*WIDE_W-1:0] gm_align_wide_q;
  wire [WIDE_W-1:0] gm_align_h_wide = gm_align_wide_q[gm_align_h_idx*WIDE_W+:WIDE_W];

  // corrected exit to an address that does not fit in 56 bits
  // The full target of such a mispredict or serializing restart is kept only in gm_iag_bad_pc, so
  // a refetch that delivers the corrected exit again takes it from there. Prediction stops at the
  // faulting target, so the entry index is not reused before the next redirect clears the mark.
  // The squash comes in the arbitration cycle r, gm_iag_rdr_check with the repair in r+1, and
  // gm_iag_bad_pc holds the target from r+2.
  reg gm_align_raw_arm_q;
  reg gm_align_raw_pend_q;
  reg gm_align_raw_valid_q;
  reg [FTQ_IDX_W-1:0] gm_align_raw_idx_q;
  wire gm_align_raw_fits = gm_iag_bad_pc == extend(gm_iag_bad_pc[GM_VA_W-1:0], gm_cfg_mode);
  wire gm_align_next_raw = gm_align_raw_valid_q & (gm_align_h_idx == gm_align_raw_idx_q) &
      !gm_align_h_fault;
  wire gm_align_raw_clear = gm_iag_rdr_valid & (gm_iag_rdr_kind != GM_RDR_REFETCH);

  // a taken direct exit whose target wrapped around an end of Bare's space, as final selection
  // and the repair find it from the block address and the target
  wire [GM_TYPE_W-1:0] gm_align_s1type =
      gm_align_dinfo[GM_DI_SLOT1_LSB+GM_SLOT_TYPE_LSB+:GM_TYPE_W];
  wire gm_align_exit_direct = gm_align_exit0 | (gm_align_exit1 &
      ((gm_align_s1type == GM_TYPE_COND) | (gm_align_s1type == GM_TYPE_JUMP) |
       (gm_align_s1type == GM_TYPE_CALL)));
  wire gm_align_next_end = (gm_cfg_mode == GM_MODE_BARE) & gm_align_exit_direct &
      direct_wraps(gm_align_h_pc[GM_VA_W-1:21], gm_align_p_next[GM_VA_W-1:21]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_align_raw_arm_q   <= 1'b0;
      gm_align_raw_pend_q  <= 1'b0;
      gm_align_raw_valid_q <= 1'b0;
      gm_align_raw_idx_q   <= {FTQ_IDX_W{1'b0}};
    end else begin
      gm_align_raw_arm_q  <= gm_align_raw_clear;
      gm_align_raw_pend_q <= gm_align_raw_arm_q & gm_iag_rdr_check & !gm_align_raw_clear;
      if (gm_align_raw_clear) begin
        gm_align_raw_valid_q <= 1'b0;
        gm_align_raw_idx_q   <= gm_iag_rdr_ftq_idx;
      end else if (gm_align_raw_pend_q) begin
        gm_align_raw_valid_q <= !gm_align_raw_fits;
      end
    end
  end

  // fault lane
  wire gm_align_fault_join = gm_align_sin & (gm_align_h_off == {GM_HW_OFF_W{1'b0}});
  wire [GM_BLK_HW-1:0] gm_align_fault_e32 = gm_align_fault_mask &
      {gm_align_h_wide, gm_align_fault_join};
  wire gm_align_fault_wide = |gm_align_fault_e32[GM_BLK_HW-1:1];
  wire [GM_VA_W-1:0] gm_align_fault_addr = halfword_address(
      gm_align_h_pc, gm_align_h_off, gm_align_fault_wide
  );
  wire [GM_VA_W-1:0] gm_align_fault_at = gm_align_fault_join ? gm_align_h_pc : gm_align_fault_addr;
  wire [GM_XLEN-1:0] gm_align_tval = (gm_align_p_fault | gm_align_next_raw) ? gm_iag_bad_pc :
      {{(GM_XLEN - GM_VA_W) {1'b0}}, gm_align_fault_at};
  wire [3:0] gm_align_cause = (gm_align_h_exc == GM_EXC_PAGE) ? GM_CAUSE_PAGE : GM_CAUSE_ACCESS;
  // a joined first half keeps the address it was fetched at, and only tval is the full address
  wire gm_align_pc_raw = gm_align_p_fault && !gm_align_fault_join;

  // head actions
  wire gm_align_s3_ready;
  // the check waits for a settled record of its block
  // A guarded copy reads no record, and its entry may already be committed and released when a
  // cache miss delays it, so it does not wait.
  wire gm_align_act_ok = gm_align_hv & !gm_align_h_fault & !gm_align_hd_wait_q &
      (gm_ftq_al_settled | gm_align_guard_hit) &
      (gm_align_hd_post_q | gm_align_guard_hit | gm_align_match);
  wire gm_align_act_mf = gm_align_hv & !gm_align_h_fault & !gm_align_hd_wait_q &
      gm_ftq_al_settled & !gm_align_hd_post_q & !gm_align_guard_hit & !gm_align_match;
  wire gm_align_deliver = (gm_align_act_ok | (gm_align_hv & gm_align_h_fault)) &
      gm_align_s3_ready & !gm_iag_rdr_valid;
  wire gm_align_load = gm_align_deliver & (gm_align_h_fault | (gm_align_count != 5'd0));

  // kept with the predecode write-back
  integer n;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_align_wide_q <= {(FTQ_ENTRIES * WIDE_W) {1'b0}};
    end else begin
      for (n = 0; n < FTQ_ENTRIES; n = n + 1) begin
        if (gm_align_deliver && !gm_align_h_fault && !gm_align_guard_hit &&
            (gm_align_h_idx == n[FTQ_IDX_W-1:0])) begin
          gm_align_wide_q[n*WIDE_W+:WIDE_W] <= gm_align_e32[GM_BLK_HW-1:1] &
              gm_align_endv[GM_BLK_HW-1:1];
        end
      end
    end
  end

  // redirects
  wire gm_align_mf_keep = gm_iag_rdr_valid & (gm_iag_rdr_kind == GM_RDR_MISFETCH) &
      gm_align_hv & gm_align_hd_wait_q & (gm_iag_rdr_ftq_idx == gm_align_h_idx);
  wire gm_align_flush = gm_iag_rdr_valid & !gm_align_mf_keep;

  wire gm_align_mf_raise = gm_align_act_mf & !gm_iag_rdr_valid;

  // misfetch request
  // The request is registered and presented one cycle after the check, because the check and
  // its target adders leave no time after the FTQ read for an output in the same cycle. A
  // redirect in the presenting cycle suppresses it, as it flushes the waiting block.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_align_mf_valid_q   <= 1'b0;
      gm_align_mf_idx_q     <= {FTQ_IDX_W{1'b0}};
      gm_align_mf_offset_q  <= {GM_HW_OFF_W{1'b0}};
      gm_align_mf_dinfo_q   <= {GM_DINFO_W{1'b0}};
      gm_align_mf_target0_q <= {GM_VA_W{1'b0}};
      gm_align_mf_target1_q <= {GM_VA_W{1'b0}};
    end else begin
      gm_align_mf_valid_q <= gm_align_mf_raise;
      if (gm_align_mf_raise) begin
        gm_align_mf_idx_q     <= gm_align_h_idx;
        gm_align_mf_offset_q  <= gm_align_h_off;
        gm_align_mf_dinfo_q   <= gm_align_dinfo;
        gm_align_mf_target0_q <= gm_align_target0;
        gm_align_mf_target1_q <= gm_align_target1;
      end
    end
  end

  assign gm_align_mf_valid   = gm_align_mf_valid_q & !gm_iag_rdr_valid;
  assign gm_align_mf_ftq_idx = gm_align_mf_idx_q;
  assign gm_align_mf_offset  = gm_align_mf_offset_q;
  assign gm_align_mf_dinfo   = gm_align_mf_dinfo_q;
  assign gm_align_mf_target0 = gm_align_mf_target0_q;
  assign gm_align_mf_target1 = gm_align_mf_target1_q;

  // check stage queue
  always @(posedge clk) begin
    if (gm_align_keep) begin
      gm_align_fifo_q[gm_align_wr_q] <= gm_align_in_packet;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_align_wr_q   <= 1'b0;
      gm_align_rd_q   <= 1'b0;
      gm_align_cnt_q  <= 2'd0;
      gm_align_halt_q <= 1'b0;
    end else begin
      if (gm_align_flush) begin
        gm_align_wr_q  <= gm_align_rd_q;
        gm_align_cnt_q <= 2'd0;
      end else if (gm_align_mf_keep) begin
        gm_align_wr_q  <= !gm_align_rd_q;
        gm_align_cnt_q <= 2'd1;
      end else begin
        gm_align_wr_q  <= gm_align_wr_q ^ gm_align_keep;
        gm_align_rd_q  <= gm_align_rd_q ^ gm_align_deliver;
        gm_align_cnt_q <= gm_align_cnt_q + {1'b0, gm_align_keep} - {1'b0, gm_align_deliver};
      end
      if (gm_iag_rdr_valid) begin
        gm_align_halt_q <= 1'b0;
      end else if (gm_align_keep && gm_icache_exc_f1 != GM_EXC_NONE) begin
        gm_align_halt_q <= 1'b1;
      end
    end
  end

  // head state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_align_hd_latched_q <= 1'b0;
      gm_align_hd_sin_q <= 1'b0;
      gm_align_hd_fhw_q <= 16'd0;
      gm_align_hd_wait_q <= 1'b0;
      gm_align_hd_post_q <= 1'b0;
    end else if (gm_align_flush || gm_align_deliver) begin
      gm_align_hd_latched_q <= 1'b0;
      gm_align_hd_wait_q <= 1'b0;
      gm_align_hd_post_q <= 1'b0;
    end else if (gm_align_hv) begin
      gm_align_hd_latched_q <= 1'b1;
      gm_align_hd_sin_q <= gm_align_sin;
      gm_align_hd_fhw_q <= gm_align_fhw;
      if (gm_align_mf_keep) begin
        gm_align_hd_wait_q <= 1'b0;
        gm_align_hd_post_q <= 1'b1;
      end else if (gm_align_mf_raise) begin
        gm_align_hd_wait_q <= 1'b1;
      end
    end
  end

  // misfetch guard
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_align_guard_valid_q <= 1'b0;
      gm_align_guard_idx_q   <= {FTQ_IDX_W{1'b0}};
    end else if (gm_align_flush) begin
      gm_align_guard_valid_q <= 1'b0;
    end else if (gm_align_deliver) begin
      gm_align_guard_valid_q <= gm_align_hd_post_q | gm_align_guard_hit;
      gm_align_guard_idx_q   <= gm_align_h_idx;
    end
  end

  // straddle carry
  wire [GM_VA_W-1:0] gm_align_limit = gm_align_h_pc[5] ?
      {gm_align_h_pc[GM_VA_W-1:6] + 1'b1, 6'd0} : {gm_align_h_pc[GM_VA_W-1:6], 1'b1, gm_align_h_pc[4:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_align_cy_valid_q <= 1'b0;
      gm_align_cy_pc_q <= {GM_VA_W{1'b0}};
      gm_align_cy_hw_q <= 16'd0;
    end else if (gm_align_flush) begin
      gm_align_cy_valid_q <= 1'b0;
    end else if (gm_align_deliver && !gm_align_guard_hit) begin
      gm_align_cy_valid_q <= !gm_align_h_fault & gm_align_so & !gm_align_exit_valid &
          (gm_align_last == gm_align_lim_end);
      gm_align_cy_pc_q <= gm_align_limit;
      gm_align_cy_hw_q <= gm_align_so_hw;
    end
  end

  // predecode write-back
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_align_pd_valid_q <= 1'b0;
      gm_align_pd_idx_q <= {FTQ_IDX_W{1'b0}};
      gm_align_pd_dinfo_q <= {GM_DINFO_W{1'b0}};
      gm_align_pd_target0_q <= {GM_VA_W{1'b0}};
      gm_align_pd_target1_q <= {GM_VA_W{1'b0}};
      gm_align_pd_sv_q <= 1'b0;
      gm_align_pd_shw_q <= 16'd0;
    end else begin
      gm_align_pd_valid_q <= gm_align_deliver & !gm_align_h_fault & !gm_align_guard_hit;
      // the carried first half is written back for a fault lane too, so a refetch of a
      // straddling instruction whose second page faulted still joins it
      gm_align_pd_sv_q <= gm_align_deliver & !gm_align_guard_hit & gm_align_sin;
      if (gm_align_deliver) begin
        gm_align_pd_idx_q <= gm_align_h_idx;
        gm_align_pd_dinfo_q <= gm_align_dinfo;
        gm_align_pd_target0_q <= gm_align_target0;
        gm_align_pd_target1_q <= gm_align_target1;
        gm_align_pd_shw_q <= gm_align_fhw;
      end
    end
  end

  assign gm_align_pd_valid = gm_align_pd_valid_q;
  assign gm_align_pd_idx = gm_align_pd_idx_q;
  assign gm_align_pd_dinfo = gm_align_pd_dinfo_q;
  assign gm_align_pd_target0 = gm_align_pd_target0_q;
  assign gm_align_pd_target1 = gm_align_pd_target1_q;
  assign gm_align_pd_straddle_valid = gm_align_pd_sv_q;
  assign gm_align_pd_straddle_hw = gm_align_pd_shw_q;

  // instruction buffer and decode port
  gm_align_ibuf #(
      .FTQ_IDX_W(FTQ_IDX_W)
  ) u_ibuf (
      .clk(clk),
      .rst_n(rst_n),
      .gm_align_flush(gm_align_flush),
      .gm_align_load(gm_align_load),
      .gm_align_ready(gm_align_s3_ready),
      .gm_align_data(gm_align_h_data),
      .gm_align_fhw(gm_align_fhw),
      .gm_align_e32(gm_align_h_fault ? gm_align_fault_e32 : gm_align_e32),
      .gm_align_mask(gm_align_h_fault ? gm_align_fault_mask : gm_align_mask),
      .gm_align_count(gm_align_h_fault ? 5'd1 : gm_align_count),
      .gm_align_slot0_valid(gm_align_s0v & !gm_align_h_fault),
      .gm_align_slot0_off(gm_align_s0off),
      .gm_align_slot1_valid(gm_align_s1v & !gm_align_h_fault),
      .gm_align_slot1_off(gm_align_s1off),
      .gm_align_exit_valid(gm_align_exit_valid & !gm_align_h_fault),
      .gm_align_exit_off(gm_align_exit_off),
      .gm_align_start_pc(gm_align_h_pc),
      .gm_align_next_pc(gm_align_p_next),
      .gm_align_idx(gm_align_h_idx),
      .gm_align_exc(gm_align_h_fault),
      .gm_align_cause(gm_align_cause),
      .gm_align_tval(gm_align_tval),
      .gm_align_pc_raw(gm_align_pc_raw),
      .gm_align_tval_raw(gm_align_p_fault),
      .gm_align_next_raw(gm_align_next_raw),
      .gm_align_next_end(gm_align_next_end),
      .gm_cfg_mode(gm_cfg_mode),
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

  wire gm_align_unused = &{1'b0, gm_ftq_al_rec, FTQ_ENTRIES[0]};

endmodule
