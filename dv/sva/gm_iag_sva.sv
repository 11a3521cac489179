module gm_iag_sva #(
    parameter integer FTQ_ENTRIES = 32,
    parameter integer FTQ_IDX_W   = 5
) (
    input logic clk,
    input logic rst_n,
    input logic gm_iag_adv_p0,
    input logic gm_iag_valid_p0,
    input logic [FTQ_IDX_W-1:0] gm_iag_ftq_idx_p0,
    input logic [3:0] gm_iag_epoch,
    input logic gm_iag_ftq_wr_p0,
    input logic [FTQ_IDX_W-1:0] gm_iag_ftq_wr_idx_p0,
    input logic gm_iag_rdr_valid,
    input logic [1:0] gm_iag_rdr_kind,
    input logic [FTQ_IDX_W-1:0] gm_iag_rdr_ftq_idx,
    input logic gm_iag_rdr_cold,
    input logic [FTQ_IDX_W-1:0] gm_iag_ftq_rd_idx,
    input logic gm_iag_ser_accept,
    input logic gm_ifu_ser_valid,
    input logic gm_iag_restore_p0,
    input logic gm_ftq_room_p0,
    input logic [FTQ_IDX_W-1:0] gm_ftq_head_idx,
    input logic gm_cbp_stall_p0,
    input logic gm_btb_stall_p0,
    input logic gm_ijp_stall_p0,
    input logic gm_dip_stall_p0,
    input logic gm_iag_rdr_restart,
    input logic gm_iag_early_q,
    input logic gm_iag_x_early,
    input logic [FTQ_IDX_W-1:0] gm_iag_win_idx,
    input logic gm_iag_ahead_p0,
    input logic gm_iag_ftq_fix_wr,
    input logic gm_iag_live_sel,
    input logic gm_iag_catch_up,
    input logic gm_iag_tbl_adv_p0,
    input logic gm_iag_wait_q,
    input logic gm_iag_stop_q,
    input logic gm_iag_check_q,
    input logic gm_iag_end_q,
    input logic [FTQ_IDX_W-1:0] gm_iag_idx_q,
    input logic gm_iag_sq_valid,
    input logic gm_iag_win_valid,
    input logic [1:0] gm_iag_win_kind,
    input logic gm_iag_fast_q,
    input logic gm_iag_fast_entry_q,
    input logic gm_iag_fast_valid,
    input logic gm_iag_x_free,
    input logic gm_iag_ckpt_rd,
    input logic gm_iag_row_pend_q,
    input logic gm_iag_ckpt_done,
    input logic [FTQ_ENTRIES-1:0] gm_iag_ckpt_written_q,
    input logic gm_cfg_ser_warm,
    input logic gm_iag_entry_valid,
    input logic [1:0] gm_iag_way_hit,
    input logic [2:0] gm_iag_pick,
    input logic gm_iag_way_q,
    input logic gm_iag_lp_dinfo_valid,
    input logic [20:0] gm_iag_lp_dinfo,
    input logic [1:0] gm_lp_hit_p0,
    input logic [1:0] gm_lp_ovr_p0,
    input logic [1:0] gm_lp_dir_p0,
    input logic gm_iag_lp_fresh_q,
    input logic [1:0] gm_iag_lp_ovr,
    input logic [1:0] gm_iag_lp_dir,
    input logic gm_iag_lp_adv,
    input logic [1:0] gm_iag_lp_reach,
    input logic [1:0] gm_iag_lp_taken,
    input logic gm_iag_lp_load,
    input logic gm_iag_lp_fix,
    input logic [1:0] gm_iag_lp_fix_reach,
    input logic [1:0] gm_iag_lp_fix_taken,
    input logic [61:0] gm_lp_meta_p0,
    input logic [61:0] gm_iag_lp_meta,
    input logic [1:0] gm_iag_sel_hist_valid,
    input logic [1:0] gm_iag_lp_same,
    input logic [1:0] gm_iag_lp_moved,
    input logic gm_ifu_dec_valid,
    input logic gm_ifu_dec_ready
);

  localparam logic [1:0] KIND_SERIAL = 2'd0;
  localparam logic [1:0] KIND_MISPRED = 2'd1;
  localparam logic [1:0] KIND_REFETCH = 2'd2;
  localparam logic [1:0] KIND_MISFETCH = 2'd3;

  function automatic logic [FTQ_IDX_W-1:0] next_idx(input logic [FTQ_IDX_W-1:0] idx);
    return (idx == FTQ_ENTRIES - 1) ? '0 : idx + 1'b1;
  endfunction

  function automatic int age(input logic [FTQ_IDX_W-1:0] idx, input logic [FTQ_IDX_W-1:0] head);
    return (int'(idx) - int'(head) + FTQ_ENTRIES) % FTQ_ENTRIES;
  endfunction

  logic [  FTQ_IDX_W-1:0] head_q;
  logic [FTQ_ENTRIES-1:0] used_q;
  logic [FTQ_ENTRIES-1:0] released;
  logic [FTQ_ENTRIES-1:0] in_use;
  logic [FTQ_ENTRIES-1:0] used_d;

  // entries the head moved past since the last cycle
  always_comb begin
    released = '0;
    for (int i = 0; i < FTQ_ENTRIES; i++) begin
      if (age(i[FTQ_IDX_W-1:0], head_q) < age(gm_ftq_head_idx, head_q)) released[i] = 1'b1;
    end
  end

  // entries holding a record that has not been committed
  assign in_use = used_q & ~released;

  always_comb begin
    used_d = in_use;
    if (gm_iag_rdr_restart) begin
      for (int i = 0; i < FTQ_ENTRIES; i++) begin
        if (age(i[FTQ_IDX_W-1:0], gm_ftq_head_idx) > age(gm_iag_rdr_ftq_idx, gm_ftq_head_idx))
          used_d[i] = 1'b0;
      end
    end
    // a waiting block rewrites its own record every cycle and is in use once it advances, but a
    // redirect rewrite of that same block makes its record final, and the corrected block that
    // entered the register at the arbitration edge writes its own record in the repair cycle
    if (gm_iag_ftq_wr_p0 && ((gm_iag_rdr_restart && !gm_iag_early_q) ||
                             !(gm_iag_valid_p0 && !gm_iag_adv_p0 &&
                               gm_iag_ftq_wr_idx_p0 == gm_iag_ftq_idx_p0)))
      used_d[gm_iag_ftq_wr_idx_p0] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
      used_q <= '0;
    end else begin
      head_q <= gm_ftq_head_idx;
      used_q <= used_d;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // advance
  adv_needs_room :
  assert property (gm_iag_adv_p0 |-> gm_ftq_room_p0 && gm_iag_valid_p0);
  adv_needs_no_stall :
  assert property (gm_iag_adv_p0 |-> !(gm_cbp_stall_p0 || gm_btb_stall_p0 ||
                                                           gm_ijp_stall_p0 || gm_dip_stall_p0));
  // only a corrected block that entered the register at the arbitration edge advances in the
  // repair cycle
  adv_not_in_restore :
  assert property (gm_iag_restore_p0 && !gm_iag_early_q |-> !gm_iag_adv_p0);
  adv_not_with_request :
  assert property (gm_iag_win_valid |-> !gm_iag_adv_p0);
  adv_not_in_redirect :
  assert property (gm_iag_rdr_restart && !gm_iag_early_q |-> !gm_iag_adv_p0);
  early_is_mispredict :
  assert property (gm_iag_x_early |-> gm_iag_win_valid &&
                   (gm_iag_win_kind == KIND_MISPRED || gm_iag_win_kind == KIND_SERIAL));
  early_has_row :
  assert property (gm_iag_x_early |-> gm_iag_ckpt_rd);
  early_fix_port :
  assert property (gm_iag_ftq_fix_wr == (gm_iag_rdr_restart && gm_iag_early_q));
  early_fix_port_alone :
  assert property (gm_iag_ftq_fix_wr && gm_iag_ftq_wr_p0 |-> gm_iag_ftq_wr_idx_p0 != gm_iag_rdr_ftq_idx);
  ahead_only_restart :
  assert property (gm_iag_ahead_p0 |-> gm_iag_win_valid && gm_iag_win_kind != KIND_REFETCH);
  c_early_advances :
  cover property (gm_iag_rdr_restart && gm_iag_early_q && gm_iag_adv_p0);
  c_early_holds :
  cover property (gm_iag_rdr_restart && gm_iag_early_q && gm_iag_valid_p0 && !gm_iag_adv_p0);

  // allocation never takes an entry that still holds an uncommitted record
  // the corrected block's successor may take an entry that its own redirect frees in this cycle
  alloc_free_entry :
  assert property (gm_iag_adv_p0 |-> !in_use[gm_iag_ftq_idx_p0] ||
                   (gm_iag_rdr_restart && gm_iag_early_q &&
                    age(gm_iag_ftq_idx_p0, gm_ftq_head_idx) > age(gm_iag_rdr_ftq_idx, gm_ftq_head_idx)));
  rewrite_in_use :
  assert property (gm_iag_rdr_restart |-> in_use[gm_iag_rdr_ftq_idx] || gm_iag_live_sel);
  // the corrected block loaded at the arbitration edge decides its wait from that cycle's head
  wait_for_entry :
  assert property (gm_iag_rdr_restart && !gm_iag_early_q && !gm_iag_x_early && next_idx(
      gm_iag_rdr_ftq_idx
  ) == gm_ftq_head_idx |=> !gm_iag_valid_p0);
  wait_for_entry_early :
  assert property (gm_iag_x_early && next_idx(gm_iag_win_idx) == gm_ftq_head_idx |=> gm_iag_wait_q);
  waiting_not_valid :
  assert property (gm_iag_wait_q |-> !gm_iag_valid_p0);
  write_in_window :
  assert property (gm_iag_ftq_wr_p0 && !gm_iag_wait_q |-> age(
      gm_iag_ftq_wr_idx_p0, gm_ftq_head_idx
  ) <= age(
      gm_iag_idx_q, gm_ftq_head_idx
  ));

  // one redirect per cycle, and the serializing request is accepted exactly when it is applied
  ser_accept_is_redirect :
  assert property (
      gm_iag_ser_accept |-> gm_iag_rdr_valid && gm_iag_rdr_kind == KIND_SERIAL && $past(
      gm_ifu_ser_valid
  ));
  serial_redirect_accepted :
  assert property (gm_iag_rdr_valid && gm_iag_rdr_kind == KIND_SERIAL |-> gm_iag_ser_accept);
  cold_only_serial :
  assert property (gm_iag_rdr_cold |-> gm_iag_rdr_valid && gm_iag_rdr_kind == KIND_SERIAL);

  // epochs step when the fetch side is squashed
  epoch_steps_on_squash :
  assert property (gm_iag_sq_valid |=> gm_iag_epoch == $past(gm_iag_epoch) + 4'd1);
  epoch_only_on_squash :
  assert property (!gm_iag_sq_valid |=> gm_iag_epoch == $past(gm_iag_epoch));
  squash_before_repair :
  assert property (gm_iag_rdr_valid |-> $past(gm_iag_sq_valid));

  // the tables load row m in the repair cycle, and only after a warm restart, unless B(m) is still
  // in the final-selection register and the tables advance past it instead
  restore_with_restart :
  assert property (gm_iag_restore_p0 == (gm_iag_rdr_restart && !gm_iag_rdr_cold && !gm_iag_catch_up));
  catch_up_only_live :
  assert property (gm_iag_catch_up |-> gm_iag_rdr_restart && gm_iag_live_sel && !gm_iag_adv_p0);
  tables_advance_with_block :
  assert property (gm_iag_tbl_adv_p0 |-> gm_iag_adv_p0 || gm_iag_catch_up);
  refetch_keeps_prediction :
  assert property (gm_iag_rdr_valid && gm_iag_rdr_kind == KIND_REFETCH |-> !gm_iag_rdr_restart);
  row_read_in_arbitration :
  assert property (gm_iag_rdr_restart |-> $past(gm_iag_ckpt_rd));

  // a row write displaced by the read stays pending
  displaced_write_retried :
  assert property (gm_iag_row_pend_q && gm_iag_ckpt_rd && !gm_iag_rdr_restart && !gm_iag_adv_p0 &&
                   !gm_iag_x_early |=> gm_iag_row_pend_q);
  // row m is not written again after a restart that found it written
  no_row_rewrite :
  assert property (gm_iag_rdr_restart && !gm_iag_catch_up && !gm_iag_row_pend_q |=> !gm_iag_row_pend_q ||
                   $past(gm_iag_adv_p0));

  // a corrected block that waits for the head's entry leaves the head's row written
  head_row_kept_at_redirect :
  assert property (gm_iag_rdr_restart && !gm_iag_x_free && gm_iag_ckpt_written_q[gm_ftq_head_idx]
                   |=> gm_iag_ckpt_written_q[$past(gm_ftq_head_idx)]);
  head_row_kept_in_wait :
  assert property (gm_iag_wait_q && gm_ftq_head_idx == gm_iag_idx_q &&
                   gm_iag_ckpt_written_q[gm_iag_idx_q] |=> gm_iag_ckpt_written_q[$past(gm_iag_idx_q)]);
  c_head_row_kept :
  cover property (gm_iag_rdr_restart && !gm_iag_x_free && gm_iag_ckpt_written_q[gm_ftq_head_idx]);

  // with X's entry free, the corrected block is offered to F0 in the repair cycle
  fast_when_free :
  assert property (gm_iag_rdr_restart && gm_iag_fast_q && !gm_iag_rdr_cold && gm_iag_x_free
                   |-> gm_iag_fast_valid);
  fast_entry_always :
  assert property (gm_iag_rdr_valid && gm_iag_fast_q && gm_iag_fast_entry_q |-> gm_iag_fast_valid);
  fast_needs_entry :
  assert property (gm_iag_fast_valid && !gm_iag_fast_entry_q |-> gm_iag_x_free);
  // a command or a change of mode keeps the serializing restart out of the repair cycle
  no_fast_for_cold_serial :
  assert property (gm_iag_win_valid && gm_iag_win_kind == KIND_SERIAL && !gm_cfg_ser_warm
                   |=> !gm_iag_fast_valid);
  no_fast_for_misfetch :
  assert property (gm_iag_rdr_valid && gm_iag_rdr_kind == KIND_MISFETCH |-> !gm_iag_fast_valid);

  // the canonical check of a redirect target holds X for one cycle
  check_holds_advance :
  assert property (gm_iag_check_q |-> !gm_iag_adv_p0);

  // a fault block stops the unit until a redirect
  stopped_until_redirect :
  assert property (gm_iag_stop_q && !gm_iag_rdr_restart && !gm_iag_x_early |=> !gm_iag_valid_p0);

  // a block past the end of the space is never offered to fetch
  end_not_offered :
  assert property (gm_iag_check_q && gm_iag_end_q |-> !gm_iag_valid_p0);
  c_end_block :
  cover property (gm_iag_check_q && gm_iag_end_q);

  // late way select: exactly one candidate stands, a matching way always wins over no entry,
  // and the predicted way only breaks a tie
  way_pick_one_hot :
  assert property ($onehot(gm_iag_pick));
  way_pick_hit :
  assert property (gm_iag_pick[0] |-> gm_iag_way_hit[0]);
  way_pick_hit1 :
  assert property (gm_iag_pick[1] |-> gm_iag_way_hit[1]);
  way_pick_none :
  assert property (gm_iag_pick[2] |-> gm_iag_way_hit == 2'b00);
  way_pick_tie :
  assert property (gm_iag_way_hit == 2'b11 |-> gm_iag_pick[gm_iag_way_q]);
  c_way_tie :
  cover property (gm_iag_valid_p0 && gm_iag_way_hit == 2'b11);

  // loop predictor: only a standing selection counts, never a catch-up
  lp_adv_is_advance :
  assert property (gm_iag_lp_adv == gm_iag_adv_p0);
  lp_adv_not_catch_up :
  assert property (gm_iag_catch_up |-> !gm_iag_lp_adv);

  // a reached slot is a valid conditional of the looked-up decode information
  for (genvar s = 0; s < 2; s++) begin : g_lp_slot
    lp_reach_conditional :
    assert property (gm_iag_lp_reach[s] |-> gm_iag_lp_dinfo_valid &&
                     gm_iag_lp_dinfo[s*8+7] && gm_iag_lp_dinfo[s*8+4+:3] == 3'd0);
    lp_override_needs_hit :
    assert property (gm_lp_ovr_p0[s] |-> gm_lp_hit_p0[s]);
    // a reached slot with its target at hand goes the override's way
    lp_override_steers :
    assert property (gm_iag_lp_reach[s] && gm_iag_lp_ovr[s] && gm_iag_entry_valid
                     |-> gm_iag_lp_taken[s] == gm_iag_lp_dir[s]);
  end

  // a waiting block keeps the loop result of its first cycle in the register
  lp_first_lookup_used :
  assert property (gm_iag_lp_fresh_q |-> gm_iag_lp_ovr == gm_lp_ovr_p0 &&
                   gm_iag_lp_dir == gm_lp_dir_p0);
  lp_result_held :
  assert property (!gm_iag_lp_fresh_q |-> $stable(gm_iag_lp_ovr) && $stable(gm_iag_lp_dir));
  // a waiting block updates only an entry that its first lookup hit and the live lookup still
  // hits in the same way
  for (genvar s = 0; s < 2; s++) begin : g_lp_wait
    logic held_hit;
    logic same_way;
    assign held_hit = gm_iag_lp_meta[s*31];
    assign same_way = gm_iag_lp_meta[s*31+2+:2] == gm_lp_meta_p0[s*31+2+:2];
    lp_wait_update_same_entry :
    assert property (gm_iag_lp_reach[s] == (gm_iag_sel_hist_valid[s] &&
                                            (gm_iag_lp_fresh_q ||
                                             (held_hit && gm_lp_hit_p0[s] && same_way))));
    c_lp_wait_update_dropped :
    cover property (gm_iag_lp_adv && !gm_iag_lp_fresh_q && gm_iag_sel_hist_valid[s] &&
                    !gm_iag_lp_reach[s]);
  end

  lp_slot1_after_fallthrough :
  assert property (gm_iag_lp_reach[1] && gm_iag_lp_reach[0] |-> !gm_iag_lp_taken[0]);

  // counts are loaded and corrected for every restart but a refetch, and not loaded while B(m)
  // never left the register
  lp_fix_every_restart :
  assert property (gm_iag_lp_fix == gm_iag_rdr_restart);
  lp_load_not_live :
  assert property (gm_iag_lp_load == (gm_iag_rdr_restart && !gm_iag_live_sel));
  lp_refetch_untouched :
  assert property (gm_iag_rdr_valid && gm_iag_rdr_kind == KIND_REFETCH
                   |-> !gm_iag_lp_load && !gm_iag_lp_fix);
  // the branch found in corrected slot 0 falls through when both are reached
  lp_fix_slot1_after_fallthrough :
  assert property (gm_iag_lp_fix && gm_iag_rdr_kind != KIND_SERIAL && gm_iag_lp_fix_reach == 2'b11
                   |-> !(gm_iag_lp_same[0] && gm_iag_lp_fix_taken[0]) &&
                       !(gm_iag_lp_moved[1] && gm_iag_lp_fix_taken[1]));

  // a looked-up branch is found in at most one corrected slot, and reached only where found
  for (genvar s = 0; s < 2; s++) begin : g_lp_fix_slot
    lp_fix_found_once :
    assert property (gm_iag_lp_fix |-> !(gm_iag_lp_same[s] && gm_iag_lp_moved[s]));
    lp_fix_reach_found :
    assert property (gm_iag_lp_fix && gm_iag_lp_fix_reach[s] |->
                     gm_iag_lp_same[s] || gm_iag_lp_moved[s]);
    c_lp_fix_moved_reached :
    cover property (gm_iag_lp_fix && gm_iag_rdr_kind == KIND_MISFETCH && gm_iag_lp_moved[s] &&
                    gm_iag_lp_fix_reach[s]);
  end


  // redirects applied since the decode port last took an instruction
  // Once the head has moved over the entry of any of them, the oldest is committed too, and every
  // resolve or serializing request names an instruction younger than it.
  logic [FTQ_ENTRIES-1:0] applied_q;
  logic [FTQ_ENTRIES-1:0] applied_d;
  logic applied_gone_q;
  logic applied_gone;
  logic applied_gone_d;
  logic dec_take;
  logic rdr_gone;

  assign dec_take = gm_ifu_dec_valid && gm_ifu_dec_ready;
  assign rdr_gone = gm_iag_rdr_valid && released[gm_iag_rdr_ftq_idx];
  assign applied_gone = applied_gone_q || |(applied_q & released);

  always_comb begin
    applied_d = applied_q;
    applied_gone_d = applied_gone;
    if (gm_iag_rdr_valid) begin
      applied_d = (dec_take ? '0 : applied_q) | (FTQ_ENTRIES'(1) << gm_iag_rdr_ftq_idx);
      applied_gone_d = (applied_gone && !dec_take) || rdr_gone;
    end else if (dec_take) begin
      applied_d = '0;
      applied_gone_d = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      applied_q <= '0;
      applied_gone_q <= 1'b0;
    end else begin
      applied_q <= applied_d;
      applied_gone_q <= applied_gone_d;
    end
  end

  // a committed point drops the back end's requests, and one applied now drops the misfetch too
  drop_behind_committed_point :
  assert property (gm_iag_win_valid && (applied_gone || rdr_gone) |-> gm_iag_win_kind == KIND_MISFETCH);
  drop_misfetch_behind_committed_redirect :
  assert property (rdr_gone |-> !gm_iag_win_valid);

endmodule

`default_nettype none
bind gm_iag gm_iag_sva #(
    .FTQ_ENTRIES(FTQ_ENTRIES),
    .FTQ_IDX_W  (FTQ_IDX_W)
) u_sva (
    .clk(clk),
    .rst_n(rst_n),
    .gm_iag_adv_p0(gm_iag_adv_p0),
    .gm_iag_valid_p0(gm_iag_valid_p0),
    .gm_iag_ftq_idx_p0(gm_iag_ftq_idx_p0),
    .gm_iag_epoch(gm_iag_epoch),
    .gm_iag_ftq_wr_p0(gm_iag_ftq_wr_p0),
    .gm_iag_ftq_wr_idx_p0(gm_iag_ftq_wr_idx_p0),
    .gm_iag_rdr_valid(gm_iag_rdr_valid),
    .gm_iag_rdr_kind(gm_iag_rdr_kind),
    .gm_iag_rdr_ftq_idx(gm_iag_rdr_ftq_idx),
    .gm_iag_rdr_cold(gm_iag_rdr_cold),
    .gm_iag_ftq_rd_idx(gm_iag_ftq_rd_idx),
    .gm_iag_ser_accept(gm_iag_ser_accept),
    .gm_ifu_ser_valid(gm_ifu_ser_valid),
    .gm_iag_restore_p0(gm_iag_restore_p0),
    .gm_ftq_room_p0(gm_ftq_room_p0),
    .gm_ftq_head_idx(gm_ftq_head_idx),
    .gm_cbp_stall_p0(gm_cbp_stall_p0),
    .gm_btb_stall_p0(gm_btb_stall_p0),
    .gm_ijp_stall_p0(gm_ijp_stall_p0),
    .gm_dip_stall_p0(gm_dip_stall_p0),
    .gm_iag_rdr_restart(gm_iag_rdr_restart),
    .gm_iag_early_q(gm_iag_early_q),
    .gm_iag_x_early(gm_iag_x_early),
    .gm_iag_win_idx(gm_iag_win_idx),
    .gm_iag_ahead_p0(gm_iag_ahead_p0),
    .gm_iag_ftq_fix_wr(gm_iag_ftq_fix_wr),
    .gm_iag_live_sel(gm_iag_live_sel),
    .gm_iag_catch_up(gm_iag_catch_up),
    .gm_iag_tbl_adv_p0(gm_iag_tbl_adv_p0),
    .gm_iag_wait_q(gm_iag_wait_q),
    .gm_iag_stop_q(gm_iag_stop_q),
    .gm_iag_check_q(gm_iag_check_q),
    .gm_iag_end_q(gm_iag_end_q),
    .gm_iag_idx_q(gm_iag_idx_q),
    .gm_iag_sq_valid(gm_iag_sq_valid),
    .gm_iag_win_valid(gm_iag_win_valid),
    .gm_iag_win_kind(gm_iag_win_kind),
    .gm_iag_fast_q(gm_iag_fast_q),
    .gm_iag_fast_entry_q(gm_iag_fast_entry_q),
    .gm_iag_fast_valid(gm_iag_fast_valid),
    .gm_iag_x_free(gm_iag_x_free),
    .gm_iag_ckpt_rd(gm_iag_ckpt_rd),
    .gm_iag_row_pend_q(gm_iag_row_pend_q),
    .gm_iag_ckpt_done(gm_iag_ckpt_done),
    .gm_iag_ckpt_written_q(u_ckpt.gm_iag_ckpt_written_q),
    .gm_cfg_ser_warm(gm_cfg_ser_warm),
    .gm_iag_entry_valid(gm_iag_entry_valid),
    .gm_iag_way_hit(gm_iag_way_hit),
    .gm_iag_pick(gm_iag_pick),
    .gm_iag_way_q(gm_iag_way_q),
    .gm_iag_lp_dinfo_valid(gm_iag_dinfo_valid),
    .gm_iag_lp_dinfo(gm_iag_sel_dinfo),
    .gm_lp_hit_p0(({2{gm_iag_lp_sel[0]}} & gm_lp_way_hit_p0[1:0]) |
                  ({2{gm_iag_lp_sel[1]}} & gm_lp_way_hit_p0[3:2])),
    .gm_lp_ovr_p0(({2{gm_iag_lp_sel[0]}} & gm_iag_lp_way_ovr[1:0]) |
                  ({2{gm_iag_lp_sel[1]}} & gm_iag_lp_way_ovr[3:2])),
    .gm_lp_dir_p0(({2{gm_iag_lp_sel[0]}} & gm_lp_way_dir_p0[1:0]) |
                  ({2{gm_iag_lp_sel[1]}} & gm_lp_way_dir_p0[3:2])),
    .gm_iag_lp_fresh_q(gm_iag_lp_fresh_q),
    .gm_iag_lp_ovr(gm_iag_lp_ovr),
    .gm_iag_lp_dir(gm_iag_lp_dir),
    .gm_iag_lp_adv(gm_iag_lp_adv),
    .gm_iag_lp_reach(gm_iag_lp_reach),
    .gm_iag_lp_taken(gm_iag_lp_taken),
    .gm_iag_lp_load(gm_iag_lp_load),
    .gm_iag_lp_fix(gm_iag_lp_fix),
    .gm_iag_lp_fix_reach(gm_iag_lp_fix_reach),
    .gm_iag_lp_fix_taken(gm_iag_lp_fix_taken),
    .gm_lp_meta_p0(({62{gm_iag_lp_sel[0]}} & gm_lp_way_meta_p0[61:0]) |
                   ({62{gm_iag_lp_sel[1]}} & gm_lp_way_meta_p0[123:62])),
    .gm_iag_lp_meta(gm_iag_lp_meta),
    .gm_iag_sel_hist_valid(gm_iag_sel_hist_valid),
    .gm_iag_lp_same(u_repair.gm_iag_lp_same),
    .gm_iag_lp_moved(u_repair.gm_iag_lp_moved),
    .gm_ifu_dec_valid(gm_ifu_dec_valid),
    .gm_ifu_dec_ready(gm_ifu_dec_ready)
);
`default_nettype wire

// restart seen from the fetch side
module gm_iag_restart_sva #(
    parameter integer FTQ_ENTRIES = 32,
    parameter integer FTQ_IDX_W   = 5
) (
    input logic clk,
    input logic rst_n,
    input logic [3:0] gm_iag_epoch,
    input logic gm_iag_fast_valid,
    input logic [55:0] gm_iag_fast_pc,
    input logic [FTQ_IDX_W-1:0] gm_iag_rdr_fetch_idx,
    input logic [3:0] gm_iag_rdr_fetch_offset,
    input logic gm_ftq_fetch_valid_f0,
    input logic [55:0] gm_ftq_fetch_pc_f0,
    input logic [FTQ_IDX_W-1:0] gm_ftq_fetch_idx_f0,
    input logic [3:0] gm_ftq_fetch_offset_f0,
    input logic [3:0] gm_ftq_fetch_epoch_f0,
    input logic gm_icache_fetch_fire_f0,
    input logic [1:0] gm_ifu_cmt_valid,
    input logic [2*FTQ_IDX_W-1:0] gm_ifu_cmt_ftq_idx,
    input logic gm_iag_ser_accept,
    input logic [FTQ_IDX_W-1:0] gm_cfg_ser_ftq_idx
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // the block the repair offers is the one F0 presents, with the redirect's index and the new epoch
  restart_block_at_f0 :
  assert property (gm_iag_fast_valid |-> gm_ftq_fetch_valid_f0 &&
                   gm_ftq_fetch_pc_f0 == gm_iag_fast_pc &&
                   gm_ftq_fetch_idx_f0 == gm_iag_rdr_fetch_idx &&
                   gm_ftq_fetch_offset_f0 == gm_iag_rdr_fetch_offset &&
                   gm_ftq_fetch_epoch_f0 == gm_iag_epoch);

  // no index is fetched twice in one epoch while its block is in use
  logic [3:0] epoch_q;
  logic [FTQ_ENTRIES-1:0] seen_q;
  logic [FTQ_ENTRIES-1:0] seen;
  logic [FTQ_ENTRIES-1:0] released;

  assign seen = (gm_iag_epoch != epoch_q) ? '0 : seen_q;

  always_comb begin
    released = '0;
    for (int l = 0; l < 2; l++) begin
      if (gm_ifu_cmt_valid[l]) released[gm_ifu_cmt_ftq_idx[l*FTQ_IDX_W+:FTQ_IDX_W]] = 1'b1;
    end
    if (gm_iag_ser_accept) released[gm_cfg_ser_ftq_idx] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q <= '0;
      seen_q  <= '0;
    end else begin
      epoch_q <= gm_iag_epoch;
      seen_q  <= (seen & ~released) |
          (gm_icache_fetch_fire_f0 ? (FTQ_ENTRIES'(1) << gm_ftq_fetch_idx_f0) : '0);
    end
  end

  fetch_once_per_epoch :
  assert property (gm_icache_fetch_fire_f0 |-> !seen[gm_ftq_fetch_idx_f0]);

endmodule

`default_nettype none
bind gm_ifu gm_iag_restart_sva #(
    .FTQ_ENTRIES(FTQ_ENTRIES),
    .FTQ_IDX_W  (FTQ_IDX_W)
) u_restart_sva (
    .clk(clk),
    .rst_n(gm_ifu_rst_n),
    .gm_iag_epoch(gm_iag_epoch),
    .gm_iag_fast_valid(gm_iag_fast_valid),
    .gm_iag_fast_pc(gm_iag_fast_pc),
    .gm_iag_rdr_fetch_idx(gm_iag_rdr_fetch_idx),
    .gm_iag_rdr_fetch_offset(gm_iag_rdr_fetch_offset),
    .gm_ftq_fetch_valid_f0(gm_ftq_fetch_valid_f0),
    .gm_ftq_fetch_pc_f0(gm_ftq_fetch_pc_f0),
    .gm_ftq_fetch_idx_f0(gm_ftq_fetch_idx_f0),
    .gm_ftq_fetch_offset_f0(gm_ftq_fetch_offset_f0),
    .gm_ftq_fetch_epoch_f0(gm_ftq_fetch_epoch_f0),
    .gm_icache_fetch_fire_f0(gm_icache_fetch_fire_f0),
    .gm_ifu_cmt_valid(gm_ifu_cmt_valid),
    .gm_ifu_cmt_ftq_idx(gm_ifu_cmt_ftq_idx),
    .gm_iag_ser_accept(gm_iag_ser_accept),
    .gm_cfg_ser_ftq_idx(gm_cfg_ser_ftq_idx)
);
`default_nettype wire
