module gm_dip_sva (
    input logic clk,
    input logic rst_n,
    input logic gm_dip_en,
    input logic gm_dip_cold,
    input logic gm_iag_restore_p0,
    input logic gm_iag_ahead_p0,
    input logic gm_ghm_trn_urgent,
    input logic gm_dip_restore,
    input logic gm_ghm_trn_dip_valid,
    input logic gm_dip_trn_ready,
    input logic gm_dip_stall_p0,
    input logic gm_dip_two_valid_p0,
    input logic gm_dip_ret_valid_p0,
    input logic gm_dip_out_look_p0_q,
    input logic gm_dip_out_look_e,
    input logic gm_dip_pred_read,
    input logic gm_dip_rd_go,
    input logic gm_dip_wr_go,
    input logic [1:0] gm_dip_pend_t_q,
    input logic gm_dip_rd_vld_p1_q,
    input logic gm_dip_rd_ok_p1_q,
    input logic gm_dip_e_hit_p1,
    input logic [63:0] gm_dip_e_p1,
    input logic gm_dip_rowv_p1,
    input logic gm_cfg_part_en,
    input logic [5:0] gm_cfg_owner
);

  `include "gm_defs.vh"

  localparam logic [1:0] PEND_IDLE = 2'd0;
  localparam logic [1:0] PEND_READ = 2'd1;
  localparam logic [1:0] PEND_MERGE = 2'd2;
  localparam logic [1:0] PEND_WRITE = 2'd3;

  // port use
  a_one_user :
  assert property (@(posedge clk) disable iff (!rst_n) !(gm_dip_rd_go && gm_dip_wr_go));

  a_steal_needs_urgent :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((gm_dip_rd_go || gm_dip_wr_go) && gm_dip_pred_read) |-> gm_ghm_trn_urgent);

  a_stall_needs_steal :
  assert property (@(posedge clk) disable iff (!rst_n) gm_dip_stall_p0 |-> $past(
      (gm_dip_rd_go || gm_dip_wr_go) && gm_dip_pred_read
  ));

  // lookups
  a_two_needs_lookup :
  assert property (@(posedge clk) disable iff (!rst_n)
      gm_dip_two_valid_p0 |-> (gm_dip_en && gm_dip_out_look_e));

  a_cold_clears :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      gm_dip_cold
  ) |-> !gm_dip_two_valid_p0 && !gm_dip_ret_valid_p0);

  // a checkpoint offered right after a cold restart was taken under the old mode
  a_no_restore_after_cold :
  assert property (@(posedge clk) disable iff (!rst_n) ($past(
      gm_dip_cold, 2
  ) && $past(
      gm_iag_restore_p0
  )) |-> !gm_dip_out_look_p0_q);

  a_ret_needs_enable :
  assert property (@(posedge clk) disable iff (!rst_n) gm_dip_ret_valid_p0 |-> $past(gm_dip_en));

  // training update
  a_merge_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || !gm_dip_en)
      gm_dip_pend_t_q == PEND_MERGE |=> gm_dip_pend_t_q != PEND_MERGE);

  a_urgent_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      (gm_dip_pend_t_q == PEND_READ && gm_ghm_trn_urgent && !gm_dip_restore && !gm_iag_ahead_p0)
      |-> gm_dip_rd_go);

  a_ready_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      gm_dip_en |-> (gm_dip_trn_ready == (gm_dip_pend_t_q == PEND_IDLE)));

  c_write :
  cover property (@(posedge clk) disable iff (!rst_n) gm_dip_wr_go);
  c_take :
  cover property (@(posedge clk) disable iff (!rst_n) gm_ghm_trn_dip_valid && gm_dip_trn_ready);

  // two-ahead hits come from valid rows and entries of the owner under which the row was read
  wire gm_dip_look_p1 = gm_dip_rd_vld_p1_q && gm_dip_rd_ok_p1_q && gm_dip_e_hit_p1;

  a_two_hit_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      gm_dip_look_p1 |-> gm_dip_e_p1[GM_DIP_T_VALID_BIT] && gm_dip_rowv_p1);
  a_two_hit_owner :
  assert property (@(posedge clk) disable iff (!rst_n) gm_dip_look_p1 && $past(
      gm_cfg_part_en
  ) |-> gm_dip_e_p1[GM_DIP_T_OWNER_LSB+:GM_OWNER_W] == $past(
      gm_cfg_owner
  ));

endmodule

module gm_dip_ret_sva (
    input logic clk,
    input logic rst_n,
    input logic gm_dip_ret_valid_p0,
    input logic gm_dip_ret_load,
    input logic gm_dip_ret_rd_vld,
    input logic [51:0] gm_dip_ret_rd_e,
    input logic gm_cfg_part_en,
    input logic [5:0] gm_cfg_owner
);

  `include "gm_defs.vh"

  // a return-decode hit was read when it was loaded, from a valid entry of that cycle's owner,
  // and is otherwise held
  a_ret_hit_valid :
  assert property (@(posedge clk) disable iff (!rst_n) gm_dip_ret_valid_p0 && $past(
      gm_dip_ret_load
  ) |-> $past(
      gm_dip_ret_rd_vld
  ));
  a_ret_hit_held :
  assert property (@(posedge clk) disable iff (!rst_n) gm_dip_ret_valid_p0 && !$past(
      gm_dip_ret_load
  ) |-> $past(
      gm_dip_ret_valid_p0
  ));
  a_ret_hit_owner :
  assert property (@(posedge clk) disable iff (!rst_n) gm_dip_ret_valid_p0 && $past(
      gm_dip_ret_load
  ) && $past(
      gm_cfg_part_en
  ) |-> $past(
      gm_dip_ret_rd_e[GM_DINFO_W+GM_DIP_RET_TAG_W+:GM_OWNER_W]
  ) == $past(
      gm_cfg_owner
  ));

