module gm_iag (
    clk,
    rst_n,
    gm_ifu_reset_pc,
    gm_iag_adv_p0,
    gm_iag_tbl_adv_p0,
    gm_iag_valid_p0,
    gm_iag_entry_p0,
    gm_iag_pc_p0,
    gm_iag_ftq_idx_p0,
    gm_iag_epoch,
    gm_iag_hist_cnt_p0,
    gm_iag_hist_bits_p0,
    gm_iag_ras_op_p0,
    gm_iag_ras_push_pc_p0,
    gm_iag_ftq_wr_p0,
    gm_iag_ftq_wr_idx_p0,
    gm_iag_ftq_rec_p0,
    gm_iag_rdr_valid,
    gm_iag_rdr_kind,
    gm_iag_rdr_ftq_idx,
    gm_iag_rdr_slot,
    gm_iag_rdr_offset,
    gm_iag_rdr_cold,
    gm_iag_rdr_check,
    gm_iag_rdr_hist_cnt,
    gm_iag_rdr_hist_bits,
    gm_iag_rdr_ras_op,
    gm_iag_rdr_ras_push_pc,
    gm_iag_rdr_fetch_idx,
    gm_iag_rdr_fetch_offset,
    gm_iag_alloc_idx,
    gm_iag_bad_pc,
    gm_iag_ser_accept,
    gm_iag_ahead_p0,
    gm_iag_ahead_cbp,
    gm_iag_ahead_btb,
    gm_iag_ahead_ijp,
    gm_iag_ahead_dip,
    gm_iag_restore_p0,
    gm_iag_restore_cbp,
    gm_iag_restore_btb,
    gm_iag_restore_ijp,
    gm_iag_restore_dip,
    gm_iag_restart_pc,
    gm_iag_ret_early,
    gm_iag_ret_early_pc,
    gm_iag_rdr_early,
    gm_iag_sq_valid,
    gm_iag_sq_kind,
    gm_iag_sq_ftq_idx,
    gm_iag_fast_valid,
    gm_iag_fast_pc,
    gm_iag_trn_urgent,
    gm_ghm_trn_urgent,
    gm_ifu_res_valid,
    gm_ifu_res_ftq_idx,
    gm_ifu_res_offset,
    gm_ifu_res_slot,
    gm_ifu_res_kind,
    gm_ifu_res_taken,
    gm_ifu_res_target,
    gm_ftq_res_pc,
    gm_ifu_ser_valid,
    gm_ifu_ser_ftq_idx,
    gm_ifu_ser_offset,
    gm_ifu_ser_pc,
    gm_ifu_dec_valid,
    gm_ifu_dec_ready,
    gm_align_mf_valid,
    gm_align_mf_ftq_idx,
    gm_align_mf_offset,
    gm_align_mf_dinfo,
    gm_align_mf_target0,
    gm_align_mf_target1,
    gm_cfg_ser_offset,
    gm_cfg_ser_pc,
    gm_cfg_ser_warm,
    gm_cfg_ser_cold,
    gm_cfg_enable,
    gm_cfg_policy,
    gm_cfg_owner,
    gm_cfg_mode,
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
    gm_cbp_taken_p0,
    gm_cbp_meta_p0,
    gm_cbp_snap_p0,
    gm_cbp_stall_p0,
    gm_btb_way0_p0,
    gm_btb_way1_p0,
    gm_btb_hit_p0,
    gm_btb_meta_p0,
    gm_btb_snap_p0,
    gm_btb_stall_p0,
    gm_ijp_valid_p0,
    gm_ijp_target_p0,
    gm_ijp_meta_p0,
    gm_ijp_snap_p0,
    gm_ijp_stall_p0,
    gm_dip_ret_valid_p0,
    gm_dip_ret_dinfo_p0,
    gm_dip_two_valid_p0,
    gm_dip_two_dinfo_p0,
    gm_dip_meta_p0,
    gm_dip_snap_p0,
    gm_dip_stall_p0,
    gm_ras_valid_p0,
    gm_ras_top_p0,
    gm_ras_rdr_valid,
    gm_iag_ras_early,
    gm_iag_ras_early_idx,
    gm_iag_ras_early_op,
    gm_iag_ras_early_push_pc,
    gm_iag_lp_pc,
    gm_iag_lp_way_dinfo_valid,
    gm_iag_lp_way_dinfo,
    gm_lp_way_hit_p0,
    gm_lp_way_ovr_p0,
    gm_lp_way_dir_p0,
    gm_lp_way_meta_p0,
    gm_iag_lp_sel,
    gm_iag_lp_adv,
    gm_iag_lp_reach,
    gm_iag_lp_taken,
    gm_lp_snap_p0,
    gm_iag_lp_load,
    gm_iag_lp_counts,
    gm_iag_lp_fix,
    gm_iag_lp_fix_meta,
    gm_iag_lp_fix_owner,
    gm_iag_lp_fix_reach,
    gm_iag_lp_fix_taken,
    gm_iag_lp_fix_pc,
    gm_iag_lp_fix_look,
    gm_iag_lp_fix_look_off,
    gm_iag_lp_fix_look_reach,
    gm_iag_lp_fix_look_taken,
    gm_lp_fix_found_meta,
    gm_lp_fix_found_ovr,
    gm_lp_fix_found_dir
);

  `include "gm_defs.vh"

  parameter integer FTQ_ENTRIES = 32;
  parameter integer FTQ_IDX_W = 5;

  input clk;
  input rst_n;
  input [GM_VA_W-1:0] gm_ifu_reset_pc;
  output gm_iag_adv_p0;
  output gm_iag_tbl_adv_p0;
  output gm_iag_valid_p0;
  output gm_iag_entry_p0;
  output [GM_VA_W-1:0] gm_iag_pc_p0;
  output [FTQ_IDX_W-1:0] gm_iag_ftq_idx_p0;
  output [GM_EPOCH_W-1:0] gm_iag_epoch;
  output [1:0] gm_iag_hist_cnt_p0;
  output [1:0] gm_iag_hist_bits_p0;
  output [GM_RAS_OP_W-1:0] gm_iag_ras_op_p0;
  output [GM_VA_W-1:0] gm_iag_ras_push_pc_p0;
  output gm_iag_ftq_wr_p0;
  output [FTQ_IDX_W-1:0] gm_iag_ftq_wr_idx_p0;
  output [GM_FR_W-1:0] gm_iag_ftq_rec_p0;
  output gm_iag_rdr_valid;
  output [GM_RDR_W-1:0] gm_iag_rdr_kind;
  output [FTQ_IDX_W-1:0] gm_iag_rdr_ftq_idx;
  output gm_iag_rdr_slot;
  output [GM_HW_OFF_W-1:0] gm_iag_rdr_offset;
  output gm_iag_rdr_cold;
  output gm_iag_rdr_check;
  output [1:0] gm_iag_rdr_hist_cnt;
  output [1:0] gm_iag_rdr_hist_bits;
  output [GM_RAS_OP_W-1:0] gm_iag_rdr_ras_op;
  output [GM_VA_W-1:0] gm_iag_rdr_ras_push_pc;
  output [FTQ_IDX_W-1:0] gm_iag_rdr_fetch_idx;
  output [GM_HW_OFF_W-1:0] gm_iag_rdr_fetch_offset;
  output [FTQ_IDX_W-1:0] gm_iag_alloc_idx;
  output [GM_XLEN-1:0] gm_iag_bad_pc;
  output gm_iag_ser_accept;
  output gm_iag_ahead_p0;
  output [GM_CBP_AHEAD_W-1:0] gm_iag_ahead_cbp;
  output [GM_BTB_AHEAD_W-1:0] gm_iag_ahead_btb;
  output [GM_IJP_AHEAD_W-1:0] gm_iag_ahead_ijp;
  output [GM_DIP_AHEAD_W-1:0] gm_iag_ahead_dip;
  output gm_iag_restore_p0;
  output [GM_CBP_SNAP_W-1:0] gm_iag_restore_cbp;
  output [GM_BTB_SNAP_W-1:0] gm_iag_restore_btb;
  output [GM_IJP_SNAP_W-1:0] gm_iag_restore_ijp;
  output [GM_DIP_SNAP_W-1:0] gm_iag_restore_dip;
  output [GM_VA_W-1:0] gm_iag_restart_pc;
  output gm_iag_ret_early;
  output [GM_VA_W-1:0] gm_iag_ret_early_pc;
  output gm_iag_rdr_early;
  output gm_iag_sq_valid;
  output [GM_RDR_W-1:0] gm_iag_sq_kind;
  output [FTQ_IDX_W-1:0] gm_iag_sq_ftq_idx;
  output gm_iag_fast_valid;
  output [GM_VA_W-1:0] gm_iag_fast_pc;
  output gm_iag_trn_urgent;
  input gm_ghm_trn_urgent;
  input [1:0] gm_ifu_res_valid;
  input [2*FTQ_IDX_W-1:0] gm_ifu_res_ftq_idx;
  input [2*GM_HW_OFF_W-1:0] gm_ifu_res_offset;
  input [1:0] gm_ifu_res_slot;
  input [2*GM_RES_W-1:0] gm_ifu_res_kind;
  input [1:0] gm_ifu_res_taken;
  input [2*GM_XLEN-1:0] gm_ifu_res_target;
  input [2*GM_VA_W-1:0] gm_ftq_res_pc;
  input gm_ifu_ser_valid;
  input [FTQ_IDX_W-1:0] gm_ifu_ser_ftq_idx;
  input [GM_HW_OFF_W-1:0] gm_ifu_ser_offset;
  input [GM_XLEN-1:0] gm_ifu_ser_pc;
  input gm_ifu_dec_valid;
  input gm_ifu_dec_ready;
  input gm_align_mf_valid;
  input [FTQ_IDX_W-1:0] gm_align_mf_ftq_idx;
  input [GM_HW_OFF_W-1:0] gm_align_mf_offset;
  input [GM_DINFO_W-1:0] gm_align_mf_dinfo;
  input [GM_VA_W-1:0] gm_align_mf_target0;
  input [GM_VA_W-1:0] gm_align_mf_target1;
  input [GM_HW_OFF_W-1:0] gm_cfg_ser_offset;
  input [GM_XLEN-1:0] gm_cfg_ser_pc;
  input gm_cfg_ser_warm;
  input gm_cfg_ser_cold;
  input [GM_EN_W-1:0] gm_cfg_enable;
  input gm_cfg_policy;
  input [GM_OWNER_W-1:0] gm_cfg_owner;
  input [GM_MODE_W-1:0] gm_cfg_mode;
  input gm_ftq_room_p0;
  input [FTQ_IDX_W-1:0] gm_ftq_head_idx;
  output gm_iag_ftq_fix_wr;
  output [FTQ_IDX_W-1:0] gm_iag_ftq_fix_idx;
  output [GM_EXIT_W-1:0] gm_iag_ftq_fix_exit;
  output [GM_VA_W-1:0] gm_iag_ftq_fix_next;
  output [FTQ_IDX_W-1:0] gm_iag_ftq_pre_idx;
  input [GM_SLOT_W-1:0] gm_ftq_pre_slot0;
  input [GM_SLOT_W-1:0] gm_ftq_pre_slot1;
  input [2:0] gm_ftq_pre_ways;
  input gm_ftq_pre_ftdi_valid;
  input [GM_DINFO_W-1:0] gm_ftq_pre_ftdi;
  output [FTQ_IDX_W-1:0] gm_iag_ftq_rd_idx;
  input [GM_FR_W-1:0] gm_ftq_rd_rec;
  input [GM_DINFO_W-1:0] gm_ftq_rd_fix_dinfo;
  input [GM_VA_W-1:0] gm_ftq_rd_fix_target0;
  input [GM_VA_W-1:0] gm_ftq_rd_fix_target1;
  input [1:0] gm_ftq_rd_fix_dir_valid;
  input [1:0] gm_ftq_rd_res_taken;
  input [1:0] gm_ftq_rd_res_valid;
  input [1:0] gm_cbp_taken_p0;
  input [GM_CBP_META_W-1:0] gm_cbp_meta_p0;
  input [GM_CBP_SNAP_W-1:0] gm_cbp_snap_p0;
  input gm_cbp_stall_p0;
  input [GM_BTBE_W-1:0] gm_btb_way0_p0;
  input [GM_BTBE_W-1:0] gm_btb_way1_p0;
  input [1:0] gm_btb_hit_p0;
  input [GM_BTB_META_W-1:0] gm_btb_meta_p0;
  input [GM_BTB_SNAP_W-1:0] gm_btb_snap_p0;
  input gm_btb_stall_p0;
  input gm_ijp_valid_p0;
  input [GM_VA_W-1:0] gm_ijp_target_p0;
  input [GM_IJP_META_W-1:0] gm_ijp_meta_p0;
  input [GM_IJP_SNAP_W-1:0] gm_ijp_snap_p0;
  input gm_ijp_stall_p0;
  input gm_dip_ret_valid_p0;
  input [GM_DINFO_W-1:0] gm_dip_ret_dinfo_p0;
  input gm_dip_two_valid_p0;
  input [GM_DINFO_W-1:0] gm_dip_two_dinfo_p0;
  input [GM_DIP_META_W-1:0] gm_dip_meta_p0;
  input [GM_DIP_SNAP_W-1:0] gm_dip_snap_p0;
  input gm_dip_stall_p0;
  input gm_ras_valid_p0;
  input [GM_VA_W-1:0] gm_ras_top_p0;
  input gm_ras_rdr_valid;
  output gm_iag_ras_early;
  output [FTQ_IDX_W-1:0] gm_iag_ras_early_idx;
  output [GM_RAS_OP_W-1:0] gm_iag_ras_early_op;
  output [GM_VA_W-1:0] gm_iag_ras_early_push_pc;
  output [GM_VA_W-1:0] gm_iag_lp_pc;
  output [1:0] gm_iag_lp_way_dinfo_valid;
  output [2*GM_DINFO_W-1:0] gm_iag_lp_way_dinfo;
  input [3:0] gm_lp_way_hit_p0;
  input [3:0] gm_lp_way_ovr_p0;
  input [3:0] gm_lp_way_dir_p0;
  input [2*GM_LP_META_W-1:0] gm_lp_way_meta_p0;
  output [1:0] gm_iag_lp_sel;
  output gm_iag_lp_adv;
  output [1:0] gm_iag_lp_reach;
  output [1:0] gm_iag_lp_taken;
  input [GM_LP_SNAP_W-1:0] gm_lp_snap_p0;
  output gm_iag_lp_load;
  output [GM_LP_SNAP_W-1:0] gm_iag_lp_counts;
  output gm_iag_lp_fix;
  output [GM_LP_META_W-1:0] gm_iag_lp_fix_meta;
  output [GM_OWNER_W-1:0] gm_iag_lp_fix_owner;
  output [1:0] gm_iag_lp_fix_reach;
  output [1:0] gm_iag_lp_fix_taken;
  output [GM_VA_W-1:0] gm_iag_lp_fix_pc;
  output [1:0] gm_iag_lp_fix_look;
  output [2*GM_HW_OFF_W-1:0] gm_iag_lp_fix_look_off;
  output [1:0] gm_iag_lp_fix_look_reach;
  output [1:0] gm_iag_lp_fix_look_taken;
  input [GM_LP_META_W-1:0] gm_lp_fix_found_meta;
  input [1:0] gm_lp_fix_found_ovr;
  input [1:0] gm_lp_fix_found_dir;

  localparam integer TBL_SNAP_W = GM_CBP_SNAP_W + GM_BTB_SNAP_W + GM_IJP_SNAP_W + GM_DIP_SNAP_W;
  localparam integer SNAP_W = TBL_SNAP_W + GM_LP_SNAP_W;
  localparam [FTQ_IDX_W-1:0] IDX_LAST = FTQ_ENTRIES[FTQ_IDX_W-1:0] - 1'b1;
  localparam [2:0] RESTART_QUIET = 3'd5;
  localparam [3:0] RESTART_HELD = 4'd8;

  function [FTQ_IDX_W-1:0] idx_inc;
    input [FTQ_IDX_W-1:0] idx;
    begin
      idx_inc = (idx == IDX_LAST) ? {FTQ_IDX_W{1'b0}} : idx + 1'b1;
    end
  endfunction

  `include "gm_iag_func.vh"
  `include "gm_va_func.vh"

  // final-selection register
  reg gm_iag_boot_q;
  reg gm_iag_valid_q;
  reg gm_iag_wait_q;
  reg gm_iag_fault_q;
  reg gm_iag_stop_q;
  reg gm_iag_live_q;
  reg gm_iag_check_q;
  reg gm_iag_end_q;
  reg gm_iag_row_pend_q;
  reg gm_iag_way_q;
  reg gm_iag_ftdi_valid_q;
  reg [GM_VA_W-1:0] gm_iag_pc_q;
  reg [FTQ_IDX_W-1:0] gm_iag_idx_q;
  reg [FTQ_IDX_W-1:0] gm_iag_prev_idx_q;
  reg [GM_REACH_W-1:0] gm_iag_reach_q;
  reg [GM_DSRC_W-1:0] gm_iag_dsrc_q;
  reg [GM_DINFO_W-1:0] gm_iag_ftdi_q;
  reg [GM_EPOCH_W-1:0] gm_iag_epoch_q;
  reg [GM_XLEN-1:0] gm_iag_bad_pc_q;

  // structure enables
  // The enables are registered to keep them off the port paths. They change only at a
  // serializing commit, which restarts cold, and X enters final selection without decode
  // information in that cycle. No selection uses the stale value.
  reg gm_iag_en_cond;
  reg gm_iag_en_btb;
  reg gm_iag_en_ijp;
  reg gm_iag_en_ras;
  reg gm_iag_en_dip;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_iag_en_cond <= 1'b0;
      gm_iag_en_btb  <= 1'b0;
      gm_iag_en_ijp  <= 1'b0;
      gm_iag_en_ras  <= 1'b0;
      gm_iag_en_dip  <= 1'b0;
    end else begin
      gm_iag_en_cond <= gm_cfg_enable[GM_EN_BIM] || gm_cfg_enable[GM_EN_TAGE];
      gm_iag_en_btb  <= gm_cfg_enable[GM_EN_BTB];
      gm_iag_en_ijp  <= gm_cfg_enable[GM_EN_IJP];
      gm_iag_en_ras  <= gm_cfg_enable[GM_EN_RAS];
      gm_iag_en_dip  <= gm_cfg_enable[GM_EN_DIP];
    end
  end

  // block state
  wire gm_iag_bad_now;
  wire gm_iag_has_entry;
  wire gm_iag_stall;

  assign gm_iag_bad_now = gm_iag_check_q && (gm_iag_end_q || !canonical(
      gm_iag_bad_pc_q[GM_XLEN-1:38], gm_cfg_mode, gm_cfg_owner[GM_OWNER_W-1:GM_CTX_W]
  ));
  assign gm_iag_has_entry = gm_iag_valid_q && !gm_iag_wait_q;
  assign gm_iag_valid_p0 = gm_iag_has_entry && !gm_iag_fault_q && !gm_iag_stop_q && !gm_iag_bad_now;
  // A fault block holds its entry without being valid, and it never advances, so a redirect that
  // names it restores the live state as for any block still in the register.
  assign gm_iag_entry_p0 = gm_iag_has_entry;
  assign gm_iag_pc_p0 = gm_iag_pc_q;
  assign gm_iag_ftq_idx_p0 = gm_iag_idx_q;
  assign gm_iag_epoch = gm_iag_epoch_q;
  assign gm_iag_bad_pc = gm_iag_bad_pc_q;
  assign gm_iag_stall = gm_cbp_stall_p0 || gm_btb_stall_p0 || gm_ijp_stall_p0 || gm_dip_stall_p0;

  // decode information of the sources other than the block's own entry
  reg gm_iag_src_valid;
  reg [GM_DINFO_W-1:0] gm_iag_src_dinfo;
  wire gm_iag_own;

  always @(*) begin
    case (gm_iag_dsrc_q)
      GM_DSRC_RET: begin
        gm_iag_src_valid = gm_dip_ret_valid_p0 && gm_iag_en_dip;
        gm_iag_src_dinfo = gm_dip_ret_dinfo_p0;
      end
      GM_DSRC_FTSUCC: begin
        gm_iag_src_valid = gm_iag_ftdi_valid_q;
        gm_iag_src_dinfo = gm_iag_ftdi_q;
      end
      GM_DSRC_TWO: begin
        gm_iag_src_valid = gm_dip_two_valid_p0 && gm_iag_en_dip;
        gm_iag_src_dinfo = gm_dip_two_dinfo_p0;
      end
      default: begin
        gm_iag_src_valid = 1'b0;
        gm_iag_src_dinfo = gm_dip_two_dinfo_p0;
      end
    endcase
  end

  assign gm_iag_own = gm_iag_dsrc_q == GM_DSRC_OWN;

  // loop predictor result of a waiting block
  // Training changes the loop predictor's entries while a block waits in the register, and a
  // waiting block can be fetched and delivered before it advances. The result of its first
  // lookup is kept, so the exit in its record never changes after the fetch side has checked it.
  // The way that stands does not change while the block waits, so only its result is kept.
  reg gm_iag_lp_fresh_q;
  reg [1:0] gm_iag_lp_ovr_q;
  reg [1:0] gm_iag_lp_dir_q;
  reg [GM_LP_META_W-1:0] gm_iag_lp_meta_q;

  // late btb way select
  wire [1:0] gm_iag_way_hit;
  wire [2:0] gm_iag_pick;
  wire [GM_EXIT_W-1:0] gm_iag_sel_exit;
  wire [GM_VA_W-1:0] gm_iag_sel_next;
  wire gm_iag_sel_fall_line;
  wire gm_iag_sel_target_end;
  wire [GM_RAS_OP_W-1:0] gm_iag_sel_ras_op;
  wire [GM_VA_W-1:0] gm_iag_sel_push;
  wire [1:0] gm_iag_sel_hist_valid;
  wire [1:0] gm_iag_sel_hist_taken;
  wire [GM_DINFO_W-1:0] gm_iag_sel_dinfo;
  wire gm_iag_dinfo_valid;
  wire [GM_DINFO_W-1:0] gm_iag_rec_dinfo;
  wire [1:0] gm_iag_dir;
  wire [GM_VA_W-1:0] gm_iag_target0;
  wire [GM_VA_W-1:0] gm_iag_target1;
  wire gm_iag_entry_valid;
  wire [2:0] gm_iag_ways;
  wire gm_iag_next_ftdi_valid;
  wire [GM_DINFO_W-1:0] gm_iag_next_ftdi;
  wire gm_iag_next_way;
  wire [GM_REACH_W-1:0] gm_iag_next_reach;
  wire [GM_DSRC_W-1:0] gm_iag_next_dsrc;
  wire [1:0] gm_iag_lp_ovr;
  wire [1:0] gm_iag_lp_dir;
  wire [GM_LP_META_W-1:0] gm_iag_lp_meta;
  wire gm_iag_noent;

  assign gm_iag_lp_pc = gm_iag_pc_q;

  // A corrected block selected in the repair cycle sees counts still on their way from row m, so
  // it is selected without a loop override.
  wire gm_iag_lp_hold;
  wire [3:0] gm_iag_lp_way_ovr;
  reg [2*GM_LP_META_W-1:0] gm_iag_lp_way_meta;
  integer lq;

  assign gm_iag_lp_way_ovr = gm_lp_way_ovr_p0 & {4{!gm_iag_lp_hold}};

  always @(*) begin
    gm_iag_lp_way_meta = gm_lp_way_meta_p0;
    for (lq = 0; lq < 4; lq = lq + 1) begin
      if (gm_iag_lp_hold) begin
        gm_iag_lp_way_meta[lq*GM_LP_MS_W+GM_LP_MS_OVR_BIT] = 1'b0;
      end
    end
  end

  gm_iag_sel u_way (
      .gm_iag_pc_q(gm_iag_pc_q[GM_VA_W-1:1]),
      .gm_iag_own(gm_iag_own),
      .gm_iag_src_valid(gm_iag_src_valid),
      .gm_iag_src_dinfo(gm_iag_src_dinfo),
      .gm_iag_way_q(gm_iag_way_q),
      .gm_iag_en_cond(gm_iag_en_cond),
      .gm_iag_en_btb(gm_iag_en_btb),
      .gm_iag_en_ras(gm_iag_en_ras),
      .gm_iag_en_ijp(gm_iag_en_ijp),
      .gm_btb_way0_p0(gm_btb_way0_p0),
      .gm_btb_way1_p0(gm_btb_way1_p0),
      .gm_btb_hit_p0(gm_btb_hit_p0),
      .gm_cbp_taken_p0(gm_cbp_taken_p0),
      .gm_ras_valid_p0(gm_ras_valid_p0),
      .gm_ras_top_p0(gm_ras_top_p0),
      .gm_ijp_valid_p0(gm_ijp_valid_p0),
      .gm_ijp_target_p0(gm_ijp_target_p0),
      .gm_lp_way_ovr_p0(gm_iag_lp_way_ovr),
      .gm_lp_way_dir_p0(gm_lp_way_dir_p0),
      .gm_lp_way_meta_p0(gm_iag_lp_way_meta),
      .gm_iag_lp_fresh_q(gm_iag_lp_fresh_q),
      .gm_iag_lp_ovr_q(gm_iag_lp_ovr_q),
      .gm_iag_lp_dir_q(gm_iag_lp_dir_q),
      .gm_iag_lp_meta_q(gm_iag_lp_meta_q),
      .gm_iag_way_hit(gm_iag_way_hit),
      .gm_iag_pick(gm_iag_pick),
      .gm_iag_lp_way_dinfo_valid(gm_iag_lp_way_dinfo_valid),
      .gm_iag_lp_way_dinfo(gm_iag_lp_way_dinfo),
      .gm_iag_lp_sel(gm_iag_lp_sel),
      .gm_iag_sel_exit(gm_iag_sel_exit),
      .gm_iag_sel_next(gm_iag_sel_next),
      .gm_iag_sel_fall_line(gm_iag_sel_fall_line),
      .gm_iag_sel_target_end(gm_iag_sel_target_end),
      .gm_iag_sel_ras_op(gm_iag_sel_ras_op),
      .gm_iag_sel_push(gm_iag_sel_push),
      .gm_iag_sel_hist_valid(gm_iag_sel_hist_valid),
      .gm_iag_sel_hist_taken(gm_iag_sel_hist_taken),
      .gm_iag_sel_dinfo(gm_iag_sel_dinfo),
      .gm_iag_dinfo_valid(gm_iag_dinfo_valid),
      .gm_iag_rec_dinfo(gm_iag_rec_dinfo),
      .gm_iag_dir(gm_iag_dir),
      .gm_iag_target0(gm_iag_target0),
      .gm_iag_target1(gm_iag_target1),
      .gm_iag_entry_valid(gm_iag_entry_valid),
      .gm_iag_ways(gm_iag_ways),
      .gm_iag_next_ftdi_valid(gm_iag_next_ftdi_valid),
      .gm_iag_next_ftdi(gm_iag_next_ftdi),
      .gm_iag_next_way(gm_iag_next_way),
      .gm_iag_next_reach(gm_iag_next_reach),
      .gm_iag_next_dsrc(gm_iag_next_dsrc),
      .gm_iag_lp_ovr(gm_iag_lp_ovr),
      .gm_iag_lp_dir(gm_iag_lp_dir),
      .gm_iag_lp_meta(gm_iag_lp_meta)
  );

  assign gm_iag_noent = gm_iag_pick[2] && gm_iag_en_btb;

  // end of the address space
  // Bare and machine mode addresses have no bits above the 56 kept here, so the carry out of the
  // last line and a direct target that wraps around either end are detected beside the adders, and
  // the block after them is checked and faulted. Translated addresses keep the carry out of bit 38
  // or 47 in the 56 bits, and a direct target that wraps there is the address RISC-V computes.
  wire gm_iag_bare;
  wire gm_iag_next_end;

  assign gm_iag_bare = (gm_cfg_owner[GM_OWNER_W-1:GM_CTX_W] == GM_PRIV_M) ||
      (gm_cfg_mode == GM_MODE_BARE);
  assign gm_iag_next_end = gm_iag_bare &&
      (((&gm_iag_pc_q[GM_VA_W-1:6]) && gm_iag_sel_fall_line) || gm_iag_sel_target_end);

  // selection results read by the testbench only
  wire gm_iag_unused;
  assign gm_iag_unused = ^{gm_iag_sel_dinfo, gm_iag_noent, gm_iag_way_hit, gm_iag_pick[0]};

  // the canonical check of a target has a cycle of its own, so it stays off the advance path
  wire gm_iag_ready;

  assign gm_iag_ready = gm_iag_has_entry && !gm_iag_fault_q && !gm_iag_stop_q && !gm_iag_check_q;

  // redirect requests
  wire gm_iag_win_valid;
  wire [GM_RDR_W-1:0] gm_iag_win_kind;
  wire [FTQ_IDX_W-1:0] gm_iag_win_idx;
  wire gm_iag_port_req;
  wire gm_iag_win_slot;
  wire gm_iag_win_taken;
  wire gm_iag_win_quick;
  wire gm_iag_win_end;
  wire gm_iag_win_serial;
  wire [GM_HW_OFF_W-1:0] gm_iag_win_offset;
  wire [GM_VA_W-1:0] gm_iag_win_pc;
  wire [GM_VA_W-1:0] gm_iag_win_after;
  wire [3:0] gm_iag_win_pick;
  wire [FTQ_IDX_W-1:0] gm_iag_mf_idx;
  wire gm_iag_req_valid_q;
  wire [GM_RDR_W-1:0] gm_iag_req_kind_q;
  wire [FTQ_IDX_W-1:0] gm_iag_req_idx_q;
  wire [GM_HW_OFF_W-1:0] gm_iag_req_offset_q;
  wire gm_iag_req_slot_q;
  wire gm_iag_req_taken_q;
  wire gm_iag_req_rest_q;
  wire [GM_HW_OFF_W-1:0] gm_iag_req_rest_offset_q;
  wire [GM_XLEN-1:0] gm_iag_req_target_q;
  wire [GM_DINFO_W-1:0] gm_iag_req_dinfo_q;
  wire [GM_VA_W-1:0] gm_iag_req_target0_q;
  wire [GM_VA_W-1:0] gm_iag_req_target1_q;
  wire gm_iag_fast_q;
  wire gm_iag_fast_entry_q;
  wire [GM_VA_W-1:0] gm_iag_fast_pc_q;

  gm_iag_rdrq #(
      .FTQ_IDX_W(FTQ_IDX_W)
  ) u_rdrq (
      .clk(clk),
      .rst_n(rst_n),
      .gm_ftq_head_idx(gm_ftq_head_idx),
      .gm_ifu_res_valid(gm_ifu_res_valid),
      .gm_ifu_res_ftq_idx(gm_ifu_res_ftq_idx),
      .gm_ifu_res_offset(gm_ifu_res_offset),
      .gm_ifu_res_slot(gm_ifu_res_slot),
      .gm_ifu_res_kind(gm_ifu_res_kind),
      .gm_ifu_res_taken(gm_ifu_res_taken),
      .gm_ifu_res_target(gm_ifu_res_target),
      .gm_ftq_res_pc(gm_ftq_res_pc),
      .gm_ifu_ser_valid(gm_ifu_ser_valid),
      .gm_ifu_ser_ftq_idx(gm_ifu_ser_ftq_idx),
      .gm_ifu_ser_offset(gm_ifu_ser_offset),
      .gm_ifu_ser_pc(gm_ifu_ser_pc),
      .gm_cfg_ser_warm(gm_cfg_ser_warm),
      .gm_cfg_mode(gm_cfg_mode),
      .gm_cfg_priv(gm_cfg_owner[GM_OWNER_W-1:GM_CTX_W]),
      .gm_align_mf_valid(gm_align_mf_valid),
      .gm_align_mf_ftq_idx(gm_align_mf_ftq_idx),
      .gm_align_mf_offset(gm_align_mf_offset),
      .gm_align_mf_dinfo(gm_align_mf_dinfo),
      .gm_align_mf_target0(gm_align_mf_target0),
      .gm_align_mf_target1(gm_align_mf_target1),
      .gm_ifu_dec_valid(gm_ifu_dec_valid),
      .gm_ifu_dec_ready(gm_ifu_dec_ready),
      .gm_iag_win_valid(gm_iag_win_valid),
      .gm_iag_win_kind(gm_iag_win_kind),
      .gm_iag_win_idx(gm_iag_win_idx),
      .gm_iag_port_req(gm_iag_port_req),
      .gm_iag_win_slot(gm_iag_win_slot),
      .gm_iag_win_taken(gm_iag_win_taken),
      .gm_iag_win_quick(gm_iag_win_quick),
      .gm_iag_win_end(gm_iag_win_end),
      .gm_iag_win_serial(gm_iag_win_serial),
      .gm_iag_win_offset(gm_iag_win_offset),
      .gm_iag_win_pc(gm_iag_win_pc),
      .gm_iag_win_after(gm_iag_win_after),
      .gm_iag_win_pick(gm_iag_win_pick),
      .gm_iag_mf_idx(gm_iag_mf_idx),
      .gm_iag_req_valid_q(gm_iag_req_valid_q),
      .gm_iag_req_kind_q(gm_iag_req_kind_q),
      .gm_iag_req_idx_q(gm_iag_req_idx_q),
      .gm_iag_req_offset_q(gm_iag_req_offset_q),
      .gm_iag_req_slot_q(gm_iag_req_slot_q),
      .gm_iag_req_taken_q(gm_iag_req_taken_q),
      .gm_iag_req_rest_q(gm_iag_req_rest_q),
      .gm_iag_req_rest_offset_q(gm_iag_req_rest_offset_q),
      .gm_iag_req_target_q(gm_iag_req_target_q),
      .gm_iag_req_dinfo_q(gm_iag_req_dinfo_q),
      .gm_iag_req_target0_q(gm_iag_req_target0_q),
      .gm_iag_req_target1_q(gm_iag_req_target1_q),
      .gm_iag_fast_q(gm_iag_fast_q),
      .gm_iag_fast_entry_q(gm_iag_fast_entry_q),
      .gm_iag_fast_pc_q(gm_iag_fast_pc_q)
  );

  // the registered winner is applied
  wire gm_iag_rdr_any;
  wire gm_iag_ser_wins;
  wire gm_iag_rdr_restart;
  wire gm_iag_is_mispred;
  wire gm_iag_is_misfetch;
  wire gm_iag_is_refetch;
  wire [FTQ_IDX_W-1:0] gm_iag_m;

  assign gm_iag_rdr_any = gm_iag_req_valid_q && !gm_iag_boot_q;
  assign gm_iag_ser_wins = gm_iag_rdr_any && (gm_iag_req_kind_q == GM_RDR_SERIAL);
  assign gm_iag_is_mispred = gm_iag_rdr_any && (gm_iag_req_kind_q == GM_RDR_MISPRED);
  assign gm_iag_is_misfetch = gm_iag_rdr_any && (gm_iag_req_kind_q == GM_RDR_MISFETCH);
  assign gm_iag_is_refetch = gm_iag_rdr_any && (gm_iag_req_kind_q == GM_RDR_REFETCH);
  assign gm_iag_rdr_restart = gm_iag_rdr_any && !gm_iag_is_refetch;
  assign gm_iag_m = gm_iag_req_idx_q;
  assign gm_iag_ftq_rd_idx = gm_iag_req_idx_q;
  assign gm_iag_ser_accept = gm_iag_ser_wins;

  // corrected block at the arbitration edge
  // A mispredict that leaves no rest of its block has the corrected block's address in the
  // arbitration cycle, and the rest of that block's state comes from values kept per FTQ entry at
  // the port's index. The block then enters final selection at the next edge and is selected in
  // the repair cycle from the checkpoint output. A redirect of the block still in the register,
  // and a return's new target, keep the repair-cycle load. A fault block that has written its
  // record is still in the register, because the stack and the history take its live state only
  // in the repair cycle and its own row was never written.
  wire gm_iag_win_held;
  wire gm_iag_win_restart;
  wire [FTQ_IDX_W-1:0] gm_iag_win_next;
  wire [GM_TYPE_W-1:0] gm_iag_win_type1;
  wire gm_iag_win_ret;
  wire gm_iag_win_call;
  wire gm_iag_win_cond1;
  wire gm_iag_x_early;
  wire [GM_EXIT_W-1:0] gm_iag_early_exit;
  wire [GM_DSRC_W-1:0] gm_iag_early_dsrc;
  reg gm_iag_early_q;
  reg [1:0] gm_iag_early_cnt_q;
  reg [1:0] gm_iag_early_bits_q;
  wire gm_iag_rdr_late;
  wire gm_iag_win_ret_taken;

  assign gm_iag_ftq_pre_idx = gm_iag_win_idx;
  assign gm_iag_win_held = gm_iag_has_entry && (gm_iag_win_idx == gm_iag_idx_q);
  assign gm_iag_win_restart = gm_iag_win_valid && (gm_iag_win_kind != GM_RDR_REFETCH);
  assign gm_iag_win_next = idx_inc(gm_iag_win_idx);
  assign gm_iag_win_type1 = gm_ftq_pre_slot1[GM_SLOT_TYPE_LSB+:GM_TYPE_W];
  assign gm_iag_win_ret = gm_ftq_pre_slot1[GM_SLOT_VALID_BIT] && (gm_iag_win_type1 == GM_TYPE_RET);
  assign gm_iag_win_call = gm_ftq_pre_slot1[GM_SLOT_VALID_BIT] &&
      ((gm_iag_win_type1 == GM_TYPE_CALL) || (gm_iag_win_type1 == GM_TYPE_ICALL));
  assign gm_iag_win_cond1 = gm_ftq_pre_slot1[GM_SLOT_VALID_BIT] &&
      (gm_iag_win_type1 == GM_TYPE_COND);
  assign gm_iag_x_early = gm_iag_win_quick && !gm_iag_win_held && !gm_iag_boot_q;
  assign gm_iag_win_ret_taken = !gm_iag_win_serial && gm_iag_win_taken && gm_iag_win_slot &&
      gm_iag_win_ret;

  assign gm_iag_early_exit = (gm_iag_win_serial || !gm_iag_win_taken) ? GM_EXIT_FALL :
      gm_iag_win_slot ? GM_EXIT_SLOT1 : GM_EXIT_SLOT0;
  assign gm_iag_early_dsrc = gm_iag_win_ret_taken ? GM_DSRC_RET :
      (gm_iag_win_serial || gm_iag_win_taken) ? GM_DSRC_OWN :
      gm_ftq_pre_ftdi_valid ? GM_DSRC_FTSUCC : GM_DSRC_TWO;

  // conditional slots ahead of a serializing instruction fell through
  wire [1:0] gm_iag_ser_conds;

  assign gm_iag_ser_conds[0] = gm_ftq_pre_slot0[GM_SLOT_VALID_BIT] &&
      (gm_ftq_pre_slot0[GM_SLOT_TYPE_LSB+:GM_TYPE_W] == GM_TYPE_COND) &&
      (gm_ftq_pre_slot0[GM_SLOT_OFF_LSB+:GM_HW_OFF_W] < gm_iag_win_offset);
  assign gm_iag_ser_conds[1] = gm_iag_win_cond1 &&
      (gm_ftq_pre_slot1[GM_SLOT_OFF_LSB+:GM_HW_OFF_W] < gm_iag_win_offset);

  // stack: restored at the arbitration edge, with the push of a call that now is taken
  assign gm_iag_ras_early = gm_iag_x_early;
  assign gm_iag_ras_early_idx = gm_iag_win_idx;
  assign gm_iag_ras_early_op = gm_iag_win_ret_taken ? GM_RAS_POP :
      (!gm_iag_win_serial && gm_iag_win_taken && gm_iag_win_slot && gm_iag_win_call) ?
      GM_RAS_PUSH : GM_RAS_NONE;
  assign gm_iag_ras_early_push_pc = gm_iag_win_after;

  // history bits of the corrected block, for the repair cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_iag_early_q <= 1'b0;
      gm_iag_early_cnt_q <= 2'd0;
      gm_iag_early_bits_q <= 2'd0;
    end else begin
      gm_iag_early_q <= gm_iag_x_early;
      if (gm_iag_x_early && gm_iag_win_serial) begin
        gm_iag_early_cnt_q  <= {1'b0, gm_iag_ser_conds[0]} + {1'b0, gm_iag_ser_conds[1]};
        gm_iag_early_bits_q <= 2'b00;
      end else if (gm_iag_x_early) begin
        gm_iag_early_cnt_q  <= (!gm_iag_win_slot || gm_iag_win_cond1) ? 2'd1 : 2'd0;
        gm_iag_early_bits_q <= {1'b0, gm_iag_win_taken && (!gm_iag_win_slot || gm_iag_win_cond1)};
      end
    end
  end

  assign gm_iag_rdr_early = gm_iag_rdr_any && gm_iag_early_q;
  assign gm_iag_lp_hold   = gm_iag_rdr_early;
  assign gm_iag_rdr_late  = gm_iag_rdr_restart && !gm_iag_early_q;

  // read stages kept per FTQ entry
  // The reads for the positions behind the corrected block are indexed from B(m) and older state,
  // so they are presented again in the arbitration cycle from the read stages that stood when
  // row m was taken. A row not written yet is still in the live stages, which then simply hold.
  localparam integer AHEAD_W = GM_CBP_AHEAD_W + GM_BTB_AHEAD_W + GM_IJP_AHEAD_W + GM_DIP_AHEAD_W;

  reg [AHEAD_W-1:0] gm_iag_ahead_q[0:FTQ_ENTRIES-1];
  wire [AHEAD_W-1:0] gm_iag_ahead_live;
  wire [AHEAD_W-1:0] gm_iag_ahead_rd;
  wire [GM_CBP_AHEAD_W-1:0] gm_iag_ahead_cbp_live;

  genvar at;
  generate
    for (at = 0; at < GM_CBP_TABLES; at = at + 1) begin : g_ahead_cbp
      assign gm_iag_ahead_cbp_live[at*GM_CBP_TS3_W+:GM_CBP_TS3_W] =
          gm_cbp_snap_p0[GM_CBP_SNAP_T_LSB+at*GM_CBP_TSNAP_W+:GM_CBP_TS3_W];
    end
  endgenerate

  assign gm_iag_ahead_cbp_live[GM_CBP_AHEAD_B_LSB+:GM_CBP_BS3_W] =
      gm_cbp_snap_p0[GM_CBP_SNAP_B_LSB+:GM_CBP_BS3_W];
  assign gm_iag_ahead_cbp_live[GM_CBP_AHEAD_V_BIT] = gm_cbp_snap_p0[GM_CBP_SNAP_V_LSB];
  assign gm_iag_ahead_live = {
    gm_dip_snap_p0[GM_DIP_S_RD_IDX_LSB+:GM_DIP_AHEAD_W],
    gm_ijp_snap_p0[GM_IJP_SNAP_V_LSB],
    gm_ijp_snap_p0[GM_IJP_SNAP_S2_LSB+:GM_IJP_S2_W],
    gm_btb_snap_p0[GM_BTB_S_RD_ROW_LSB+:GM_BTB_AHEAD_W],
    gm_iag_ahead_cbp_live
  };

  integer ae;
  always @(posedge clk) begin
    for (ae = 0; ae < FTQ_ENTRIES; ae = ae + 1) begin
      if (gm_iag_row_pend_q && (gm_iag_prev_idx_q == ae[FTQ_IDX_W-1:0])) begin
        gm_iag_ahead_q[ae] <= gm_iag_ahead_live;
      end
    end
  end

  // Each candidate's copy is read by its own index beside the arbitration, and the winner only
  // picks one of the four, which keeps the port-to-port path of the unit short.
  wire [AHEAD_W-1:0] gm_iag_ahead_l0;
  wire [AHEAD_W-1:0] gm_iag_ahead_l1;
  wire [AHEAD_W-1:0] gm_iag_ahead_mf;
  wire [AHEAD_W-1:0] gm_iag_ahead_ser;

  assign gm_iag_ahead_l0 = gm_iag_ahead_q[gm_ifu_res_ftq_idx[0+:FTQ_IDX_W]];
  assign gm_iag_ahead_l1 = gm_iag_ahead_q[gm_ifu_res_ftq_idx[FTQ_IDX_W+:FTQ_IDX_W]];
  assign gm_iag_ahead_mf = gm_iag_ahead_q[gm_iag_mf_idx];
  assign gm_iag_ahead_ser = gm_iag_ahead_q[gm_ifu_ser_ftq_idx];
  assign gm_iag_ahead_rd = ({AHEAD_W{gm_iag_win_pick[0]}} & gm_iag_ahead_l0) |
      ({AHEAD_W{gm_iag_win_pick[1]}} & gm_iag_ahead_l1) |
      ({AHEAD_W{gm_iag_win_pick[2]}} & gm_iag_ahead_mf) |
      ({AHEAD_W{gm_iag_win_pick[3]}} & gm_iag_ahead_ser);
  assign gm_iag_ahead_p0 = gm_iag_win_restart && !gm_iag_win_held &&
      !(gm_iag_row_pend_q && (gm_iag_prev_idx_q == gm_iag_win_idx));
  assign gm_iag_ahead_cbp = gm_iag_ahead_rd[0+:GM_CBP_AHEAD_W];
  assign gm_iag_ahead_btb = gm_iag_ahead_rd[GM_CBP_AHEAD_W+:GM_BTB_AHEAD_W];
  assign gm_iag_ahead_ijp = gm_iag_ahead_rd[GM_CBP_AHEAD_W+GM_BTB_AHEAD_W+:GM_IJP_AHEAD_W];
  assign gm_iag_ahead_dip = gm_iag_ahead_rd[AHEAD_W-GM_DIP_AHEAD_W+:GM_DIP_AHEAD_W];

  // fetch-side squash
  // The fetch side is squashed in the arbitration cycle, so the corrected block can be fetched
  // in the next one. A misfetched block stays in the check stage, and its entry's record is
  // marked unsettled until the repair rewrites it.
  assign gm_iag_sq_valid = gm_iag_win_valid;
  assign gm_iag_sq_kind = gm_iag_win_kind;
  assign gm_iag_sq_ftq_idx = gm_iag_win_idx;

  // record of the block in the register
  reg  [  GM_FR_W-1:0] gm_iag_rec;
  wire [GM_DSRC_W-1:0] gm_iag_dsrc_eff;

  assign gm_iag_dsrc_eff = gm_iag_dinfo_valid ? gm_iag_dsrc_q : GM_DSRC_NONE;

  always @(*) begin
    gm_iag_rec = {GM_FR_W{1'b0}};
    gm_iag_rec[GM_FR_PC_LSB+:GM_VA_W] = gm_iag_pc_q;
    gm_iag_rec[GM_FR_DINFO_LSB+:GM_DINFO_W] = gm_iag_rec_dinfo;
    gm_iag_rec[GM_FR_DSRC_LSB+:GM_DSRC_W] = gm_iag_dsrc_eff;
    gm_iag_rec[GM_FR_TAKEN_LSB+:2] = gm_iag_dir;
    gm_iag_rec[GM_FR_TGT0_LSB+:GM_VA_W] = gm_iag_target0;
    gm_iag_rec[GM_FR_TGT1_LSB+:GM_VA_W] = gm_iag_target1;
    gm_iag_rec[GM_FR_TGTV_LSB+:2] = {2{gm_iag_entry_valid}};
    gm_iag_rec[GM_FR_IJP_LSB+:GM_VA_W] = gm_ijp_target_p0;
    gm_iag_rec[GM_FR_IJPV_BIT] = gm_ijp_valid_p0 && gm_iag_en_ijp;
    gm_iag_rec[GM_FR_RAS_LSB+:GM_VA_W] = gm_ras_top_p0;
    gm_iag_rec[GM_FR_WAYS_LSB+:3] = gm_iag_ways;
    gm_iag_rec[GM_FR_BTBHIT_LSB+:2] = gm_btb_hit_p0 & {2{gm_iag_en_btb}};
    gm_iag_rec[GM_FR_FTDI_LSB+:GM_DINFO_W] = gm_iag_next_ftdi;
    gm_iag_rec[GM_FR_FTDIV_BIT] = gm_iag_next_ftdi_valid;
    gm_iag_rec[GM_FR_EXIT_LSB+:GM_EXIT_W] = gm_iag_sel_exit;
    gm_iag_rec[GM_FR_OWNER_LSB+:GM_OWNER_W] = gm_cfg_owner;
    gm_iag_rec[GM_FR_FAULT_BIT] = 1'b0;
    gm_iag_rec[GM_FR_REACH_LSB+:GM_REACH_W] = gm_iag_reach_q;
    gm_iag_rec[GM_FR_POLICY_BIT] = gm_cfg_policy;
    gm_iag_rec[GM_FR_CBPM_LSB+:GM_CBP_META_W] = gm_cbp_meta_p0;
    gm_iag_rec[GM_FR_BTBM_LSB+:GM_BTB_META_W] = gm_btb_meta_p0;
    gm_iag_rec[GM_FR_IJPM_LSB+:GM_IJP_META_W] = gm_ijp_meta_p0;
    gm_iag_rec[GM_FR_DIPM_LSB+:GM_DIP_META_W] = gm_dip_meta_p0;
    gm_iag_rec[GM_FR_LPM_LSB+:GM_LP_META_W] = gm_iag_lp_meta;
  end

  // fault record: no prediction, fetched as an exception
  reg [GM_FR_W-1:0] gm_iag_fault_rec;

  always @(*) begin
    gm_iag_fault_rec = {GM_FR_W{1'b0}};
    gm_iag_fault_rec[GM_FR_PC_LSB+:GM_VA_W] = gm_iag_pc_q;
    gm_iag_fault_rec[GM_FR_DSRC_LSB+:GM_DSRC_W] = GM_DSRC_NONE;
    gm_iag_fault_rec[GM_FR_EXIT_LSB+:GM_EXIT_W] = GM_EXIT_FALL;
    gm_iag_fault_rec[GM_FR_NEXT_LSB+:GM_VA_W] = gm_iag_pc_q;
    gm_iag_fault_rec[GM_FR_OWNER_LSB+:GM_OWNER_W] = gm_cfg_owner;
    gm_iag_fault_rec[GM_FR_FAULT_BIT] = 1'b1;
    gm_iag_fault_rec[GM_FR_REACH_LSB+:GM_REACH_W] = gm_iag_reach_q;
    gm_iag_fault_rec[GM_FR_POLICY_BIT] = gm_cfg_policy;
  end

  // repair of entry m and its successor X
  wire gm_iag_live_sel;
  wire [FTQ_IDX_W-1:0] gm_iag_m_next;
  wire [GM_FR_W-1:0] gm_iag_fix_rec;
  wire gm_iag_x_free;
  wire gm_iag_x_check;
  wire gm_iag_x_end;
  wire [GM_VA_W-1:0] gm_iag_x_pc;
  wire [GM_VA_W-1:0] gm_iag_x_ret_pc;
  wire gm_iag_x_way;
  wire [GM_REACH_W-1:0] gm_iag_x_reach;
  wire [GM_DSRC_W-1:0] gm_iag_x_dsrc;
  wire gm_iag_x_ftdi_valid;
  wire [GM_DINFO_W-1:0] gm_iag_x_ftdi;
  wire [1:0] gm_iag_fix_lp_reach;
  wire [1:0] gm_iag_fix_lp_taken;
  wire [1:0] gm_iag_fix_hist_cnt;
  wire [1:0] gm_iag_fix_hist_bits;

  assign gm_iag_live_sel = (gm_iag_m == gm_iag_idx_q) && gm_iag_has_entry;

  gm_iag_repair #(
      .FTQ_ENTRIES(FTQ_ENTRIES),
      .FTQ_IDX_W  (FTQ_IDX_W)
  ) u_repair (
      .gm_iag_en_ras(gm_iag_en_ras),
      .gm_iag_bare(gm_iag_bare),
      .gm_ras_rdr_valid(gm_ras_rdr_valid),
      .gm_iag_ser_wins(gm_iag_ser_wins),
      .gm_iag_is_mispred(gm_iag_is_mispred),
      .gm_iag_is_misfetch(gm_iag_is_misfetch),
      .gm_iag_is_refetch(gm_iag_is_refetch),
      .gm_iag_m(gm_iag_m),
      .gm_iag_req_offset_q(gm_iag_req_offset_q),
      .gm_iag_req_slot_q(gm_iag_req_slot_q),
      .gm_iag_req_taken_q(gm_iag_req_taken_q),
      .gm_iag_req_rest_q(gm_iag_req_rest_q),
      .gm_iag_req_rest_offset_q(gm_iag_req_rest_offset_q),
      .gm_iag_req_target_q(gm_iag_req_target_q[GM_VA_W-1:0]),
      .gm_iag_req_dinfo_q(gm_iag_req_dinfo_q),
      .gm_iag_req_target0_q(gm_iag_req_target0_q),
      .gm_iag_req_target1_q(gm_iag_req_target1_q),
      .gm_cfg_ser_cold(gm_cfg_ser_cold),
      .gm_cfg_ser_offset(gm_cfg_ser_offset),
      .gm_cfg_ser_pc(gm_cfg_ser_pc[GM_VA_W-1:0]),
      .gm_ftq_head_idx(gm_ftq_head_idx),
      .gm_ftq_rd_rec(gm_ftq_rd_rec),
      .gm_ftq_rd_fix_dinfo(gm_ftq_rd_fix_dinfo),
      .gm_ftq_rd_fix_target0(gm_ftq_rd_fix_target0),
      .gm_ftq_rd_fix_target1(gm_ftq_rd_fix_target1),
      .gm_ftq_rd_fix_dir_valid(gm_ftq_rd_fix_dir_valid),
      .gm_ftq_rd_res_taken(gm_ftq_rd_res_taken),
      .gm_ftq_rd_res_valid(gm_ftq_rd_res_valid),
      .gm_iag_m_next(gm_iag_m_next),
      .gm_iag_fix_rec(gm_iag_fix_rec),
      .gm_iag_rdr_slot(gm_iag_rdr_slot),
      .gm_iag_rdr_offset(gm_iag_rdr_offset),
      .gm_iag_rdr_hist_cnt(gm_iag_fix_hist_cnt),
      .gm_iag_rdr_hist_bits(gm_iag_fix_hist_bits),
      .gm_iag_rdr_ras_op(gm_iag_rdr_ras_op),
      .gm_iag_rdr_ras_push_pc(gm_iag_rdr_ras_push_pc),
      .gm_iag_rdr_fetch_idx(gm_iag_rdr_fetch_idx),
      .gm_iag_rdr_fetch_offset(gm_iag_rdr_fetch_offset),
      .gm_iag_x_free(gm_iag_x_free),
      .gm_iag_x_check(gm_iag_x_check),
      .gm_iag_x_end(gm_iag_x_end),
      .gm_iag_x_pc(gm_iag_x_pc),
      .gm_iag_x_ret_pc(gm_iag_x_ret_pc),
      .gm_iag_x_way(gm_iag_x_way),
      .gm_iag_x_reach(gm_iag_x_reach),
      .gm_iag_x_dsrc(gm_iag_x_dsrc),
      .gm_iag_x_ftdi_valid(gm_iag_x_ftdi_valid),
      .gm_iag_x_ftdi(gm_iag_x_ftdi),
      .gm_iag_fix_lp_reach(gm_iag_fix_lp_reach),
      .gm_iag_fix_lp_taken(gm_iag_fix_lp_taken),
      .gm_iag_fix_lp_look(gm_iag_lp_fix_look),
      .gm_iag_fix_lp_look_off(gm_iag_lp_fix_look_off),
      .gm_iag_fix_lp_look_reach(gm_iag_lp_fix_look_reach),
      .gm_iag_fix_lp_look_taken(gm_iag_lp_fix_look_taken),
      .gm_lp_fix_found_meta(gm_lp_fix_found_meta),
      .gm_lp_fix_found_ovr(gm_lp_fix_found_ovr),
      .gm_lp_fix_found_dir(gm_lp_fix_found_dir)
  );

  wire gm_iag_cold;

  assign gm_iag_cold = gm_iag_ser_wins && gm_cfg_ser_cold;
  assign gm_iag_rdr_valid = gm_iag_rdr_any;
  assign gm_iag_rdr_kind = gm_iag_req_kind_q;
  assign gm_iag_rdr_ftq_idx = gm_iag_m;
  assign gm_iag_rdr_cold = gm_iag_cold;
  assign gm_iag_rdr_check = gm_iag_x_check;
  assign gm_iag_rdr_hist_cnt = gm_iag_early_q ? gm_iag_early_cnt_q : gm_iag_fix_hist_cnt;
  assign gm_iag_rdr_hist_bits = gm_iag_early_q ? gm_iag_early_bits_q : gm_iag_fix_hist_bits;

  // training steals wait out the restart
  // A table that takes the prediction's port stalls final selection, so an urgent training
  // record waits from the repair cycle until the fifth block after a restart is selected. A
  // refetch opens the same window, because its blocks can catch up with final selection. The wait is at most RESTART_QUIET cycles per redirect, so training still drains
  // between them.
  reg [2:0] gm_iag_quiet_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_iag_quiet_q <= 3'd0;
    end else if (gm_iag_win_valid) begin
      gm_iag_quiet_q <= RESTART_QUIET;
    end else if (gm_iag_quiet_q != 3'd0) begin
      gm_iag_quiet_q <= gm_iag_quiet_q - 1'b1;
    end
  end

  // Redirects that follow each other within the window would hold an urgent queue back for good,
  // and a queue that never drains keeps the tables cold. An urgent queue held back for
  // RESTART_HELD cycles in a row therefore steals in the last two cycles of a window, which keeps
  // the steal behind the selection of the corrected block's fourth successor.
  reg [3:0] gm_iag_held_q;
  wire gm_iag_trn_masked;
  wire gm_iag_trn_force;

  assign gm_iag_trn_masked = (gm_iag_quiet_q != 3'd0) || gm_iag_port_req;
  assign gm_iag_trn_force = (gm_iag_held_q == RESTART_HELD) && !gm_iag_port_req &&
      (gm_iag_quiet_q <= 3'd2);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_iag_held_q <= 4'd0;
    end else if (!gm_ghm_trn_urgent || !gm_iag_trn_masked || gm_iag_trn_force) begin
      gm_iag_held_q <= 4'd0;
    end else if (gm_iag_held_q != RESTART_HELD) begin
      gm_iag_held_q <= gm_iag_held_q + 1'b1;
    end
  end

  assign gm_iag_trn_urgent = gm_ghm_trn_urgent && (!gm_iag_trn_masked || gm_iag_trn_force);

  // restart fetch in the repair cycle
  // The block after a restart is fetched from the registered request while X is selected. X's
  // own entry must be free, or X waits in the final-selection register and is fetched from there.
  assign gm_iag_fast_valid = gm_iag_rdr_any && gm_iag_fast_q && !gm_iag_cold &&
      (gm_iag_fast_entry_q || gm_iag_x_free);
  assign gm_iag_fast_pc = gm_iag_fast_entry_q ? gm_ftq_rd_rec[GM_FR_PC_LSB+:GM_VA_W] :
      gm_iag_fast_pc_q;

  // advance
  wire gm_iag_fault_write;

  assign gm_iag_adv_p0 = gm_iag_ready && gm_ftq_room_p0 && !gm_iag_stall &&
      !(gm_iag_req_valid_q && !gm_iag_early_q) && !gm_iag_port_req;
  assign gm_iag_fault_write = gm_iag_has_entry && gm_iag_fault_q && !gm_iag_stop_q &&
      !gm_iag_rdr_restart;

  assign gm_iag_hist_cnt_p0 = {1'b0, gm_iag_sel_hist_valid[0]} + {1'b0, gm_iag_sel_hist_valid[1]};
  assign gm_iag_hist_bits_p0 = gm_iag_sel_hist_valid[0] ?
      {gm_iag_sel_hist_valid[1] && gm_iag_sel_hist_taken[1], gm_iag_sel_hist_taken[0]} :
      {1'b0, gm_iag_sel_hist_valid[1] && gm_iag_sel_hist_taken[1]};
  assign gm_iag_ras_op_p0 = gm_iag_sel_ras_op;
  assign gm_iag_ras_push_pc_p0 = gm_iag_sel_push;

  // loop predictor speculative update
  // The catch-up advance of a block that never left the register is not an advance, so it does
  // not count. The loop predictor updates from its live lookup, so a block that waited updates
  // only the entries that it hit in its first lookup and still hits in the same way (the set
  // follows from the address).
  wire [1:0] gm_iag_lp_live_hit;
  wire [1:0] gm_iag_lp_still;

  assign gm_iag_lp_live_hit = gm_iag_pick[1] ? gm_lp_way_hit_p0[3:2] : gm_lp_way_hit_p0[1:0];

  genvar ls;
  generate
    for (ls = 0; ls < 2; ls = ls + 1) begin : g_lp_still
      wire [GM_LP_WAY_W-1:0] gm_iag_lp_live_way;

      assign gm_iag_lp_live_way = gm_iag_pick[1] ?
          gm_lp_way_meta_p0[GM_LP_META_W+ls*GM_LP_MS_W+GM_LP_MS_WAY_LSB+:GM_LP_WAY_W] :
          gm_lp_way_meta_p0[ls*GM_LP_MS_W+GM_LP_MS_WAY_LSB+:GM_LP_WAY_W];
      assign gm_iag_lp_still[ls] = gm_iag_lp_fresh_q ||
          (gm_iag_lp_meta_q[ls*GM_LP_MS_W+GM_LP_MS_HIT_BIT] && gm_iag_lp_live_hit[ls] &&
           (gm_iag_lp_meta_q[ls*GM_LP_MS_W+GM_LP_MS_WAY_LSB+:GM_LP_WAY_W] == gm_iag_lp_live_way));
    end
  endgenerate

  assign gm_iag_lp_adv   = gm_iag_adv_p0;
  assign gm_iag_lp_reach = gm_iag_sel_hist_valid & gm_iag_lp_still;
  assign gm_iag_lp_taken = gm_iag_sel_hist_taken;

  // ftq write: redirect rewrite, fault record or the block in the register
  // the record is written in every cycle the block waits, not only when it advances, because
  // the fetch side may take the block from the register and read its record two cycles later
  // A waiting block can be fetched, delivered and committed before it advances, and its writes
  // then stop so the freed entry stays free. With the head one past the block and room left, the
  // queue is empty rather than full.
  wire gm_iag_released;

  assign gm_iag_released = (gm_ftq_head_idx == idx_inc(gm_iag_idx_q)) && gm_ftq_room_p0;
  assign gm_iag_ftq_wr_p0 = gm_iag_rdr_late || gm_iag_fault_write ||
      (gm_iag_valid_p0 && !gm_iag_released);
  assign gm_iag_ftq_wr_idx_p0 = gm_iag_rdr_late ? gm_iag_m : gm_iag_idx_q;

  // The corrected block's successor writes its own record in the repair cycle, so entry m's
  // new exit and next address take a narrow port of their own.
  assign gm_iag_ftq_fix_wr = gm_iag_rdr_restart && gm_iag_early_q;
  assign gm_iag_ftq_fix_idx = gm_iag_m;
  assign gm_iag_ftq_fix_exit = gm_iag_fix_rec[GM_FR_EXIT_LSB+:GM_EXIT_W];
  assign gm_iag_ftq_fix_next = gm_iag_fix_rec[GM_FR_NEXT_LSB+:GM_VA_W];
  // record write selects
  wire gm_iag_wr_fix;
  wire gm_iag_wr_fault;
  wire gm_iag_wr_live;

  assign gm_iag_wr_fix   = gm_iag_rdr_late;
  assign gm_iag_wr_fault = !gm_iag_rdr_late && gm_iag_fault_q;
  assign gm_iag_wr_live  = !gm_iag_rdr_late && !gm_iag_fault_q;

  // The next address of the live record is merged here and chosen by the exit bits in the same
  // level. The record itself leaves that field clear.
  wire [GM_VA_W-1:0] gm_iag_live_next;

  assign gm_iag_live_next = {GM_VA_W{gm_iag_wr_live}} & gm_iag_sel_next;
  assign gm_iag_ftq_rec_p0 = ({GM_FR_W{gm_iag_wr_fix}} & gm_iag_fix_rec) |
      ({GM_FR_W{gm_iag_wr_fault}} & gm_iag_fault_rec) | ({GM_FR_W{gm_iag_wr_live}} & gm_iag_rec) |
      ({{(GM_FR_W - GM_FR_NEXT_LSB - GM_VA_W) {1'b0}}, gm_iag_live_next, {GM_FR_NEXT_LSB{1'b0}}});

  assign gm_iag_alloc_idx = gm_iag_rdr_restart ? (gm_iag_x_free ? idx_inc(
      gm_iag_m_next
  ) : gm_iag_m_next) : gm_iag_has_entry ? idx_inc(
      gm_iag_idx_q
  ) : gm_iag_idx_q;

  // checkpoint rows
  wire gm_iag_ckpt_rd;
  wire gm_iag_ckpt_wr;
  wire gm_iag_ckpt_written;
  wire gm_iag_ckpt_done;
  wire [SNAP_W-1:0] gm_iag_ckpt_rdata;
  wire [SNAP_W-1:0] gm_iag_snap;
  wire [SNAP_W-1:0] gm_iag_restore;
  wire [FTQ_IDX_W-1:0] gm_iag_next_idx;
  wire gm_iag_x_clr;
  wire gm_iag_take_clr;
  wire [FTQ_IDX_W-1:0] gm_iag_take_idx;

  // the row is read in the arbitration cycle, so the tables can load it with the repair
  assign gm_iag_ckpt_rd = gm_iag_win_valid && (gm_iag_win_kind != GM_RDR_REFETCH);
  assign gm_iag_ckpt_wr = gm_iag_row_pend_q;
  assign gm_iag_snap = {
    gm_lp_snap_p0, gm_dip_snap_p0, gm_ijp_snap_p0, gm_btb_snap_p0, gm_cbp_snap_p0
  };
  assign gm_iag_next_idx = idx_inc(gm_iag_idx_q);

  // row unwritten from the allocation of its entry
  // A redirect of the newest entry with the queue full leaves X waiting for the head's entry, and
  // the head's row still holds the head's checkpoint. X takes that entry, and its row is cleared,
  // only when the head has committed and the wait ends.
  assign gm_iag_x_clr = gm_iag_rdr_restart && gm_iag_x_free;
  assign gm_iag_take_clr = gm_iag_adv_p0 || (gm_iag_wait_q && (gm_ftq_head_idx != gm_iag_idx_q));
  assign gm_iag_take_idx = gm_iag_wait_q ? gm_iag_idx_q : gm_iag_next_idx;

  gm_iag_ckpt #(
      .FTQ_ENTRIES(FTQ_ENTRIES),
      .FTQ_IDX_W(FTQ_IDX_W),
      .SNAP_W(SNAP_W)
  ) u_ckpt (
      .clk(clk),
      .rst_n(rst_n),
      .gm_iag_ckpt_rd(gm_iag_ckpt_rd),
      .gm_iag_ckpt_rd_idx(gm_iag_win_idx),
      .gm_iag_ckpt_wr(gm_iag_ckpt_wr),
      .gm_iag_ckpt_wr_idx(gm_iag_prev_idx_q),
      .gm_iag_ckpt_wdata(gm_iag_snap),
      .gm_iag_ckpt_clr(gm_iag_x_clr),
      .gm_iag_ckpt_clr_idx(gm_iag_m_next),
      .gm_iag_ckpt_clr2(gm_iag_take_clr),
      .gm_iag_ckpt_clr2_idx(gm_iag_take_idx),
      .gm_iag_ckpt_written(gm_iag_ckpt_written),
      .gm_iag_ckpt_done(gm_iag_ckpt_done),
      .gm_iag_ckpt_rdata(gm_iag_ckpt_rdata)
  );

  // The tables hold in the arbitration and repair cycles, so when row m was not written yet their
  // live state is still that of row m.
  // A redirect of the block still in the final-selection register finds the tables one block short
  // of row m, because B(m) never advanced. They advance past B(m) in the repair cycle instead of
  // loading a row, and row m is written in the cycle after.
  wire gm_iag_catch_up;

  assign gm_iag_catch_up = gm_iag_rdr_restart && !gm_iag_cold && gm_iag_live_sel &&
      gm_iag_valid_p0 && !gm_iag_stall;

  // return-decode lookup outside a restore
  // A mispredicted return reads the return-decode table in its arbitration cycle with its
  // resolved target. A catch-up cycle loads X without a restore, so X's lookup is made here with
  // X's own address, unless a new redirect of that cycle squashes X.
  assign gm_iag_ret_early = (gm_iag_x_early && gm_iag_win_ret_taken) ||
      (gm_iag_catch_up && !gm_iag_win_valid);
  assign gm_iag_ret_early_pc = gm_iag_win_valid ? gm_iag_win_pc : gm_iag_x_ret_pc;
  assign gm_iag_tbl_adv_p0 = gm_iag_adv_p0 || gm_iag_catch_up;
  assign gm_iag_restore = gm_iag_live_q ? gm_iag_snap : gm_iag_ckpt_rdata;
  assign gm_iag_restore_p0 = gm_iag_rdr_restart && !gm_iag_cold && !gm_iag_catch_up;
  assign gm_iag_restore_cbp = gm_iag_restore[0+:GM_CBP_SNAP_W];
  assign gm_iag_restore_btb = gm_iag_restore[GM_CBP_SNAP_W+:GM_BTB_SNAP_W];
  assign gm_iag_restore_ijp = gm_iag_restore[GM_CBP_SNAP_W+GM_BTB_SNAP_W+:GM_IJP_SNAP_W];
  assign gm_iag_restore_dip = gm_iag_restore[TBL_SNAP_W-GM_DIP_SNAP_W+:GM_DIP_SNAP_W];

  // loop predictor counts and correction of B(m)
  // When B(m) never left the register its update was never made, so the live counts are
  // already those of row m and are not loaded. The correction is made for every restart.
  assign gm_iag_lp_load = gm_iag_rdr_restart && !gm_iag_live_sel;
  assign gm_iag_lp_counts = gm_iag_restore[TBL_SNAP_W+:GM_LP_SNAP_W];
  assign gm_iag_lp_fix = gm_iag_rdr_restart;
  assign gm_iag_lp_fix_meta = gm_ftq_rd_rec[GM_FR_LPM_LSB+:GM_LP_META_W];
  assign gm_iag_lp_fix_owner = gm_ftq_rd_rec[GM_FR_OWNER_LSB+:GM_OWNER_W];
  assign gm_iag_lp_fix_reach = gm_iag_fix_lp_reach;
  assign gm_iag_lp_fix_taken = gm_iag_fix_lp_taken;
  assign gm_iag_lp_fix_pc = gm_ftq_rd_rec[GM_FR_PC_LSB+:GM_VA_W];

  // the return table is read only for an X reached by a return
  assign gm_iag_restart_pc = gm_iag_early_q ? gm_ras_top_p0 : gm_iag_x_ret_pc;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_iag_lp_fresh_q <= 1'b1;
      gm_iag_lp_ovr_q   <= 2'b00;
      gm_iag_lp_dir_q   <= 2'b00;
      gm_iag_lp_meta_q  <= {GM_LP_META_W{1'b0}};
    end else begin
      gm_iag_lp_fresh_q <= gm_iag_boot_q || gm_iag_rdr_late || gm_iag_adv_p0 || gm_iag_x_early;
      if (gm_iag_lp_fresh_q) begin
        gm_iag_lp_ovr_q  <= gm_iag_lp_ovr;
        gm_iag_lp_dir_q  <= gm_iag_lp_dir;
        gm_iag_lp_meta_q <= gm_iag_lp_meta;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_iag_live_q <= 1'b0;
    end else if (gm_iag_ckpt_rd) begin
      gm_iag_live_q <= !gm_iag_ckpt_written;
    end
  end

  // address of a block that cannot be fetched
  // Every restart with a checked target records it, an early one too, because the aligner reads
  // the mark of the corrected exit from here. A block past either end of the space records its
  // whole address in its check cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_iag_bad_pc_q <= {GM_XLEN{1'b0}};
    end else if (gm_iag_rdr_restart && gm_iag_x_check) begin
      gm_iag_bad_pc_q <= gm_iag_ser_wins ? gm_cfg_ser_pc : gm_iag_req_target_q;
    end else if (gm_iag_check_q && gm_iag_end_q) begin
      gm_iag_bad_pc_q <= past_end(gm_iag_pc_q);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_iag_boot_q <= 1'b1;
      gm_iag_valid_q <= 1'b0;
      gm_iag_wait_q <= 1'b0;
      gm_iag_fault_q <= 1'b0;
      gm_iag_stop_q <= 1'b0;
      gm_iag_check_q <= 1'b0;
      gm_iag_end_q <= 1'b0;
      gm_iag_row_pend_q <= 1'b0;
      gm_iag_way_q <= 1'b0;
      gm_iag_ftdi_valid_q <= 1'b0;
      gm_iag_pc_q <= {GM_VA_W{1'b0}};
      gm_iag_idx_q <= {FTQ_IDX_W{1'b0}};
      gm_iag_prev_idx_q <= {FTQ_IDX_W{1'b0}};
      gm_iag_reach_q <= GM_REACH_RESTART;
      gm_iag_dsrc_q <= GM_DSRC_NONE;
      gm_iag_ftdi_q <= {GM_DINFO_W{1'b0}};
      gm_iag_epoch_q <= {GM_EPOCH_W{1'b0}};
    end else begin
      if (gm_iag_sq_valid) begin
        gm_iag_epoch_q <= gm_iag_epoch_q + 1'b1;
      end

      // the reset address is a strap, so B(0) is loaded one cycle after reset
      if (gm_iag_boot_q) begin
        gm_iag_boot_q <= 1'b0;
        gm_iag_valid_q <= 1'b1;
        gm_iag_pc_q <= gm_ifu_reset_pc;
      end else if (gm_iag_x_early) begin
        // only a write of row m that is still pending survives, because row m is not written
        // again after the restart
        gm_iag_valid_q <= 1'b1;
        gm_iag_wait_q <= gm_iag_win_next == gm_ftq_head_idx;
        gm_iag_fault_q <= 1'b0;
        gm_iag_stop_q <= 1'b0;
        gm_iag_check_q <= gm_iag_win_end;
        gm_iag_end_q <= gm_iag_win_end;
        gm_iag_row_pend_q <= gm_iag_row_pend_q && (gm_iag_prev_idx_q == gm_iag_win_idx);
        gm_iag_way_q <= way_bit(gm_ftq_pre_ways, gm_iag_early_exit);
        gm_iag_ftdi_valid_q <= gm_ftq_pre_ftdi_valid;
        gm_iag_pc_q <= gm_iag_win_pc;
        gm_iag_idx_q <= gm_iag_win_next;
        gm_iag_prev_idx_q <= gm_iag_win_idx;
        gm_iag_reach_q <= gm_iag_win_serial ? GM_REACH_RESTART :
            gm_iag_win_ret_taken ? GM_REACH_RET : gm_iag_win_taken ? GM_REACH_TAKEN : GM_REACH_FALL;
        gm_iag_dsrc_q <= gm_iag_early_dsrc;
        gm_iag_ftdi_q <= gm_ftq_pre_ftdi;
      end else if (gm_iag_rdr_late) begin
        // a target checked in the arbitration cycle needs no check cycle of its own
        gm_iag_valid_q <= 1'b1;
        gm_iag_wait_q <= !gm_iag_x_free;
        gm_iag_fault_q <= 1'b0;
        gm_iag_stop_q <= 1'b0;
        gm_iag_check_q <= (gm_iag_x_check && !gm_iag_fast_q) || gm_iag_x_end;
        gm_iag_end_q <= gm_iag_x_end;
        gm_iag_row_pend_q <= gm_iag_catch_up ||
            (gm_iag_row_pend_q && !gm_iag_ckpt_done && (gm_iag_prev_idx_q == gm_iag_m));
        gm_iag_way_q <= gm_iag_x_way;
        gm_iag_ftdi_valid_q <= gm_iag_x_ftdi_valid;
        gm_iag_pc_q <= gm_iag_x_pc;
        gm_iag_idx_q <= gm_iag_m_next;
        gm_iag_prev_idx_q <= gm_iag_m;
        gm_iag_reach_q <= gm_iag_x_reach;
        gm_iag_dsrc_q <= gm_iag_x_dsrc;
        gm_iag_ftdi_q <= gm_iag_x_ftdi;
      end else if (gm_iag_adv_p0) begin
        gm_iag_check_q <= gm_iag_next_end;
        gm_iag_end_q <= gm_iag_next_end;
        gm_iag_row_pend_q <= 1'b1;
        gm_iag_way_q <= gm_iag_next_way;
        gm_iag_ftdi_valid_q <= gm_iag_next_ftdi_valid;
        gm_iag_pc_q <= gm_iag_sel_next;
        gm_iag_idx_q <= gm_iag_next_idx;
        gm_iag_prev_idx_q <= gm_iag_idx_q;
        gm_iag_reach_q <= gm_iag_next_reach;
        gm_iag_dsrc_q <= gm_iag_next_dsrc;
        gm_iag_ftdi_q <= gm_iag_next_ftdi;
      end else begin
        // a row write displaced by a checkpoint read stays pending until it is done
        gm_iag_check_q <= 1'b0;
        gm_iag_fault_q <= gm_iag_fault_q || gm_iag_bad_now;
        gm_iag_stop_q <= gm_iag_stop_q || gm_iag_fault_write;
        gm_iag_row_pend_q <= gm_iag_row_pend_q && !gm_iag_ckpt_done;
        if (gm_iag_wait_q && (gm_ftq_head_idx != gm_iag_idx_q)) begin
          gm_iag_wait_q <= 1'b0;
        end
      end
    end
  end

endmodule
