module gm_dip_sva (
    input logic clk,
    input logic rst_n,
    input logic gm_dip_en,
    input logic gm_dip_cold,
    input logic gm_iag_restore_p0,
    input logic gm_ghm_trn_urgent,
    input logic gm_dip_restore,
    input logic gm_ghm_trn_dip_valid,
    input logic gm_dip_trn_ready,
    input logic gm_dip_stall_p0,
    input logic gm_dip_two_valid_p0,
    input logic gm_dip_ret_valid_p0,
    input logic gm_dip_out_look_p0_q,
    input logic gm_dip_pred_read,
    input logic gm_dip_rd_go,
    input logic gm_dip_wr_go,
    input logic [1:0] gm_dip_pend_t_q
);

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
      gm_dip_two_valid_p0 |-> (gm_dip_en && gm_dip_out_look_p0_q));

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
      (gm_dip_pend_t_q == PEND_READ && gm_ghm_trn_urgent && !gm_dip_restore) |-> gm_dip_rd_go);

  a_ready_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      gm_dip_en |-> (gm_dip_trn_ready == (gm_dip_pend_t_q == PEND_IDLE)));

  c_write :
  cover property (@(posedge clk) disable iff (!rst_n) gm_dip_wr_go);
  c_take :
  cover property (@(posedge clk) disable iff (!rst_n) gm_ghm_trn_dip_valid && gm_dip_trn_ready);

endmodule

bind gm_dip gm_dip_sva u_gm_dip_sva (
    .clk(clk),
    .rst_n(rst_n),
    .gm_dip_en(gm_dip_en),
    .gm_dip_cold(gm_dip_cold),
    .gm_iag_restore_p0(gm_iag_restore_p0),
    .gm_ghm_trn_urgent(gm_ghm_trn_urgent),
    .gm_dip_restore(gm_dip_restore),
    .gm_ghm_trn_dip_valid(gm_ghm_trn_dip_valid),
    .gm_dip_trn_ready(gm_dip_trn_ready),
    .gm_dip_stall_p0(gm_dip_stall_p0),
    .gm_dip_two_valid_p0(gm_dip_two_valid_p0),
    .gm_dip_ret_valid_p0(gm_dip_ret_valid_p0),
    .gm_dip_out_look_p0_q(gm_dip_out_look_p0_q),
    .gm_dip_pred_read(gm_dip_pred_read),
    .gm_dip_rd_go(gm_dip_rd_go),
    .gm_dip_wr_go(gm_dip_wr_go),
    .gm_dip_pend_t_q(gm_dip_pend_t_q)
);