endmodule

`default_nettype none
bind gm_dip gm_dip_sva u_gm_dip_sva (
    .clk(clk),
    .rst_n(rst_n),
    .gm_dip_en(gm_dip_en),
    .gm_dip_cold(gm_dip_cold),
    .gm_iag_restore_p0(gm_iag_restore_p0),
    .gm_iag_ahead_p0(gm_iag_ahead_p0),
    .gm_ghm_trn_urgent(gm_ghm_trn_urgent),
    .gm_dip_restore(gm_dip_restore),
    .gm_ghm_trn_dip_valid(gm_ghm_trn_dip_valid),
    .gm_dip_trn_ready(gm_dip_trn_ready),
    .gm_dip_stall_p0(gm_dip_stall_p0),
    .gm_dip_two_valid_p0(gm_dip_two_valid_p0),
    .gm_dip_ret_valid_p0(gm_dip_ret_valid_p0),
    .gm_dip_out_look_p0_q(gm_dip_out_look_p0_q),
    .gm_dip_out_look_e(gm_dip_out_look_e),
    .gm_dip_pred_read(gm_dip_pred_read),
    .gm_dip_rd_go(gm_dip_rd_go),
    .gm_dip_wr_go(gm_dip_wr_go),
    .gm_dip_pend_t_q(gm_dip_pend_t_q),
    .gm_dip_rd_vld_p1_q(gm_dip_rd_vld_p1_q),
    .gm_dip_rd_ok_p1_q(gm_dip_rd_ok_p1_q),
    .gm_dip_e_hit_p1(gm_dip_e_hit_p1),
    .gm_dip_e_p1(gm_dip_e_p1),
    .gm_dip_rowv_p1(gm_dip_rowv_q[gm_dip_rd_idx_p1_q]),
    .gm_cfg_part_en(gm_cfg_part_en),
    .gm_cfg_owner(gm_cfg_owner)
);

bind gm_dip_ret gm_dip_ret_sva u_gm_dip_ret_sva (
    .clk(clk),
    .rst_n(rst_n),
    .gm_dip_ret_valid_p0(gm_dip_ret_valid_p0),
    .gm_dip_ret_load(gm_dip_ret_take),
    .gm_dip_ret_rd_vld(gm_dip_ret_vld_q[gm_dip_ret_rd_idx]),
    .gm_dip_ret_rd_e(gm_dip_ret_rd_e),
    .gm_cfg_part_en(gm_cfg_part_en),
    .gm_cfg_owner(gm_cfg_owner)
);
`default_nettype wire
