module gm_iag_exit (
    gm_iag_pc,
    gm_iag_line_inc,
    gm_iag_dinfo_valid,
    gm_iag_dinfo,
    gm_iag_cond_taken,
    gm_iag_dir_valid,
    gm_iag_target0,
    gm_iag_target1,
    gm_iag_target_end,
    gm_iag_ras_valid,
    gm_iag_ras_top,
    gm_iag_ind_valid,
    gm_iag_ind_target,
    gm_iag_ovr_valid,
    gm_iag_ovr_taken,
    gm_iag_ovr_target,
    gm_iag_exit,
    gm_iag_next_slot0,
    gm_iag_next_slot1,
    gm_iag_next_fall,
    gm_iag_next_fall_line,
    gm_iag_next_target_end,
    gm_iag_exit_type,
    gm_iag_ras_op,
    gm_iag_push_pc,
    gm_iag_hist_valid,
    gm_iag_hist_taken,
    gm_iag_dinfo_eff
);

  `include "gm_defs.vh"

  input [GM_VA_W-1:1] gm_iag_pc;
  input [GM_VA_W-7:0] gm_iag_line_inc;
  input gm_iag_dinfo_valid;
  input [GM_DINFO_W-1:0] gm_iag_dinfo;
  input [1:0] gm_iag_cond_taken;
  input [1:0] gm_iag_dir_valid;
  input [GM_VA_W-1:0] gm_iag_target0;
  input [GM_VA_W-1:0] gm_iag_target1;
  input [1:0] gm_iag_target_end;
  input gm_iag_ras_valid;
  input [GM_VA_W-1:0] gm_iag_ras_top;
  input gm_iag_ind_valid;
  input [GM_VA_W-1:0] gm_iag_ind_target;
  input [1:0] gm_iag_ovr_valid;
  input [1:0] gm_iag_ovr_taken;
  input [GM_VA_W-1:0] gm_iag_ovr_target;
  output [GM_EXIT_W-1:0] gm_iag_exit;
  output [GM_VA_W-1:0] gm_iag_next_slot0;
  output [GM_VA_W-1:0] gm_iag_next_slot1;
  output [GM_VA_W-1:0] gm_iag_next_fall;
  output gm_iag_next_fall_line;
  output gm_iag_next_target_end;
  output [GM_TYPE_W-1:0] gm_iag_exit_type;
  output [GM_RAS_OP_W-1:0] gm_iag_ras_op;
  output [GM_VA_W-1:0] gm_iag_push_pc;
  output [1:0] gm_iag_hist_valid;
  output [1:0] gm_iag_hist_taken;
  output [GM_DINFO_W-1:0] gm_iag_dinfo_eff;

  wire [GM_HW_OFF_W-1:0] gm_iag_limit;
  wire [GM_HW_OFF_W-1:0] gm_iag_end_raw;
  wire [GM_HW_OFF_W-1:0] gm_iag_end;
  wire [GM_SLOT_W-1:0] gm_iag_slot[0:1];
  wire [1:0] gm_iag_slot_valid;
  wire [GM_HW_OFF_W-1:0] gm_iag_slot_off[0:1];
  wire [GM_TYPE_W-1:0] gm_iag_slot_type[0:1];
  wire [1:0] gm_iag_is_cond;
  wire [1:0] gm_iag_is_dir;
  wire [1:0] gm_iag_is_ret;
  wire [1:0] gm_iag_is_ind;
  wire [1:0] gm_iag_is_call;
  wire [1:0] gm_iag_can_take_nt;
  wire [1:0] gm_iag_can_take_tk;
  wire [1:0] gm_iag_take_nt;
  wire [1:0] gm_iag_take_tk;
  wire [1:0] gm_iag_take;
  wire [GM_VA_W-1:0] gm_iag_slot_target[0:1];
  wire [1:0] gm_iag_slot_end;
  wire [4:0] gm_iag_fall_sum;
  wire gm_iag_fall_carry;
  wire [1:0] gm_iag_push_carry;
  wire [4:0] gm_iag_push_sum[0:1];
  wire [GM_VA_W-1:0] gm_iag_fall_pc;
  wire [GM_VA_W-1:0] gm_iag_slot_push[0:1];
  wire gm_iag_exit0;
  wire gm_iag_exit1;

  // the block never runs past the line end or 16 halfwords
  assign gm_iag_limit = gm_iag_pc[5] ? ~gm_iag_pc[4:1] : {GM_HW_OFF_W{1'b1}};
  assign gm_iag_end_raw = gm_iag_dinfo[GM_DI_END_LSB+:GM_HW_OFF_W];
  assign gm_iag_end = (gm_iag_dinfo_valid && gm_iag_end_raw <= gm_iag_limit) ?
      gm_iag_end_raw : gm_iag_limit;

  // slot decode
  genvar s;
  generate
    for (s = 0; s < 2; s = s + 1) begin : g_slot
      assign gm_iag_slot[s] = gm_iag_dinfo[s*GM_SLOT_W+:GM_SLOT_W];
      assign gm_iag_slot_off[s] = gm_iag_slot[s][GM_SLOT_OFF_LSB+:GM_HW_OFF_W];
      assign gm_iag_slot_type[s] = gm_iag_slot[s][GM_SLOT_TYPE_LSB+:GM_TYPE_W];
      assign gm_iag_slot_valid[s] = gm_iag_dinfo_valid && gm_iag_slot[s][GM_SLOT_VALID_BIT] &&
          (gm_iag_slot_off[s] <= gm_iag_limit);
      assign gm_iag_is_cond[s] = gm_iag_slot_type[s] == GM_TYPE_COND;
      assign gm_iag_is_dir[s] = (gm_iag_slot_type[s] == GM_TYPE_COND) ||
          (gm_iag_slot_type[s] == GM_TYPE_JUMP) || (gm_iag_slot_type[s] == GM_TYPE_CALL);
      assign gm_iag_is_ret[s] = gm_iag_slot_type[s] == GM_TYPE_RET;
      assign gm_iag_is_ind[s] = (gm_iag_slot_type[s] == GM_TYPE_IJMP) ||
          (gm_iag_slot_type[s] == GM_TYPE_ICALL);
      assign gm_iag_is_call[s] = (gm_iag_slot_type[s] == GM_TYPE_CALL) ||
          (gm_iag_slot_type[s] == GM_TYPE_ICALL);

      // direction and target availability
      // The conditional direction comes last (a loop override arrives a quarter of the cycle
      // in), so the slot outcome is formed for both directions and the direction selects.
      assign gm_iag_can_take_nt[s] = gm_iag_is_dir[s] ?
          (gm_iag_dir_valid[s] && !gm_iag_is_cond[s]) :
          gm_iag_is_ret[s] ? gm_iag_ras_valid : (gm_iag_is_ind[s] && gm_iag_ind_valid);
      assign gm_iag_can_take_tk[s] = gm_iag_is_dir[s] ? gm_iag_dir_valid[s] :
          gm_iag_is_ret[s] ? gm_iag_ras_valid : (gm_iag_is_ind[s] && gm_iag_ind_valid);
      assign gm_iag_take_nt[s] = gm_iag_slot_valid[s] &&
          (gm_iag_ovr_valid[s] ? gm_iag_ovr_taken[s] : gm_iag_can_take_nt[s]);
      assign gm_iag_take_tk[s] = gm_iag_slot_valid[s] &&
          (gm_iag_ovr_valid[s] ? gm_iag_ovr_taken[s] : gm_iag_can_take_tk[s]);
      assign gm_iag_take[s] = gm_iag_cond_taken[s] ? gm_iag_take_tk[s] : gm_iag_take_nt[s];
      assign gm_iag_slot_target[s] = gm_iag_ovr_valid[s] ? gm_iag_ovr_target :
          gm_iag_is_dir[s] ? ((s == 0) ? gm_iag_target0 : gm_iag_target1) :
          gm_iag_is_ret[s] ? gm_iag_ras_top : gm_iag_ind_target;
      assign gm_iag_slot_end[s] = gm_iag_is_dir[s] && !gm_iag_ovr_valid[s] && gm_iag_target_end[s];

      // return address after the slot
      assign gm_iag_push_sum[s] = gm_iag_pc[5:1] + {1'b0, gm_iag_slot_off[s]} + 5'd1;
      assign gm_iag_push_carry[s] = gm_iag_pc[5] && (gm_iag_slot_off[s] >= gm_iag_limit);
      assign gm_iag_slot_push[s] = {
        gm_iag_push_carry[s] ? gm_iag_line_inc : gm_iag_pc[GM_VA_W-1:6],
        gm_iag_push_sum[s][4:0],
        1'b0
      };
    end
  endgenerate

  // fallthrough
  // A block that reaches the line end is the only one whose sum carries, because the end never
  // passes the limit. The carry is therefore taken from a compare with the limit, ahead of the add.
  assign gm_iag_fall_sum = gm_iag_pc[5:1] + {1'b0, gm_iag_end} + 5'd1;
  assign gm_iag_fall_carry = gm_iag_pc[5] &&
      (!gm_iag_dinfo_valid || (gm_iag_end_raw >= gm_iag_limit));
  assign gm_iag_fall_pc = {
    gm_iag_fall_carry ? gm_iag_line_inc : gm_iag_pc[GM_VA_W-1:6], gm_iag_fall_sum[4:0], 1'b0
  };

  // exit
  assign gm_iag_exit0 = gm_iag_take[0];
  assign gm_iag_exit1 = !gm_iag_take[0] && gm_iag_take[1];
  assign gm_iag_exit = gm_iag_exit0 ? GM_EXIT_SLOT0 : gm_iag_exit1 ? GM_EXIT_SLOT1 : GM_EXIT_FALL;
  assign gm_iag_next_slot0 = gm_iag_slot_target[0];
  assign gm_iag_next_slot1 = gm_iag_slot_target[1];
  assign gm_iag_next_fall = gm_iag_fall_pc;
  assign gm_iag_next_fall_line = gm_iag_fall_carry;
  assign gm_iag_next_target_end = (gm_iag_exit0 && gm_iag_slot_end[0]) ||
      (gm_iag_exit1 && gm_iag_slot_end[1]);
  assign gm_iag_exit_type = gm_iag_exit0 ? gm_iag_slot_type[0] : gm_iag_slot_type[1];

  // return stack operation of the exit
  assign gm_iag_ras_op = !(gm_iag_exit0 || gm_iag_exit1) ? GM_RAS_NONE :
      (gm_iag_exit0 ? gm_iag_is_call[0] : gm_iag_is_call[1]) ? GM_RAS_PUSH :
      (gm_iag_exit0 ? gm_iag_is_ret[0] : gm_iag_is_ret[1]) ? GM_RAS_POP : GM_RAS_NONE;
  assign gm_iag_push_pc = gm_iag_exit0 ? gm_iag_slot_push[0] : gm_iag_slot_push[1];

  // conditional outcomes per slot
  assign gm_iag_hist_valid[0] = gm_iag_slot_valid[0] && gm_iag_is_cond[0];
  assign gm_iag_hist_valid[1] = gm_iag_slot_valid[1] && gm_iag_is_cond[1] && !gm_iag_take[0];
  assign gm_iag_hist_taken = gm_iag_take;

  // null decode information has both slots clear
  assign gm_iag_dinfo_eff[GM_DI_SLOT0_LSB+:GM_SLOT_W] = {
    gm_iag_slot_valid[0], gm_iag_slot[0][GM_SLOT_W-2:0] & {(GM_SLOT_W - 1) {gm_iag_dinfo_valid}}
  };
  assign gm_iag_dinfo_eff[GM_DI_SLOT1_LSB+:GM_SLOT_W] = {
    gm_iag_slot_valid[1], gm_iag_slot[1][GM_SLOT_W-2:0] & {(GM_SLOT_W - 1) {gm_iag_dinfo_valid}}
  };
  assign gm_iag_dinfo_eff[GM_DI_END_LSB+:GM_HW_OFF_W] = gm_iag_end;
  assign gm_iag_dinfo_eff[GM_DI_STRADDLE_BIT] = gm_iag_dinfo_valid &&
      gm_iag_dinfo[GM_DI_STRADDLE_BIT];

endmodule
