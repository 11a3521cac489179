module gm_ftq (
    clk,
    rst_n,
    gm_iag_adv_p0,
    gm_iag_valid_p0,
    gm_iag_pc_p0,
    gm_iag_ftq_idx_p0,
    gm_iag_rdr_valid,
    gm_iag_rdr_kind,
    gm_iag_rdr_ftq_idx,
    gm_iag_rdr_slot,
    gm_iag_rdr_offset,
    gm_iag_rdr_cold,
    gm_iag_ftq_wr_p0,
    gm_iag_ftq_wr_idx_p0,
    gm_iag_ftq_rec_p0,
    gm_iag_alloc_idx,
    gm_iag_rdr_fetch_idx,
    gm_iag_rdr_fetch_offset,
    gm_iag_epoch,
    gm_iag_fast_valid,
    gm_iag_fast_pc,
    gm_iag_sq_valid,
    gm_iag_sq_kind,
    gm_iag_sq_ftq_idx,
    gm_ftq_room_p0,
    gm_ftq_head_idx,
    gm_iag_ftq_fix_wr,
    gm_iag_ftq_fix_idx,
    gm_iag_ftq_fix_exit,
    gm_iag_ftq_fix_next,
    gm_iag_ftq_pre_idx,
    gm_ftq_pre_slot0,
    gm_ftq_pre_slot1,
    gm_ftq_pre_ways,
    gm_ftq_pre_ftdi_valid,
    gm_ftq_pre_ftdi,
    gm_iag_ftq_rd_idx,
    gm_ftq_rd_rec,
    gm_ftq_rd_fix_dinfo,
    gm_ftq_rd_fix_target0,
    gm_ftq_rd_fix_target1,
    gm_ftq_rd_fix_dir_valid,
    gm_ftq_rd_res_taken,
    gm_ftq_rd_res_valid,
    gm_ftq_fetch_valid_f0,
    gm_ftq_fetch_pc_f0,
    gm_ftq_fetch_idx_f0,
    gm_ftq_fetch_offset_f0,
    gm_ftq_fetch_epoch_f0,
    gm_ftq_fetch_fault_f0,
    gm_icache_fetch_ready_f0,
    gm_ftq_pf_valid,
    gm_ftq_pf_pc,
    gm_icache_pf_ready,
    gm_align_ftq_rd_idx,
    gm_ftq_al_rec,
    gm_ftq_al_straddle_valid,
    gm_ftq_al_straddle_hw,
    gm_ftq_al_settled,
    gm_align_pd_valid,
    gm_align_pd_idx,
    gm_align_pd_dinfo,
    gm_align_pd_target0,
    gm_align_pd_target1,
    gm_align_pd_straddle_valid,
    gm_align_pd_straddle_hw,
    gm_ifu_res_valid,
    gm_ifu_res_ftq_idx,
    gm_ifu_res_offset,
    gm_ifu_res_slot,
    gm_ifu_res_kind,
    gm_ifu_res_taken,
    gm_ifu_res_target,
    gm_ftq_res_pc,
    gm_ifu_cmt_valid,
    gm_ifu_cmt_ftq_idx,
    gm_ifu_cmt_count,
    gm_cfg_ser_req,
    gm_cfg_ser_ftq_idx,
    gm_iag_ser_accept,
    gm_ftq_trn_valid,
    gm_ftq_trn_rec
);

  `include "gm_defs.vh"

  parameter integer FTQ_ENTRIES = 32;
  parameter integer FTQ_IDX_W = 5;

  input clk;
  input rst_n;
  input gm_iag_adv_p0;
  input gm_iag_valid_p0;
  input [GM_VA_W-1:0] gm_iag_pc_p0;
  input [FTQ_IDX_W-1:0] gm_iag_ftq_idx_p0;
  input gm_iag_rdr_valid;
  input [GM_RDR_W-1:0] gm_iag_rdr_kind;
  input [FTQ_IDX_W-1:0] gm_iag_rdr_ftq_idx;
  input gm_iag_rdr_slot;
  input [GM_HW_OFF_W-1:0] gm_iag_rdr_offset;
  input gm_iag_rdr_cold;
  input gm_iag_ftq_wr_p0;
  input [FTQ_IDX_W-1:0] gm_iag_ftq_wr_idx_p0;
  input [GM_FR_W-1:0] gm_iag_ftq_rec_p0;
  input [FTQ_IDX_W-1:0] gm_iag_alloc_idx;
  input [FTQ_IDX_W-1:0] gm_iag_rdr_fetch_idx;
  input [GM_HW_OFF_W-1:0] gm_iag_rdr_fetch_offset;
  input [GM_EPOCH_W-1:0] gm_iag_epoch;
  input gm_iag_fast_valid;
  input [GM_VA_W-1:0] gm_iag_fast_pc;
  input gm_iag_sq_valid;
  input [GM_RDR_W-1:0] gm_iag_sq_kind;
  input [FTQ_IDX_W-1:0] gm_iag_sq_ftq_idx;
  output gm_ftq_room_p0;
  output [FTQ_IDX_W-1:0] gm_ftq_head_idx;
  input gm_iag_ftq_fix_wr;
  input [FTQ_IDX_W-1:0] gm_iag_ftq_fix_idx;
  input [GM_EXIT_W-1:0] gm_iag_ftq_fix_exit;
  input [GM_VA_W-1:0] gm_iag_ftq_fix_next;
  input [FTQ_IDX_W-1:0] gm_iag_ftq_pre_idx;
  output [GM_SLOT_W-1:0] gm_ftq_pre_slot0;
  output [GM_SLOT_W-1:0] gm_ftq_pre_slot1;
  output [2:0] gm_ftq_pre_ways;
  output gm_ftq_pre_ftdi_valid;
  output [GM_DINFO_W-1:0] gm_ftq_pre_ftdi;
  input [FTQ_IDX_W-1:0] gm_iag_ftq_rd_idx;
  output [GM_FR_W-1:0] gm_ftq_rd_rec;
  output [GM_DINFO_W-1:0] gm_ftq_rd_fix_dinfo;
  output [GM_VA_W-1:0] gm_ftq_rd_fix_target0;
  output [GM_VA_W-1:0] gm_ftq_rd_fix_target1;
  output [1:0] gm_ftq_rd_fix_dir_valid;
  output [1:0] gm_ftq_rd_res_taken;
  output [1:0] gm_ftq_rd_res_valid;
  output gm_ftq_fetch_valid_f0;
  output [GM_VA_W-1:0] gm_ftq_fetch_pc_f0;
  output [FTQ_IDX_W-1:0] gm_ftq_fetch_idx_f0;
  output [GM_HW_OFF_W-1:0] gm_ftq_fetch_offset_f0;
  output [GM_EPOCH_W-1:0] gm_ftq_fetch_epoch_f0;
  output gm_ftq_fetch_fault_f0;
  input gm_icache_fetch_ready_f0;
  output gm_ftq_pf_valid;
  output [GM_VA_W-1:0] gm_ftq_pf_pc;
  input gm_icache_pf_ready;
  input [FTQ_IDX_W-1:0] gm_align_ftq_rd_idx;
  output [GM_FR_W-1:0] gm_ftq_al_rec;
  output gm_ftq_al_straddle_valid;
  output [15:0] gm_ftq_al_straddle_hw;
  output gm_ftq_al_settled;
  input gm_align_pd_valid;
  input [FTQ_IDX_W-1:0] gm_align_pd_idx;
  input [GM_DINFO_W-1:0] gm_align_pd_dinfo;
  input [GM_VA_W-1:0] gm_align_pd_target0;
  input [GM_VA_W-1:0] gm_align_pd_target1;
  input gm_align_pd_straddle_valid;
  input [15:0] gm_align_pd_straddle_hw;
  input [1:0] gm_ifu_res_valid;
  input [2*FTQ_IDX_W-1:0] gm_ifu_res_ftq_idx;
  input [2*GM_HW_OFF_W-1:0] gm_ifu_res_offset;
  input [1:0] gm_ifu_res_slot;
  input [2*GM_RES_W-1:0] gm_ifu_res_kind;
  input [1:0] gm_ifu_res_taken;
  input [2*GM_XLEN-1:0] gm_ifu_res_target;
  output [2*GM_VA_W-1:0] gm_ftq_res_pc;
  input [1:0] gm_ifu_cmt_valid;
  input [2*FTQ_IDX_W-1:0] gm_ifu_cmt_ftq_idx;
  input [9:0] gm_ifu_cmt_count;
  input gm_cfg_ser_req;
  input [FTQ_IDX_W-1:0] gm_cfg_ser_ftq_idx;
  input gm_iag_ser_accept;
  output [1:0] gm_ftq_trn_valid;
  output [2*GM_TR_W-1:0] gm_ftq_trn_rec;

  localparam integer FTQ_LINE_W = GM_VA_W - 6;
  localparam integer FTQ_PF_LINES = 4;
  localparam integer FTQ_DIST_W = FTQ_IDX_W + 1;
  localparam integer FTQ_ROOM_LIMIT = FTQ_ENTRIES - 2;
  localparam [FTQ_DIST_W-1:0] FTQ_ROOM_MAX = FTQ_ROOM_LIMIT[FTQ_DIST_W-1:0];

  // entry state buses
  wire [FTQ_ENTRIES-1:0] gm_ftq_ent_valid;
  wire [FTQ_ENTRIES-1:0] gm_ftq_ent_fetched;
  wire [FTQ_ENTRIES-1:0] gm_ftq_ent_pf;
  wire [FTQ_ENTRIES-1:0] gm_ftq_ent_free;
  wire [FTQ_ENTRIES-1:0] gm_ftq_ent_renew;
  wire [FTQ_ENTRIES*GM_FR_W-1:0] gm_ftq_ent_rec;
  wire [FTQ_ENTRIES*2-1:0] gm_ftq_ent_pred_taken;
  wire [FTQ_ENTRIES*GM_EXIT_W-1:0] gm_ftq_ent_pred_exit;
  wire [FTQ_ENTRIES*GM_VA_W-1:0] gm_ftq_ent_pred_next;
  wire [FTQ_ENTRIES-1:0] gm_ftq_ent_pdi_valid;
  wire [FTQ_ENTRIES*GM_DINFO_W-1:0] gm_ftq_ent_pdi;
  wire [FTQ_ENTRIES*GM_VA_W-1:0] gm_ftq_ent_pd_tgt0;
  wire [FTQ_ENTRIES*GM_VA_W-1:0] gm_ftq_ent_pd_tgt1;
  wire [FTQ_ENTRIES-1:0] gm_ftq_ent_st_valid;
  wire [FTQ_ENTRIES*16-1:0] gm_ftq_ent_st;
  wire [FTQ_ENTRIES*2-1:0] gm_ftq_ent_res_valid;
  wire [FTQ_ENTRIES*2-1:0] gm_ftq_ent_res_tk;
  wire [FTQ_ENTRIES*GM_VA_W-1:0] gm_ftq_ent_res_tgt0;
  wire [FTQ_ENTRIES*GM_VA_W-1:0] gm_ftq_ent_res_tgt1;

  // pointers
  reg [FTQ_IDX_W-1:0] gm_ftq_head_q;
  reg [FTQ_IDX_W-1:0] gm_ftq_fptr_q;
  reg [FTQ_DIST_W-1:0] gm_ftq_fdist_q;
  reg [GM_HW_OFF_W-1:0] gm_ftq_foff_q;
  reg [FTQ_IDX_W-1:0] gm_ftq_pptr_q;
  reg [FTQ_DIST_W-1:0] gm_ftq_pdist_q;
  reg [2:0] gm_ftq_pf_lines_q;
  reg gm_ftq_pf_last_valid_q;
  reg [FTQ_LINE_W-1:0] gm_ftq_pf_last_line_q;

  // flopped resolve and commit ports
  reg [1:0] gm_ftq_res_valid_q;
  reg [2*FTQ_IDX_W-1:0] gm_ftq_res_idx_q;
  reg [1:0] gm_ftq_res_slot_q;
  reg [1:0] gm_ftq_res_taken_q;
  reg [2*GM_VA_W-1:0] gm_ftq_res_target_q;
  reg [1:0] gm_ftq_cmt_valid_q;
  reg [2*FTQ_IDX_W-1:0] gm_ftq_cmt_idx_q;

  // training output and predecessor
  reg [1:0] gm_ftq_trn_valid_q;
  reg [2*GM_TR_W-1:0] gm_ftq_trn_rec_q;
  reg gm_ftq_prev_valid_q;
  reg [GM_VA_W-1:0] gm_ftq_prev_pc_q;
  reg [GM_EXIT_W-1:0] gm_ftq_prev_exit_q;
  reg [1:0] gm_ftq_prev_hit_q;
  reg [2:0] gm_ftq_prev_ways_q;
  reg [GM_BTB_META_W-1:0] gm_ftq_prev_btbm_q;
  reg [GM_DINFO_W-1:0] gm_ftq_prev_ftdi_q;
  reg gm_ftq_prev_ftdiv_q;

  wire gm_ftq_wr_fresh;
  wire gm_ftq_rdr_free;
  wire gm_ftq_ser_commit;
  wire [1:0] gm_ftq_commits;
  wire [FTQ_IDX_W-1:0] gm_ftq_head_next;
  wire [FTQ_IDX_W-1:0] gm_ftq_rdr_age;

  wire [FTQ_IDX_W-1:0] gm_ftq_used_raw;
  wire gm_ftq_full;
  wire [FTQ_DIST_W-1:0] gm_ftq_used;

  wire gm_ftq_f_in_range;
  wire gm_ftq_f_ent_valid;
  wire gm_ftq_f_ent_fetched;
  wire gm_ftq_src_entry_f0;
  wire gm_ftq_src_iag_f0;
  wire gm_ftq_fire_f0;
  wire [GM_FR_W-1:0] gm_ftq_f_rec;
  wire [FTQ_IDX_W-1:0] gm_ftq_fptr_next;
  wire [FTQ_DIST_W-1:0] gm_ftq_fdist_next;
  wire [FTQ_IDX_W-1:0] gm_ftq_rdr_fd_raw;
  wire gm_ftq_rdr_fd_wrap;

  wire gm_ftq_p_behind;
  wire gm_ftq_p_cand;
  wire [GM_FR_W-1:0] gm_ftq_p_rec;
  wire [GM_VA_W-1:0] gm_ftq_p_pc;
  wire [FTQ_LINE_W-1:0] gm_ftq_p_line;
  wire gm_ftq_p_fault;
  wire gm_ftq_p_same;
  wire gm_ftq_p_skip;
  wire gm_ftq_pf_fire;
  wire gm_ftq_p_step;
  wire gm_ftq_f_pass_mark;

  wire [2*GM_TR_W-1:0] gm_ftq_trn_rec_t;
  wire [2*GM_EXIT_W-1:0] gm_ftq_trn_exit_t;
  wire [GM_FR_W-1:0] gm_ftq_last_rec;
  wire [GM_EXIT_W-1:0] gm_ftq_last_exit;
  reg [2*GM_FR_W-1:0] gm_ftq_c_rec;
  reg [3:0] gm_ftq_c_res_valid;
  reg [3:0] gm_ftq_c_res_tk;
  reg [4*GM_VA_W-1:0] gm_ftq_c_res_tgt;

  wire gm_ftq_unused;

  integer vlane;
  integer dlane;
  integer lane;
  integer rlane;

  // commit and redirect bookkeeping
  assign gm_ftq_ser_commit = gm_cfg_ser_req && gm_iag_ser_accept;
  assign gm_ftq_commits = {1'b0, gm_ftq_cmt_valid_q[0]} + {1'b0, gm_ftq_cmt_valid_q[1]}
      + {1'b0, gm_ftq_ser_commit};
  assign gm_ftq_head_next = gm_ftq_head_q + {{(FTQ_IDX_W - 2) {1'b0}}, gm_ftq_commits};
  assign gm_ftq_rdr_free = gm_iag_rdr_valid && (gm_iag_rdr_kind != GM_RDR_REFETCH);
  assign gm_ftq_rdr_age = gm_iag_rdr_ftq_idx - gm_ftq_head_q;
  assign gm_ftq_wr_fresh = !(gm_iag_rdr_valid && (gm_iag_ftq_wr_idx_p0 == gm_iag_rdr_ftq_idx));

  // occupancy
  // Indices equal at allocation and head mean empty or full, and the head entry's valid bit
  // tells them apart.
  assign gm_ftq_used_raw = gm_iag_alloc_idx - gm_ftq_head_q;
  assign gm_ftq_full = (gm_ftq_used_raw == {FTQ_IDX_W{1'b0}}) && gm_ftq_ent_valid[gm_ftq_head_q];
  assign gm_ftq_used = {gm_ftq_full, gm_ftq_used_raw};
  assign gm_ftq_room_p0 = (gm_ftq_used <= FTQ_ROOM_MAX);
  assign gm_ftq_head_idx = gm_ftq_head_q;

  // fetch source
  assign gm_ftq_f_in_range = gm_ftq_fdist_q < gm_ftq_used;
  assign gm_ftq_f_ent_valid = gm_ftq_ent_valid[gm_ftq_fptr_q];
  assign gm_ftq_f_ent_fetched = gm_ftq_ent_fetched[gm_ftq_fptr_q];
  assign gm_ftq_f_rec = gm_ftq_ent_rec[gm_ftq_fptr_q*GM_FR_W+:GM_FR_W];
  assign gm_ftq_src_entry_f0 = gm_ftq_f_in_range && gm_ftq_f_ent_valid && !gm_ftq_f_ent_fetched;
  assign gm_ftq_src_iag_f0 = gm_ftq_f_in_range && !gm_ftq_f_ent_valid && !gm_ftq_f_ent_fetched
      && gm_iag_valid_p0 && (gm_iag_ftq_idx_p0 == gm_ftq_fptr_q);

  // In a redirect cycle only the restart block of the redirect is fetched, at the restart point
  // the redirect names, and the fetch pointer then steps past it. A refetch fetches it from the
  // entry's own record, so a fault record stays a fault.
  assign gm_ftq_fetch_valid_f0 = gm_iag_rdr_valid ? gm_iag_fast_valid :
      gm_ftq_src_entry_f0 || gm_ftq_src_iag_f0;
  assign gm_ftq_fetch_pc_f0 = gm_iag_rdr_valid ? gm_iag_fast_pc :
      gm_ftq_src_entry_f0 ? gm_ftq_f_rec[GM_FR_PC_LSB+:GM_VA_W] : gm_iag_pc_p0;
  assign gm_ftq_fetch_fault_f0 = gm_iag_rdr_valid ?
      ((gm_iag_rdr_kind == GM_RDR_REFETCH) && gm_ftq_rd_rec[GM_FR_FAULT_BIT]) :
      gm_ftq_src_entry_f0 ? gm_ftq_f_rec[GM_FR_FAULT_BIT] : gm_iag_ftq_rec_p0[GM_FR_FAULT_BIT];
  assign gm_ftq_fetch_idx_f0 = gm_iag_rdr_valid ? gm_iag_rdr_fetch_idx : gm_ftq_fptr_q;
  assign gm_ftq_fetch_offset_f0 = gm_iag_rdr_valid ? gm_iag_rdr_fetch_offset : gm_ftq_foff_q;
  assign gm_ftq_fetch_epoch_f0 = gm_iag_epoch;
  assign gm_ftq_fire_f0 = gm_ftq_fetch_valid_f0 && gm_icache_fetch_ready_f0;

  // fetch pointer
  // A redirect that leaves no free entry puts the fetch point one full turn past the head. When
  // an entry is released in the same cycle, the named entry is one of them and the restart entry
  // is the new head, so no turn is added.
  assign gm_ftq_rdr_fd_raw = gm_iag_rdr_fetch_idx - gm_ftq_head_next;
  assign gm_ftq_rdr_fd_wrap = (gm_ftq_rdr_fd_raw == {FTQ_IDX_W{1'b0}}) && gm_ftq_rdr_free
      && (gm_ftq_commits == 2'd0) && (gm_iag_rdr_fetch_idx != gm_iag_rdr_ftq_idx);
  assign gm_ftq_fptr_next = (gm_iag_rdr_valid ? gm_iag_rdr_fetch_idx : gm_ftq_fptr_q) +
      {{(FTQ_IDX_W - 1) {1'b0}}, gm_ftq_fire_f0};
  assign gm_ftq_fdist_next = gm_iag_rdr_valid ?
      {gm_ftq_rdr_fd_wrap, gm_ftq_rdr_fd_raw} + {{(FTQ_DIST_W - 1) {1'b0}}, gm_ftq_fire_f0} :
      gm_ftq_fdist_q + {{(FTQ_DIST_W - 1) {1'b0}}, gm_ftq_fire_f0}
      - {{(FTQ_DIST_W - 2) {1'b0}}, gm_ftq_commits};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_ftq_head_q  <= {FTQ_IDX_W{1'b0}};
      gm_ftq_fptr_q  <= {FTQ_IDX_W{1'b0}};
      gm_ftq_fdist_q <= {FTQ_DIST_W{1'b0}};
      gm_ftq_foff_q  <= {GM_HW_OFF_W{1'b0}};
    end else begin
      gm_ftq_head_q  <= gm_ftq_head_next;
      gm_ftq_fptr_q  <= gm_ftq_fptr_next;
      gm_ftq_fdist_q <= gm_ftq_fdist_next;
      if (gm_ftq_fire_f0) begin
        gm_ftq_foff_q <= {GM_HW_OFF_W{1'b0}};
      end else if (gm_iag_rdr_valid) begin
        gm_ftq_foff_q <= gm_iag_rdr_fetch_offset;
      end
    end
  end

  // prefetch walk
  assign gm_ftq_p_behind = gm_ftq_pdist_q <= gm_ftq_fdist_q;
  assign gm_ftq_p_rec = gm_ftq_ent_rec[gm_ftq_pptr_q*GM_FR_W+:GM_FR_W];
  assign gm_ftq_p_pc = gm_ftq_p_rec[GM_FR_PC_LSB+:GM_VA_W];
  assign gm_ftq_p_line = gm_ftq_p_pc[GM_VA_W-1:6];
  assign gm_ftq_p_fault = gm_ftq_p_rec[GM_FR_FAULT_BIT];
  assign gm_ftq_p_cand = !gm_ftq_p_behind && (gm_ftq_pdist_q < gm_ftq_used)
      && gm_ftq_ent_valid[gm_ftq_pptr_q];
  // Nothing has been requested yet after a redirect, so the block right after the fetch point is
  // compared with the block being fetched.
  assign gm_ftq_p_same = gm_ftq_pf_last_valid_q ? (gm_ftq_p_line == gm_ftq_pf_last_line_q) :
      (gm_ftq_fetch_valid_f0 && (gm_ftq_pdist_q == gm_ftq_fdist_q + 1'b1)
      && (gm_ftq_p_line == gm_ftq_fetch_pc_f0[GM_VA_W-1:6]));
  assign gm_ftq_p_skip = gm_ftq_p_cand && (gm_ftq_p_same || gm_ftq_p_fault);
  assign gm_ftq_pf_valid = gm_ftq_p_cand && !gm_ftq_p_same && !gm_ftq_p_fault
      && (gm_ftq_pf_lines_q < FTQ_PF_LINES[2:0]);
  assign gm_ftq_pf_pc = gm_ftq_p_pc;
  assign gm_ftq_pf_fire = gm_ftq_pf_valid && gm_icache_pf_ready;
  assign gm_ftq_p_step = gm_ftq_p_skip || gm_ftq_pf_fire;
  assign gm_ftq_f_pass_mark = gm_ftq_fire_f0 && gm_ftq_ent_pf[gm_ftq_fptr_q];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_ftq_pptr_q <= {{(FTQ_IDX_W - 1) {1'b0}}, 1'b1};
      gm_ftq_pdist_q <= {{(FTQ_DIST_W - 1) {1'b0}}, 1'b1};
      gm_ftq_pf_lines_q <= 3'd0;
      gm_ftq_pf_last_valid_q <= 1'b0;
      gm_ftq_pf_last_line_q <= {FTQ_LINE_W{1'b0}};
    end else if (gm_iag_rdr_valid) begin
      gm_ftq_pptr_q <= gm_ftq_fptr_next + 1'b1;
      gm_ftq_pdist_q <= gm_ftq_fdist_next + 1'b1;
      gm_ftq_pf_lines_q <= 3'd0;
      gm_ftq_pf_last_valid_q <= 1'b0;
    end else if (gm_ftq_p_behind) begin
      // restart just past the fetch point, taking its line as already requested
      gm_ftq_pptr_q <= gm_ftq_fptr_next + 1'b1;
      gm_ftq_pdist_q <= gm_ftq_fdist_next + 1'b1;
      gm_ftq_pf_lines_q <= 3'd0;
      gm_ftq_pf_last_valid_q <= gm_ftq_fetch_valid_f0;
      gm_ftq_pf_last_line_q <= gm_ftq_fetch_pc_f0[GM_VA_W-1:6];
    end else begin
      gm_ftq_pptr_q <= gm_ftq_pptr_q + {{(FTQ_IDX_W - 1) {1'b0}}, gm_ftq_p_step};
      gm_ftq_pdist_q <= gm_ftq_pdist_q + {{(FTQ_DIST_W - 1) {1'b0}}, gm_ftq_p_step}
          - {{(FTQ_DIST_W - 2) {1'b0}}, gm_ftq_commits};
      gm_ftq_pf_lines_q <= gm_ftq_pf_lines_q + {2'd0, gm_ftq_pf_fire} - {2'd0, gm_ftq_f_pass_mark};
      if (gm_ftq_pf_fire || (gm_ftq_p_cand && gm_ftq_p_same)) begin
        gm_ftq_pf_last_valid_q <= 1'b1;
        gm_ftq_pf_last_line_q  <= gm_ftq_p_line;
      end
    end
  end

  // port flops
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_ftq_res_valid_q <= 2'b00;
      gm_ftq_cmt_valid_q <= 2'b00;
    end else begin
      for (vlane = 0; vlane < 2; vlane = vlane + 1) begin
        gm_ftq_res_valid_q[vlane] <= gm_ifu_res_valid[vlane]
            && (gm_ifu_res_kind[vlane*GM_RES_W+:GM_RES_W] != GM_RES_REFETCH);
      end
      gm_ftq_cmt_valid_q <= gm_ifu_cmt_valid;
    end
  end

  always @(posedge clk) begin
    gm_ftq_res_idx_q   <= gm_ifu_res_ftq_idx;
    gm_ftq_res_slot_q  <= gm_ifu_res_slot;
    gm_ftq_res_taken_q <= gm_ifu_res_taken;
    for (dlane = 0; dlane < 2; dlane = dlane + 1) begin
      gm_ftq_res_target_q[dlane*GM_VA_W+:GM_VA_W] <= gm_ifu_res_target[dlane*GM_XLEN+:GM_VA_W];
    end
    gm_ftq_cmt_idx_q <= gm_ifu_cmt_ftq_idx;
  end

  // entries
  genvar gi;
  generate
    for (gi = 0; gi < FTQ_ENTRIES; gi = gi + 1) begin : g_entry
      localparam [FTQ_IDX_W-1:0] ENTRY = gi;

      wire wr;
      wire free;
      wire free_squash;
      wire free_commit;
      wire renew;
      wire fix_wr;
      wire fetch_set;
      wire pf_set;
      wire pd_wr;
      wire st_wr;
      wire [1:0] res_wr;

      assign wr = gm_iag_ftq_wr_p0 && (gm_iag_ftq_wr_idx_p0 == ENTRY);
      assign free_commit = (gm_ftq_cmt_valid_q[0] && (gm_ftq_cmt_idx_q[0+:FTQ_IDX_W] == ENTRY))
          || (gm_ftq_cmt_valid_q[1] && (gm_ftq_cmt_idx_q[FTQ_IDX_W+:FTQ_IDX_W] == ENTRY))
          || (gm_ftq_ser_commit && (gm_cfg_ser_ftq_idx == ENTRY));
      assign free_squash = gm_ftq_rdr_free && (ENTRY - gm_ftq_head_q > gm_ftq_rdr_age);
      assign free = free_commit || free_squash;
      assign renew = wr && free_squash && !free_commit;
      assign fix_wr = gm_iag_ftq_fix_wr && (gm_iag_ftq_fix_idx == ENTRY);
      assign fetch_set = gm_ftq_fire_f0 && (gm_ftq_fptr_q == ENTRY);
      assign pf_set = gm_ftq_pf_fire && (gm_ftq_pptr_q == ENTRY);
      assign pd_wr = gm_align_pd_valid && (gm_align_pd_idx == ENTRY);
      assign st_wr = gm_align_pd_straddle_valid && (gm_align_pd_idx == ENTRY);
      assign res_wr[0] = gm_ftq_res_valid_q[0] && gm_ftq_ent_valid[gi]
          && (gm_ftq_res_idx_q[0+:FTQ_IDX_W] == ENTRY);
      assign res_wr[1] = gm_ftq_res_valid_q[1] && gm_ftq_ent_valid[gi]
          && (gm_ftq_res_idx_q[FTQ_IDX_W+:FTQ_IDX_W] == ENTRY);

      assign gm_ftq_ent_free[gi] = free;
      assign gm_ftq_ent_renew[gi] = renew;

      gm_ftq_entry u_entry (
          .clk(clk),
          .rst_n(rst_n),
          .gm_ftq_wr(wr),
          .gm_ftq_wr_fresh(gm_ftq_wr_fresh),
          .gm_ftq_wr_rec(gm_iag_ftq_rec_p0),
          .gm_ftq_free(free),
          .gm_ftq_renew(renew),
          .gm_ftq_fix_wr(fix_wr),
          .gm_ftq_fix_exit(gm_iag_ftq_fix_exit),
          .gm_ftq_fix_next(gm_iag_ftq_fix_next),
          .gm_ftq_fetch_set(fetch_set),
          .gm_ftq_fetch_clear(gm_iag_rdr_valid),
          .gm_ftq_pf_set(pf_set),
          .gm_ftq_pf_clear(gm_iag_rdr_valid),
          .gm_ftq_pd_wr(pd_wr),
          .gm_ftq_pd_dinfo(gm_align_pd_dinfo),
          .gm_ftq_pd_target0(gm_align_pd_target0),
          .gm_ftq_pd_target1(gm_align_pd_target1),
          .gm_ftq_st_wr(st_wr),
          .gm_ftq_st_hw(gm_align_pd_straddle_hw),
          .gm_ftq_res_wr(res_wr),
          .gm_ftq_res_slot(gm_ftq_res_slot_q),
          .gm_ftq_res_taken(gm_ftq_res_taken_q),
          .gm_ftq_res_target(gm_ftq_res_target_q),
          .gm_ftq_valid(gm_ftq_ent_valid[gi]),
          .gm_ftq_fetched(gm_ftq_ent_fetched[gi]),
          .gm_ftq_pf_mark(gm_ftq_ent_pf[gi]),
          .gm_ftq_rec(gm_ftq_ent_rec[gi*GM_FR_W+:GM_FR_W]),
          .gm_ftq_pred_taken(gm_ftq_ent_pred_taken[gi*2+:2]),
          .gm_ftq_pred_exit(gm_ftq_ent_pred_exit[gi*GM_EXIT_W+:GM_EXIT_W]),
          .gm_ftq_pred_next(gm_ftq_ent_pred_next[gi*GM_VA_W+:GM_VA_W]),
          .gm_ftq_pdi_valid(gm_ftq_ent_pdi_valid[gi]),
          .gm_ftq_pdi(gm_ftq_ent_pdi[gi*GM_DINFO_W+:GM_DINFO_W]),
          .gm_ftq_pd_tgt0(gm_ftq_ent_pd_tgt0[gi*GM_VA_W+:GM_VA_W]),
          .gm_ftq_pd_tgt1(gm_ftq_ent_pd_tgt1[gi*GM_VA_W+:GM_VA_W]),
          .gm_ftq_st_valid(gm_ftq_ent_st_valid[gi]),
          .gm_ftq_st_value(gm_ftq_ent_st[gi*16+:16]),
          .gm_ftq_res_valid(gm_ftq_ent_res_valid[gi*2+:2]),
          .gm_ftq_res_tk(gm_ftq_ent_res_tk[gi*2+:2]),
          .gm_ftq_res_tgt0(gm_ftq_ent_res_tgt0[gi*GM_VA_W+:GM_VA_W]),
          .gm_ftq_res_tgt1(gm_ftq_ent_res_tgt1[gi*GM_VA_W+:GM_VA_W])
      );
    end
  endgenerate

  // settled records
  // The record of a misfetched block is not final until its repair, and a freed entry holds
  // the record of an earlier lap, so the check stage waits for the next write.
  reg [FTQ_ENTRIES-1:0] gm_ftq_settled_q;
  integer si;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_ftq_settled_q <= {FTQ_ENTRIES{1'b0}};
    end else begin
      for (si = 0; si < FTQ_ENTRIES; si = si + 1) begin
        if ((gm_ftq_ent_free[si] && !gm_ftq_ent_renew[si]) || (gm_iag_sq_valid && (gm_iag_sq_kind == GM_RDR_MISFETCH) &&
            (gm_iag_sq_ftq_idx == si[FTQ_IDX_W-1:0]))) begin
          gm_ftq_settled_q[si] <= 1'b0;
        end else if ((gm_iag_ftq_wr_p0 && (gm_iag_ftq_wr_idx_p0 == si[FTQ_IDX_W-1:0])) ||
                     (gm_iag_ftq_fix_wr && (gm_iag_ftq_fix_idx == si[FTQ_IDX_W-1:0]))) begin
          gm_ftq_settled_q[si] <= 1'b1;
        end
      end
    end
  end

  // repair inputs prepared per entry
  // A mispredict or serializing repair takes the predecoded decode information and targets once
  // the aligner has written them, else the record's. The choice is made here from the entry's
  // own flops, so the redirect's index only selects the result.
  wire [FTQ_ENTRIES*GM_DINFO_W-1:0] gm_ftq_ent_fix_dinfo;
  wire [FTQ_ENTRIES*GM_VA_W-1:0] gm_ftq_ent_fix_tgt0;
  wire [FTQ_ENTRIES*GM_VA_W-1:0] gm_ftq_ent_fix_tgt1;
  wire [FTQ_ENTRIES*2-1:0] gm_ftq_ent_fix_dirv;

  genvar fe;
  generate
    for (fe = 0; fe < FTQ_ENTRIES; fe = fe + 1) begin : g_fix
      localparam integer REC = fe * GM_FR_W;

      assign gm_ftq_ent_fix_dinfo[fe*GM_DINFO_W+:GM_DINFO_W] = gm_ftq_ent_pdi_valid[fe] ?
          gm_ftq_ent_pdi[fe*GM_DINFO_W+:GM_DINFO_W] :
          gm_ftq_ent_rec[REC+GM_FR_DINFO_LSB+:GM_DINFO_W];
      assign gm_ftq_ent_fix_tgt0[fe*GM_VA_W+:GM_VA_W] = gm_ftq_ent_pdi_valid[fe] ?
          gm_ftq_ent_pd_tgt0[fe*GM_VA_W+:GM_VA_W] : gm_ftq_ent_rec[REC+GM_FR_TGT0_LSB+:GM_VA_W];
      assign gm_ftq_ent_fix_tgt1[fe*GM_VA_W+:GM_VA_W] = gm_ftq_ent_pdi_valid[fe] ?
          gm_ftq_ent_pd_tgt1[fe*GM_VA_W+:GM_VA_W] : gm_ftq_ent_rec[REC+GM_FR_TGT1_LSB+:GM_VA_W];
      assign gm_ftq_ent_fix_dirv[fe*2+:2] = gm_ftq_ent_pdi_valid[fe] ? 2'b11 :
          gm_ftq_ent_rec[REC+GM_FR_TGTV_LSB+:2];
    end
  endgenerate

  // read ports
  // The arbitration cycle reads what the corrected block's own state needs, at the port's index.
  wire [GM_FR_W-1:0] gm_ftq_pre_rec;

  assign gm_ftq_pre_rec = gm_ftq_ent_rec[gm_iag_ftq_pre_idx*GM_FR_W+:GM_FR_W];
  assign gm_ftq_pre_slot0 =
      gm_ftq_ent_fix_dinfo[gm_iag_ftq_pre_idx*GM_DINFO_W+GM_DI_SLOT0_LSB+:GM_SLOT_W];
  assign gm_ftq_pre_slot1 =
      gm_ftq_ent_fix_dinfo[gm_iag_ftq_pre_idx*GM_DINFO_W+GM_DI_SLOT1_LSB+:GM_SLOT_W];
  assign gm_ftq_pre_ways = gm_ftq_pre_rec[GM_FR_WAYS_LSB+:3];
  assign gm_ftq_pre_ftdi_valid = gm_ftq_pre_rec[GM_FR_FTDIV_BIT];
  assign gm_ftq_pre_ftdi = gm_ftq_pre_rec[GM_FR_FTDI_LSB+:GM_DINFO_W];

  assign gm_ftq_rd_rec = gm_ftq_ent_rec[gm_iag_ftq_rd_idx*GM_FR_W+:GM_FR_W];
  assign gm_ftq_rd_fix_dinfo = gm_ftq_ent_fix_dinfo[gm_iag_ftq_rd_idx*GM_DINFO_W+:GM_DINFO_W];
  assign gm_ftq_rd_fix_target0 = gm_ftq_ent_fix_tgt0[gm_iag_ftq_rd_idx*GM_VA_W+:GM_VA_W];
  assign gm_ftq_rd_fix_target1 = gm_ftq_ent_fix_tgt1[gm_iag_ftq_rd_idx*GM_VA_W+:GM_VA_W];
  assign gm_ftq_rd_fix_dir_valid = gm_ftq_ent_fix_dirv[gm_iag_ftq_rd_idx*2+:2];
  assign gm_ftq_rd_res_taken = gm_ftq_ent_res_tk[gm_iag_ftq_rd_idx*2+:2];
  assign gm_ftq_rd_res_valid = gm_ftq_ent_res_valid[gm_iag_ftq_rd_idx*2+:2];

  // block start of each resolve lane, for the restart address of a mispredict
  genvar rl;
  generate
    for (rl = 0; rl < 2; rl = rl + 1) begin : g_res_pc
      assign gm_ftq_res_pc[rl*GM_VA_W+:GM_VA_W] = gm_ftq_ent_rec[
          gm_ifu_res_ftq_idx[rl*FTQ_IDX_W+:FTQ_IDX_W]*GM_FR_W+GM_FR_PC_LSB+:GM_VA_W];
    end
  endgenerate

  assign gm_ftq_al_rec = gm_ftq_ent_rec[gm_align_ftq_rd_idx*GM_FR_W+:GM_FR_W];
  assign gm_ftq_al_settled = gm_ftq_settled_q[gm_align_ftq_rd_idx];
  assign gm_ftq_al_straddle_valid = gm_ftq_ent_st_valid[gm_align_ftq_rd_idx];
  assign gm_ftq_al_straddle_hw = gm_ftq_ent_st[gm_align_ftq_rd_idx*16+:16];

  // committed entries with same-cycle resolves merged
  // A resolve and the commit of its block can meet in one cycle, so the resolve is taken from the port flops.
  always @(*) begin
    for (lane = 0; lane < 2; lane = lane + 1) begin
      gm_ftq_c_rec[lane*GM_FR_W+:GM_FR_W] =
          gm_ftq_ent_rec[gm_ftq_cmt_idx_q[lane*FTQ_IDX_W+:FTQ_IDX_W]*GM_FR_W+:GM_FR_W];
      gm_ftq_c_res_valid[lane*2+:2] =
          gm_ftq_ent_res_valid[gm_ftq_cmt_idx_q[lane*FTQ_IDX_W+:FTQ_IDX_W]*2+:2];
      gm_ftq_c_res_tk[lane*2+:2] =
          gm_ftq_ent_res_tk[gm_ftq_cmt_idx_q[lane*FTQ_IDX_W+:FTQ_IDX_W]*2+:2];
      gm_ftq_c_res_tgt[(lane*2)*GM_VA_W+:GM_VA_W] =
          gm_ftq_ent_res_tgt0[gm_ftq_cmt_idx_q[lane*FTQ_IDX_W+:FTQ_IDX_W]*GM_VA_W+:GM_VA_W];
      gm_ftq_c_res_tgt[(lane*2+1)*GM_VA_W+:GM_VA_W] =
          gm_ftq_ent_res_tgt1[gm_ftq_cmt_idx_q[lane*FTQ_IDX_W+:FTQ_IDX_W]*GM_VA_W+:GM_VA_W];
      for (rlane = 0; rlane < 2; rlane = rlane + 1) begin
        if (gm_ftq_res_valid_q[rlane] && !gm_ftq_res_slot_q[rlane]
            && (gm_ftq_res_idx_q[rlane*FTQ_IDX_W+:FTQ_IDX_W]
            == gm_ftq_cmt_idx_q[lane*FTQ_IDX_W+:FTQ_IDX_W])) begin
          gm_ftq_c_res_valid[lane*2] = 1'b1;
          gm_ftq_c_res_tk[lane*2] = gm_ftq_res_taken_q[rlane];
          gm_ftq_c_res_tgt[(lane*2)*GM_VA_W+:GM_VA_W] = gm_ftq_res_target_q[rlane*GM_VA_W+:GM_VA_W];
        end
        if (gm_ftq_res_valid_q[rlane] && gm_ftq_res_slot_q[rlane]
            && (gm_ftq_res_idx_q[rlane*FTQ_IDX_W+:FTQ_IDX_W]
            == gm_ftq_cmt_idx_q[lane*FTQ_IDX_W+:FTQ_IDX_W])) begin
          gm_ftq_c_res_valid[lane*2+1] = 1'b1;
          gm_ftq_c_res_tk[lane*2+1] = gm_ftq_res_taken_q[rlane];
          gm_ftq_c_res_tgt[(lane*2+1)*GM_VA_W+:GM_VA_W] = gm_ftq_res_target_q[rlane*GM_VA_W+:GM_VA_W];
        end
      end
    end
  end

  // training records
  gm_ftq_train u_train0 (
      .gm_ftq_rec(gm_ftq_c_rec[0+:GM_FR_W]),
      .gm_ftq_pred_taken(gm_ftq_ent_pred_taken[gm_ftq_cmt_idx_q[0+:FTQ_IDX_W]*2+:2]),
      .gm_ftq_pred_exit(gm_ftq_ent_pred_exit[gm_ftq_cmt_idx_q[0+:FTQ_IDX_W]*GM_EXIT_W+:GM_EXIT_W]),
      .gm_ftq_pred_next(gm_ftq_ent_pred_next[gm_ftq_cmt_idx_q[0+:FTQ_IDX_W]*GM_VA_W+:GM_VA_W]),
      .gm_ftq_pdi_valid(gm_ftq_ent_pdi_valid[gm_ftq_cmt_idx_q[0+:FTQ_IDX_W]]),
      .gm_ftq_pdi(gm_ftq_ent_pdi[gm_ftq_cmt_idx_q[0+:FTQ_IDX_W]*GM_DINFO_W+:GM_DINFO_W]),
      .gm_ftq_pd_tgt0(gm_ftq_ent_pd_tgt0[gm_ftq_cmt_idx_q[0+:FTQ_IDX_W]*GM_VA_W+:GM_VA_W]),
      .gm_ftq_pd_tgt1(gm_ftq_ent_pd_tgt1[gm_ftq_cmt_idx_q[0+:FTQ_IDX_W]*GM_VA_W+:GM_VA_W]),
      .gm_ftq_res_valid(gm_ftq_c_res_valid[0+:2]),
      .gm_ftq_res_tk(gm_ftq_c_res_tk[0+:2]),
      .gm_ftq_res_tgt0(gm_ftq_c_res_tgt[0+:GM_VA_W]),
      .gm_ftq_res_tgt1(gm_ftq_c_res_tgt[GM_VA_W+:GM_VA_W]),
      .gm_ftq_prev_valid(gm_ftq_prev_valid_q),
      .gm_ftq_prev_pc(gm_ftq_prev_pc_q),
      .gm_ftq_prev_exit(gm_ftq_prev_exit_q),
      .gm_ftq_prev_hit(gm_ftq_prev_hit_q),
      .gm_ftq_prev_ways(gm_ftq_prev_ways_q),
      .gm_ftq_prev_btbm(gm_ftq_prev_btbm_q),
      .gm_ftq_prev_ftdi(gm_ftq_prev_ftdi_q),
      .gm_ftq_prev_ftdiv(gm_ftq_prev_ftdiv_q),
      .gm_ftq_trn_rec(gm_ftq_trn_rec_t[0+:GM_TR_W]),
      .gm_ftq_trn_exit(gm_ftq_trn_exit_t[0+:GM_EXIT_W])
  );

  // lane 1 follows lane 0
  gm_ftq_train u_train1 (
      .gm_ftq_rec(gm_ftq_c_rec[GM_FR_W+:GM_FR_W]),
      .gm_ftq_pred_taken(gm_ftq_ent_pred_taken[gm_ftq_cmt_idx_q[FTQ_IDX_W+:FTQ_IDX_W]*2+:2]),
      .gm_ftq_pred_exit(gm_ftq_ent_pred_exit[gm_ftq_cmt_idx_q[FTQ_IDX_W+:FTQ_IDX_W]*GM_EXIT_W+:GM_EXIT_W]),
      .gm_ftq_pred_next(gm_ftq_ent_pred_next[gm_ftq_cmt_idx_q[FTQ_IDX_W+:FTQ_IDX_W]*GM_VA_W+:GM_VA_W]),
      .gm_ftq_pdi_valid(gm_ftq_ent_pdi_valid[gm_ftq_cmt_idx_q[FTQ_IDX_W+:FTQ_IDX_W]]),
      .gm_ftq_pdi(gm_ftq_ent_pdi[gm_ftq_cmt_idx_q[FTQ_IDX_W+:FTQ_IDX_W]*GM_DINFO_W+:GM_DINFO_W]),
      .gm_ftq_pd_tgt0(gm_ftq_ent_pd_tgt0[gm_ftq_cmt_idx_q[FTQ_IDX_W+:FTQ_IDX_W]*GM_VA_W+:GM_VA_W]),
      .gm_ftq_pd_tgt1(gm_ftq_ent_pd_tgt1[gm_ftq_cmt_idx_q[FTQ_IDX_W+:FTQ_IDX_W]*GM_VA_W+:GM_VA_W]),
      .gm_ftq_res_valid(gm_ftq_c_res_valid[2+:2]),
      .gm_ftq_res_tk(gm_ftq_c_res_tk[2+:2]),
      .gm_ftq_res_tgt0(gm_ftq_c_res_tgt[2*GM_VA_W+:GM_VA_W]),
      .gm_ftq_res_tgt1(gm_ftq_c_res_tgt[3*GM_VA_W+:GM_VA_W]),
      .gm_ftq_prev_valid(1'b1),
      .gm_ftq_prev_pc(gm_ftq_c_rec[GM_FR_PC_LSB+:GM_VA_W]),
      .gm_ftq_prev_exit(gm_ftq_trn_exit_t[0+:GM_EXIT_W]),
      .gm_ftq_prev_hit(gm_ftq_c_rec[GM_FR_BTBHIT_LSB+:2]),
      .gm_ftq_prev_ways(gm_ftq_c_rec[GM_FR_WAYS_LSB+:3]),
      .gm_ftq_prev_btbm(gm_ftq_c_rec[GM_FR_BTBM_LSB+:GM_BTB_META_W]),
      .gm_ftq_prev_ftdi(gm_ftq_c_rec[GM_FR_FTDI_LSB+:GM_DINFO_W]),
      .gm_ftq_prev_ftdiv(gm_ftq_c_rec[GM_FR_FTDIV_BIT]),
      .gm_ftq_trn_rec(gm_ftq_trn_rec_t[GM_TR_W+:GM_TR_W]),
      .gm_ftq_trn_exit(gm_ftq_trn_exit_t[GM_EXIT_W+:GM_EXIT_W])
  );

  // youngest committed block becomes the predecessor
  assign gm_ftq_last_rec = gm_ftq_cmt_valid_q[1] ? gm_ftq_c_rec[GM_FR_W+:GM_FR_W] :
      gm_ftq_c_rec[0+:GM_FR_W];
  assign gm_ftq_last_exit = gm_ftq_cmt_valid_q[1] ? gm_ftq_trn_exit_t[GM_EXIT_W+:GM_EXIT_W] :
      gm_ftq_trn_exit_t[0+:GM_EXIT_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_ftq_trn_valid_q  <= 2'b00;
      gm_ftq_prev_valid_q <= 1'b0;
    end else begin
      gm_ftq_trn_valid_q <= gm_ftq_cmt_valid_q;
      if (gm_ftq_ser_commit) begin
        gm_ftq_prev_valid_q <= 1'b0;
      end else if (gm_ftq_cmt_valid_q != 2'b00) begin
        gm_ftq_prev_valid_q <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    gm_ftq_trn_rec_q <= gm_ftq_trn_rec_t;
    if (gm_ftq_cmt_valid_q != 2'b00) begin
      gm_ftq_prev_pc_q <= gm_ftq_last_rec[GM_FR_PC_LSB+:GM_VA_W];
      gm_ftq_prev_exit_q <= gm_ftq_last_exit;
      gm_ftq_prev_hit_q <= gm_ftq_last_rec[GM_FR_BTBHIT_LSB+:2];
      gm_ftq_prev_ways_q <= gm_ftq_last_rec[GM_FR_WAYS_LSB+:3];
      gm_ftq_prev_btbm_q <= gm_ftq_last_rec[GM_FR_BTBM_LSB+:GM_BTB_META_W];
      gm_ftq_prev_ftdi_q <= gm_ftq_last_rec[GM_FR_FTDI_LSB+:GM_DINFO_W];
      gm_ftq_prev_ftdiv_q <= gm_ftq_last_rec[GM_FR_FTDIV_BIT];
    end
  end

  assign gm_ftq_trn_valid = gm_ftq_trn_valid_q;
  assign gm_ftq_trn_rec = gm_ftq_trn_rec_q;

  assign gm_ftq_unused = ^{
    gm_iag_adv_p0,
    gm_iag_rdr_slot,
    gm_iag_rdr_offset,
    gm_iag_rdr_cold,
    gm_iag_ftq_rec_p0,
    gm_ifu_res_offset,
    gm_ifu_res_kind,
    gm_ifu_res_target,
    gm_ifu_cmt_count
  };

endmodule
