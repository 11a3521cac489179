module gm_iag_repair (
    gm_iag_en_ras,
    gm_iag_bare,
    gm_ras_rdr_valid,
    gm_iag_ser_wins,
    gm_iag_is_mispred,
    gm_iag_is_misfetch,
    gm_iag_is_refetch,
    gm_iag_m,
    gm_iag_req_offset_q,
    gm_iag_req_slot_q,
    gm_iag_req_taken_q,
    gm_iag_req_rest_q,
    gm_iag_req_rest_offset_q,
    gm_iag_req_target_q,
    gm_iag_req_dinfo_q,
    gm_iag_req_target0_q,
    gm_iag_req_target1_q,
    gm_cfg_ser_cold,
    gm_cfg_ser_offset,
    gm_cfg_ser_pc,
    gm_ftq_head_idx,
    gm_ftq_rd_rec,
    gm_ftq_rd_fix_dinfo,
    gm_ftq_rd_fix_target0,
    gm_ftq_rd_fix_target1,
    gm_ftq_rd_fix_dir_valid,
    gm_ftq_rd_res_taken,
    gm_ftq_rd_res_valid,
    gm_iag_m_next,
    gm_iag_fix_rec,
    gm_iag_rdr_slot,
    gm_iag_rdr_offset,
    gm_iag_rdr_hist_cnt,
    gm_iag_rdr_hist_bits,
    gm_iag_rdr_ras_op,
    gm_iag_rdr_ras_push_pc,
    gm_iag_rdr_fetch_idx,
    gm_iag_rdr_fetch_offset,
    gm_iag_x_free,
    gm_iag_x_check,
    gm_iag_x_end,
    gm_iag_x_pc,
    gm_iag_x_ret_pc,
    gm_iag_x_way,
    gm_iag_x_reach,
    gm_iag_x_dsrc,
    gm_iag_x_ftdi_valid,
    gm_iag_x_ftdi,
    gm_iag_fix_lp_reach,
    gm_iag_fix_lp_taken,
    gm_iag_fix_lp_look,
    gm_iag_fix_lp_look_off,
    gm_iag_fix_lp_look_reach,
    gm_iag_fix_lp_look_taken,
    gm_lp_fix_found_meta,
    gm_lp_fix_found_ovr,
    gm_lp_fix_found_dir
);

  `include "gm_defs.vh"

  parameter integer FTQ_ENTRIES = 32;
  parameter integer FTQ_IDX_W = 5;

  input gm_iag_en_ras;
  input gm_iag_bare;
  input gm_ras_rdr_valid;
  input gm_iag_ser_wins;
  input gm_iag_is_mispred;
  input gm_iag_is_misfetch;
  input gm_iag_is_refetch;
  input [FTQ_IDX_W-1:0] gm_iag_m;
  input [GM_HW_OFF_W-1:0] gm_iag_req_offset_q;
  input gm_iag_req_slot_q;
  input gm_iag_req_taken_q;
  input gm_iag_req_rest_q;
  input [GM_HW_OFF_W-1:0] gm_iag_req_rest_offset_q;
  input [GM_VA_W-1:0] gm_iag_req_target_q;
  input [GM_DINFO_W-1:0] gm_iag_req_dinfo_q;
  input [GM_VA_W-1:0] gm_iag_req_target0_q;
  input [GM_VA_W-1:0] gm_iag_req_target1_q;
  input gm_cfg_ser_cold;
  input [GM_HW_OFF_W-1:0] gm_cfg_ser_offset;
  input [GM_VA_W-1:0] gm_cfg_ser_pc;
  input [FTQ_IDX_W-1:0] gm_ftq_head_idx;
  input [GM_FR_W-1:0] gm_ftq_rd_rec;
  input [GM_DINFO_W-1:0] gm_ftq_rd_fix_dinfo;
  input [GM_VA_W-1:0] gm_ftq_rd_fix_target0;
  input [GM_VA_W-1:0] gm_ftq_rd_fix_target1;
  input [1:0] gm_ftq_rd_fix_dir_valid;
  input [1:0] gm_ftq_rd_res_taken;
  input [1:0] gm_ftq_rd_res_valid;
  output [FTQ_IDX_W-1:0] gm_iag_m_next;
  output reg [GM_FR_W-1:0] gm_iag_fix_rec;
  output gm_iag_rdr_slot;
  output [GM_HW_OFF_W-1:0] gm_iag_rdr_offset;
  output [1:0] gm_iag_rdr_hist_cnt;
  output [1:0] gm_iag_rdr_hist_bits;
  output [GM_RAS_OP_W-1:0] gm_iag_rdr_ras_op;
  output [GM_VA_W-1:0] gm_iag_rdr_ras_push_pc;
  output [FTQ_IDX_W-1:0] gm_iag_rdr_fetch_idx;
  output [GM_HW_OFF_W-1:0] gm_iag_rdr_fetch_offset;
  output gm_iag_x_free;
  output gm_iag_x_check;
  output gm_iag_x_end;
  output [GM_VA_W-1:0] gm_iag_x_pc;
  output [GM_VA_W-1:0] gm_iag_x_ret_pc;
  output gm_iag_x_way;
  output [GM_REACH_W-1:0] gm_iag_x_reach;
  output reg [GM_DSRC_W-1:0] gm_iag_x_dsrc;
  output gm_iag_x_ftdi_valid;
  output [GM_DINFO_W-1:0] gm_iag_x_ftdi;
  output [1:0] gm_iag_fix_lp_reach;
  output [1:0] gm_iag_fix_lp_taken;
  output [1:0] gm_iag_fix_lp_look;
  output [2*GM_HW_OFF_W-1:0] gm_iag_fix_lp_look_off;
  output [1:0] gm_iag_fix_lp_look_reach;
  output [1:0] gm_iag_fix_lp_look_taken;
  input [GM_LP_META_W-1:0] gm_lp_fix_found_meta;
  input [1:0] gm_lp_fix_found_ovr;
  input [1:0] gm_lp_fix_found_dir;

  localparam [FTQ_IDX_W-1:0] IDX_LAST = FTQ_ENTRIES[FTQ_IDX_W-1:0] - 1'b1;
  localparam integer LINE_W = GM_VA_W - 6;

  function [GM_HW_OFF_W-1:0] exit_offset;
    input [GM_EXIT_W-1:0] exit_code;
    input [GM_HW_OFF_W-1:0] slot0_off;
    input [GM_HW_OFF_W-1:0] slot1_off;
    input [GM_HW_OFF_W-1:0] end_off;
    begin
      case (exit_code)
        GM_EXIT_SLOT0: exit_offset = slot0_off;
        GM_EXIT_SLOT1: exit_offset = slot1_off;
        default: exit_offset = end_off;
      endcase
    end
  endfunction

  `include "gm_iag_func.vh"
  `include "gm_va_func.vh"

  // record of entry m
  // A block still in the final-selection register rewrites its record in every cycle it is
  // valid. The record read in the repair cycle is the one it wrote in the arbitration cycle.
  wire [GM_FR_W-1:0] gm_iag_mrec;
  wire [GM_VA_W-1:1] gm_iag_m_pc;
  wire [1:0] gm_iag_m_taken;
  wire [GM_EXIT_W-1:0] gm_iag_m_exit;
  wire [LINE_W-1:0] gm_iag_m_line_inc;

  assign gm_iag_mrec = gm_ftq_rd_rec;
  assign gm_iag_m_pc = gm_iag_mrec[GM_FR_PC_LSB+1+:GM_VA_W-1];
  assign gm_iag_m_taken = gm_iag_mrec[GM_FR_TAKEN_LSB+:2];
  assign gm_iag_m_exit = gm_iag_mrec[GM_FR_EXIT_LSB+:GM_EXIT_W];
  assign gm_iag_m_line_inc = gm_iag_m_pc[GM_VA_W-1:6] + 1'b1;
  assign gm_iag_m_next = (gm_iag_m == IDX_LAST) ? {FTQ_IDX_W{1'b0}} : gm_iag_m + 1'b1;

  // corrected inputs: predecode wins over the prediction it replaced
  // The FTQ entry has already chosen between its predecoded and its recorded decode information
  // and targets, so only the misfetch's own correction is selected here.
  wire [GM_DINFO_W-1:0] gm_iag_rep_dinfo;
  wire [GM_VA_W-1:0] gm_iag_rep_target0;
  wire [GM_VA_W-1:0] gm_iag_rep_target1;
  wire [1:0] gm_iag_rep_dir_valid;
  wire [1:0] gm_iag_rep_cond;
  wire [1:0] gm_iag_ovr_valid;
  wire [1:0] gm_iag_ovr_taken;

  assign gm_iag_rep_dinfo = gm_iag_is_misfetch ? gm_iag_req_dinfo_q : gm_ftq_rd_fix_dinfo;
  assign gm_iag_rep_target0 = gm_iag_is_misfetch ? gm_iag_req_target0_q : gm_ftq_rd_fix_target0;
  assign gm_iag_rep_target1 = gm_iag_is_misfetch ? gm_iag_req_target1_q : gm_ftq_rd_fix_target1;
  assign gm_iag_rep_dir_valid = gm_iag_is_misfetch ? 2'b11 : gm_ftq_rd_fix_dir_valid;
  // a resolved slot keeps its outcome in every repair, because the record's direction is still
  // the prediction after a mispredict repair
  // A misfetch takes the override of a loop entry that its own lookup finds for a corrected slot.
  wire [1:0] gm_iag_m_dir;

  wire [1:0] gm_iag_lp_ovr;

  assign gm_iag_lp_ovr = {2{gm_iag_is_misfetch}} & gm_lp_fix_found_ovr;
  assign gm_iag_m_dir = (gm_iag_lp_ovr & gm_lp_fix_found_dir) | (~gm_iag_lp_ovr & gm_iag_m_taken);
  assign gm_iag_rep_cond[0] = gm_ftq_rd_res_valid[0] ? gm_ftq_rd_res_taken[0] : gm_iag_m_dir[0];
  assign gm_iag_rep_cond[1] = gm_ftq_rd_res_valid[1] ? gm_ftq_rd_res_taken[1] : gm_iag_m_dir[1];

  // the resolved slot is forced, and slot 1 resolving means slot 0 fell through
  assign gm_iag_ovr_valid = !gm_iag_is_mispred ? 2'b00 : gm_iag_req_slot_q ? 2'b11 : 2'b01;
  assign gm_iag_ovr_taken = !gm_iag_is_mispred ? 2'b00 :
      gm_iag_req_slot_q ? {gm_iag_req_taken_q, 1'b0} : {1'b0, gm_iag_req_taken_q};

  // repeated selection
  wire [GM_EXIT_W-1:0] gm_iag_rep_exit;
  wire [GM_VA_W-1:0] gm_iag_rep_next_slot0;
  wire [GM_VA_W-1:0] gm_iag_rep_next_slot1;
  wire [GM_VA_W-1:0] gm_iag_rep_next_fall;
  wire gm_iag_rep_fall_line;
  wire [1:0] gm_iag_rep_target_end;
  wire gm_iag_rep_next_end;
  wire [GM_TYPE_W-1:0] gm_iag_rep_type;
  wire [GM_RAS_OP_W-1:0] gm_iag_rep_ras_op;
  wire [GM_VA_W-1:0] gm_iag_rep_push;
  wire [1:0] gm_iag_rep_hist_valid;
  wire [1:0] gm_iag_rep_hist_taken;
  wire [GM_DINFO_W-1:0] gm_iag_rep_dinfo_eff;

  assign gm_iag_rep_target_end = {
    direct_wraps(gm_iag_m_pc[GM_VA_W-1:21], gm_iag_rep_target1[GM_VA_W-1:21]),
    direct_wraps(gm_iag_m_pc[GM_VA_W-1:21], gm_iag_rep_target0[GM_VA_W-1:21])
  };

  gm_iag_exit u_rep (
      .gm_iag_pc(gm_iag_m_pc),
      .gm_iag_line_inc(gm_iag_m_line_inc),
      .gm_iag_dinfo_valid(1'b1),
      .gm_iag_dinfo(gm_iag_rep_dinfo),
      .gm_iag_cond_taken(gm_iag_rep_cond),
      .gm_iag_dir_valid(gm_iag_rep_dir_valid),
      .gm_iag_target0(gm_iag_rep_target0),
      .gm_iag_target1(gm_iag_rep_target1),
      .gm_iag_target_end(gm_iag_rep_target_end),
      .gm_iag_ras_valid(gm_iag_en_ras && gm_ras_rdr_valid),
      .gm_iag_ras_top(gm_iag_mrec[GM_FR_RAS_LSB+:GM_VA_W]),
      .gm_iag_ind_valid(gm_iag_mrec[GM_FR_IJPV_BIT]),
      .gm_iag_ind_target(gm_iag_mrec[GM_FR_IJP_LSB+:GM_VA_W]),
      .gm_iag_ovr_valid(gm_iag_ovr_valid),
      .gm_iag_ovr_taken(gm_iag_ovr_taken),
      .gm_iag_ovr_target(gm_iag_req_target_q),
      .gm_iag_exit(gm_iag_rep_exit),
      .gm_iag_next_slot0(gm_iag_rep_next_slot0),
      .gm_iag_next_slot1(gm_iag_rep_next_slot1),
      .gm_iag_next_fall(gm_iag_rep_next_fall),
      .gm_iag_next_fall_line(gm_iag_rep_fall_line),
      .gm_iag_next_target_end(gm_iag_rep_next_end),
      .gm_iag_exit_type(gm_iag_rep_type),
      .gm_iag_ras_op(gm_iag_rep_ras_op),
      .gm_iag_push_pc(gm_iag_rep_push),
      .gm_iag_hist_valid(gm_iag_rep_hist_valid),
      .gm_iag_hist_taken(gm_iag_rep_hist_taken),
      .gm_iag_dinfo_eff(gm_iag_rep_dinfo_eff)
  );

  // conditional slots ahead of the serializing instruction fell through
  wire [1:0] gm_iag_ser_hist_valid;

  assign gm_iag_ser_hist_valid[0] = gm_iag_rep_dinfo[GM_DI_SLOT0_LSB+GM_SLOT_VALID_BIT] &&
      (gm_iag_rep_dinfo[GM_DI_SLOT0_LSB+GM_SLOT_TYPE_LSB+:GM_TYPE_W] == GM_TYPE_COND) &&
      (gm_iag_rep_dinfo[GM_DI_SLOT0_LSB+GM_SLOT_OFF_LSB+:GM_HW_OFF_W] < gm_cfg_ser_offset);
  assign gm_iag_ser_hist_valid[1] = gm_iag_rep_dinfo[GM_DI_SLOT1_LSB+GM_SLOT_VALID_BIT] &&
      (gm_iag_rep_dinfo[GM_DI_SLOT1_LSB+GM_SLOT_TYPE_LSB+:GM_TYPE_W] == GM_TYPE_COND) &&
      (gm_iag_rep_dinfo[GM_DI_SLOT1_LSB+GM_SLOT_OFF_LSB+:GM_HW_OFF_W] < gm_cfg_ser_offset);

  // corrected block
  reg [GM_EXIT_W-1:0] gm_iag_fix_exit;
  wire [GM_VA_W-1:0] gm_iag_fix_next;
  reg [1:0] gm_iag_fix_hist_valid;
  reg [1:0] gm_iag_fix_hist_taken;
  reg [GM_RAS_OP_W-1:0] gm_iag_fix_ras_op;
  reg gm_iag_fix_slot;
  reg [GM_HW_OFF_W-1:0] gm_iag_fix_offset;
  reg gm_iag_fix_rest;
  reg [GM_HW_OFF_W-1:0] gm_iag_fix_rest_offset;
  wire [GM_HW_OFF_W-1:0] gm_iag_pred_exit_off;
  wire [GM_HW_OFF_W-1:0] gm_iag_rep_exit_off;

  assign gm_iag_pred_exit_off = exit_offset(
      gm_iag_m_exit,
      gm_iag_mrec[GM_FR_DINFO_LSB+GM_DI_SLOT0_LSB+GM_SLOT_OFF_LSB+:GM_HW_OFF_W],
      gm_iag_mrec[GM_FR_DINFO_LSB+GM_DI_SLOT1_LSB+GM_SLOT_OFF_LSB+:GM_HW_OFF_W],
      gm_iag_mrec[GM_FR_DINFO_LSB+GM_DI_END_LSB+:GM_HW_OFF_W]
  );
  assign gm_iag_rep_exit_off = exit_offset(
      gm_iag_rep_exit,
      gm_iag_rep_dinfo_eff[GM_DI_SLOT0_LSB+GM_SLOT_OFF_LSB+:GM_HW_OFF_W],
      gm_iag_rep_dinfo_eff[GM_DI_SLOT1_LSB+GM_SLOT_OFF_LSB+:GM_HW_OFF_W],
      gm_iag_rep_dinfo_eff[GM_DI_END_LSB+:GM_HW_OFF_W]
  );

  assign gm_iag_fix_next = ({GM_VA_W{gm_iag_ser_wins}} & gm_cfg_ser_pc) |
      ({GM_VA_W{!gm_iag_ser_wins && gm_iag_rep_exit[0]}} & gm_iag_rep_next_slot0) |
      ({GM_VA_W{!gm_iag_ser_wins && gm_iag_rep_exit[1]}} & gm_iag_rep_next_slot1) |
      ({GM_VA_W{!gm_iag_ser_wins && (gm_iag_rep_exit == GM_EXIT_FALL)}} & gm_iag_rep_next_fall);

  // A mispredict takes the rest of its block from the resolve port's own decision, made from
  // the block start and the offset alone, so the fetch in the next cycle and this record agree.
  always @(*) begin
    gm_iag_fix_exit = gm_iag_rep_exit;
    gm_iag_fix_hist_valid = gm_iag_rep_hist_valid;
    gm_iag_fix_hist_taken = gm_iag_rep_hist_taken;
    gm_iag_fix_ras_op = gm_iag_rep_ras_op;
    gm_iag_fix_slot = 1'b0;
    gm_iag_fix_offset = {GM_HW_OFF_W{1'b0}};
    gm_iag_fix_rest = 1'b0;
    gm_iag_fix_rest_offset = gm_iag_req_offset_q;
    if (gm_iag_ser_wins) begin
      gm_iag_fix_exit = GM_EXIT_FALL;
      gm_iag_fix_hist_valid = gm_iag_ser_hist_valid;
      gm_iag_fix_hist_taken = 2'b00;
      gm_iag_fix_ras_op = GM_RAS_NONE;
      gm_iag_fix_offset = gm_cfg_ser_offset;
    end else if (gm_iag_is_mispred) begin
      gm_iag_fix_slot = gm_iag_req_slot_q;
      gm_iag_fix_offset = gm_iag_req_offset_q;
      gm_iag_fix_rest = gm_iag_req_rest_q;
      gm_iag_fix_rest_offset = gm_iag_req_rest_offset_q;
      if (gm_iag_req_slot_q) begin
        gm_iag_fix_hist_valid = {1'b0, gm_iag_rep_hist_valid[1]};
        gm_iag_fix_hist_taken = {1'b0, gm_iag_rep_hist_taken[1]};
      end
    end else if (gm_iag_is_misfetch) begin
      // the redirect point is the last halfword both the predicted and the corrected block cover
      gm_iag_fix_rest = gm_iag_rep_exit_off > gm_iag_pred_exit_off;
      gm_iag_fix_rest_offset = gm_iag_pred_exit_off + 1'b1;
      gm_iag_fix_offset = gm_iag_fix_rest ? gm_iag_pred_exit_off : gm_iag_rep_exit_off;
    end else begin
      gm_iag_fix_offset = gm_iag_req_offset_q;
    end
  end

  // successor X
  assign gm_iag_x_free = gm_iag_m_next != gm_ftq_head_idx;
  assign gm_iag_x_check = gm_iag_ser_wins || (gm_iag_is_mispred && gm_iag_req_taken_q);
  assign gm_iag_x_pc = gm_iag_fix_next;
  // a fall-through from the last line of Bare or machine mode, or a direct target that wraps
  // around either end, lands past the end of the space
  assign gm_iag_x_end = gm_iag_bare && !gm_iag_ser_wins && (((gm_iag_fix_exit == GM_EXIT_FALL) &&
      gm_iag_rep_fall_line && (&gm_iag_m_pc[GM_VA_W-1:6])) || gm_iag_rep_next_end);
  // a taken resolve forces its own target, any other return exit takes the recorded stack top
  assign gm_iag_x_ret_pc = (gm_iag_is_mispred && gm_iag_req_taken_q) ? gm_iag_req_target_q :
      gm_iag_mrec[GM_FR_RAS_LSB+:GM_VA_W];
  assign gm_iag_x_way = gm_iag_ser_wins ? 1'b0 : way_bit(
      gm_iag_mrec[GM_FR_WAYS_LSB+:3], gm_iag_fix_exit
  );
  assign gm_iag_x_reach = gm_iag_ser_wins ? GM_REACH_RESTART :
      (gm_iag_fix_exit == GM_EXIT_FALL) ? GM_REACH_FALL :
      (gm_iag_rep_type == GM_TYPE_RET) ? GM_REACH_RET : GM_REACH_TAKEN;
  assign gm_iag_x_ftdi_valid = gm_iag_mrec[GM_FR_FTDIV_BIT];
  assign gm_iag_x_ftdi = gm_iag_mrec[GM_FR_FTDI_LSB+:GM_DINFO_W];

  always @(*) begin
    case (gm_iag_x_reach)
      GM_REACH_TAKEN: gm_iag_x_dsrc = GM_DSRC_OWN;
      GM_REACH_RET: gm_iag_x_dsrc = GM_DSRC_RET;
      GM_REACH_FALL: gm_iag_x_dsrc = gm_iag_x_ftdi_valid ? GM_DSRC_FTSUCC : GM_DSRC_TWO;
      default: gm_iag_x_dsrc = (gm_iag_ser_wins && gm_cfg_ser_cold) ? GM_DSRC_NONE : GM_DSRC_OWN;
    endcase
  end

  // redirect outputs
  assign gm_iag_rdr_slot = gm_iag_fix_slot;
  assign gm_iag_rdr_offset = gm_iag_fix_offset;
  assign gm_iag_rdr_hist_cnt = {1'b0, gm_iag_fix_hist_valid[0]} + {1'b0, gm_iag_fix_hist_valid[1]};
  assign gm_iag_rdr_hist_bits = gm_iag_fix_hist_valid[0] ?
      {gm_iag_fix_hist_valid[1] && gm_iag_fix_hist_taken[1], gm_iag_fix_hist_taken[0]} :
      {1'b0, gm_iag_fix_hist_valid[1] && gm_iag_fix_hist_taken[1]};
  assign gm_iag_rdr_ras_op = gm_iag_fix_ras_op;
  assign gm_iag_rdr_ras_push_pc = gm_iag_rep_push;
  assign gm_iag_rdr_fetch_idx = (gm_iag_is_refetch || gm_iag_fix_rest) ? gm_iag_m : gm_iag_m_next;
  assign gm_iag_rdr_fetch_offset = gm_iag_is_refetch ? gm_iag_req_offset_q :
      gm_iag_fix_rest ? gm_iag_fix_rest_offset : {GM_HW_OFF_W{1'b0}};

  // loop predictor correction
  // Each looked-up branch is followed to the corrected slot that holds a conditional at the
  // offset its lookup used, and takes that slot's reach and direction. A misfetch can move it to
  // the other slot, and it counts as not reached only when neither slot holds it. A slot that
  // missed has no offset in its metadata and is never reached. Two lookups at one offset follow
  // one branch, so only the one whose own slot holds it is followed. A serializing commit runs
  // through B(m) up to the serializing instruction in the recorded directions, or the resolved
  // ones where the back end has resolved a slot.
  wire [1:0] gm_iag_lp_slot_reach;
  wire [1:0] gm_iag_lp_slot_taken;
  wire [1:0] gm_iag_lp_same;
  wire [1:0] gm_iag_lp_moved;

  assign gm_iag_lp_slot_reach = gm_iag_ser_wins ? gm_iag_ser_hist_valid : gm_iag_rep_hist_valid;
  assign gm_iag_lp_slot_taken = gm_iag_ser_wins ? gm_iag_rep_cond : gm_iag_rep_hist_taken;

  genvar s;
  generate
    for (s = 0; s < 2; s = s + 1) begin : g_lp_slot
      wire [  GM_SLOT_W-1:0] gm_iag_lp_here;
      wire [  GM_SLOT_W-1:0] gm_iag_lp_other;
      wire [GM_HW_OFF_W-1:0] gm_iag_lp_off;
      wire                   gm_iag_lp_hit;

      assign gm_iag_lp_here = gm_iag_rep_dinfo_eff[s*GM_SLOT_W+:GM_SLOT_W];
      assign gm_iag_lp_other = gm_iag_rep_dinfo_eff[(1-s)*GM_SLOT_W+:GM_SLOT_W];
      assign gm_iag_lp_off = gm_iag_mrec[GM_FR_LPM_LSB+s*GM_LP_MS_W+GM_LP_MS_OFF_LSB+:GM_HW_OFF_W];
      assign gm_iag_lp_hit = gm_iag_mrec[GM_FR_LPM_LSB+s*GM_LP_MS_W+GM_LP_MS_HIT_BIT];
      assign gm_iag_lp_same[s] = gm_iag_lp_hit && gm_iag_lp_here[GM_SLOT_VALID_BIT] &&
          (gm_iag_lp_here[GM_SLOT_TYPE_LSB+:GM_TYPE_W] == GM_TYPE_COND) &&
          (gm_iag_lp_here[GM_SLOT_OFF_LSB+:GM_HW_OFF_W] == gm_iag_lp_off);
      assign gm_iag_lp_moved[s] = gm_iag_lp_hit && !gm_iag_lp_same[s] && !gm_iag_lp_same[1-s] &&
          gm_iag_lp_other[GM_SLOT_VALID_BIT] &&
          (gm_iag_lp_other[GM_SLOT_TYPE_LSB+:GM_TYPE_W] == GM_TYPE_COND) &&
          (gm_iag_lp_other[GM_SLOT_OFF_LSB+:GM_HW_OFF_W] == gm_iag_lp_off);

      assign gm_iag_fix_lp_reach[s] = (gm_iag_lp_same[s] && gm_iag_lp_slot_reach[s]) ||
          (gm_iag_lp_moved[s] && gm_iag_lp_slot_reach[1-s]);
      assign gm_iag_fix_lp_taken[s] = (gm_iag_lp_same[s] && gm_iag_lp_slot_taken[s]) ||
          (gm_iag_lp_moved[s] && gm_iag_lp_slot_taken[1-s]);
    end
  endgenerate

  // A misfetch looks up each corrected conditional slot that no hit slot followed, and the
  // record then takes the loop metadata of the corrected block, slot by slot.
  reg [GM_LP_META_W-1:0] gm_iag_lp_new_meta;
  reg [  GM_LP_MS_W-1:0] gm_iag_lp_ms;

  generate
    for (s = 0; s < 2; s = s + 1) begin : g_lp_look
      wire [GM_SLOT_W-1:0] gm_iag_lp_slot;

      assign gm_iag_lp_slot = gm_iag_rep_dinfo_eff[s*GM_SLOT_W+:GM_SLOT_W];
      assign gm_iag_fix_lp_look[s] = gm_iag_is_misfetch && gm_iag_lp_slot[GM_SLOT_VALID_BIT] &&
          (gm_iag_lp_slot[GM_SLOT_TYPE_LSB+:GM_TYPE_W] == GM_TYPE_COND) &&
          !gm_iag_lp_same[s] && !gm_iag_lp_moved[1-s];
      assign gm_iag_fix_lp_look_off[s*GM_HW_OFF_W+:GM_HW_OFF_W] =
          gm_iag_lp_slot[GM_SLOT_OFF_LSB+:GM_HW_OFF_W];
    end
  endgenerate

  assign gm_iag_fix_lp_look_reach = gm_iag_rep_hist_valid;
  assign gm_iag_fix_lp_look_taken = gm_iag_rep_hist_taken;

  integer t;
  always @(*) begin
    gm_iag_lp_new_meta = {GM_LP_META_W{1'b0}};
    for (t = 0; t < 2; t = t + 1) begin
      gm_iag_lp_ms = {GM_LP_MS_W{1'b0}};
      if (gm_iag_lp_same[t]) begin
        gm_iag_lp_ms = gm_iag_mrec[GM_FR_LPM_LSB+t*GM_LP_MS_W+:GM_LP_MS_W];
      end else if (gm_iag_lp_moved[1-t]) begin
        gm_iag_lp_ms = gm_iag_mrec[GM_FR_LPM_LSB+(1-t)*GM_LP_MS_W+:GM_LP_MS_W];
        gm_iag_lp_ms[GM_LP_MS_OVR_BIT] = 1'b0;
      end else if (gm_lp_fix_found_meta[t*GM_LP_MS_W+GM_LP_MS_HIT_BIT]) begin
        gm_iag_lp_ms = gm_lp_fix_found_meta[t*GM_LP_MS_W+:GM_LP_MS_W];
      end else if (!gm_iag_lp_moved[t]) begin
        // a hit whose branch the misfetch removed keeps its slot, so a later repair restores it
        gm_iag_lp_ms = gm_iag_mrec[GM_FR_LPM_LSB+t*GM_LP_MS_W+:GM_LP_MS_W];
      end
      gm_iag_lp_new_meta[t*GM_LP_MS_W+:GM_LP_MS_W] = gm_iag_lp_ms;
    end
  end

  // corrected record of entry m
  always @(*) begin
    gm_iag_fix_rec = gm_iag_mrec;
    if (gm_iag_is_misfetch) begin
      gm_iag_fix_rec[GM_FR_DINFO_LSB+:GM_DINFO_W] = gm_iag_rep_dinfo_eff;
      gm_iag_fix_rec[GM_FR_DSRC_LSB+:GM_DSRC_W] = GM_DSRC_REDIRECT;
      gm_iag_fix_rec[GM_FR_TGT0_LSB+:GM_VA_W] = gm_iag_req_target0_q;
      gm_iag_fix_rec[GM_FR_TGT1_LSB+:GM_VA_W] = gm_iag_req_target1_q;
      gm_iag_fix_rec[GM_FR_TGTV_LSB+:2] = 2'b11;
      gm_iag_fix_rec[GM_FR_LPM_LSB+:GM_LP_META_W] = gm_iag_lp_new_meta;
      gm_iag_fix_rec[GM_FR_TAKEN_LSB+:2] = gm_iag_m_dir;
    end
    gm_iag_fix_rec[GM_FR_EXIT_LSB+:GM_EXIT_W] = gm_iag_fix_exit;
    gm_iag_fix_rec[GM_FR_NEXT_LSB+:GM_VA_W]   = gm_iag_fix_next;
  end

endmodule
