module gm_btb_sva (
    input logic clk,
    input logic rst_n,
    input logic gm_btb_en,
    input logic gm_btb_cold,
    input logic gm_iag_restore_p0,
    input logic gm_ghm_trn_urgent,
    input logic gm_btb_trn_held,
    input logic gm_btb_trn_quiet,
    input logic gm_ghm_trn_btb_valid,
    input logic gm_btb_trn_ready,
    input logic gm_btb_stall_p0,
    input logic [1:0] gm_btb_hit_p0,
    input logic gm_btb_out_vld_p0_q,
    input logic [1:0] gm_btb_stole,
    input logic [1:0] gm_btb_trn_rd_go,
    input logic gm_btb_trn_wr_go,
    input logic gm_btb_trn_wr_way,
    input logic gm_btb_trn_wr_bank,
    input logic gm_btb_trn_rd_bank0,
    input logic gm_btb_trn_rd_bank1,
    input logic [1:0] gm_btb_pred_read,
    input logic gm_btb_adv,
    input logic gm_btb_restore,
    input logic gm_btb_rd_vld_p2_q,
    input logic gm_btb_flight0,
    input logic gm_btb_flight1,
    input logic gm_btb_rv0_p2,
    input logic gm_btb_rv1_p2,
    input logic [435:0] gm_btb_row0_p2,
    input logic [435:0] gm_btb_row1_p2,
    input logic [205:0] gm_btb_half0_p2,
    input logic [205:0] gm_btb_half1_p2,
    input logic gm_cfg_part_en,
    input logic [5:0] gm_cfg_owner
);

  `include "gm_defs.vh"

  // the prediction side is held only after a training access took its port
  a_stall_needs_steal :
  assert property (@(posedge clk) disable iff (!rst_n) gm_btb_stall_p0 |-> $past(|gm_btb_stole));

  // a steal needs an urgent queue, or operations held here that would make the queue urgent,
  // outside the repair window of a redirect
  a_steal_needs_urgent :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|gm_btb_stole) |-> (gm_ghm_trn_urgent || (gm_btb_trn_held && !gm_btb_trn_quiet)));

  // lookups
  a_hit_needs_enable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|gm_btb_hit_p0) |-> (gm_btb_en && gm_btb_out_vld_p0_q));

  a_cold_clears :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      gm_btb_cold
  ) |-> gm_btb_hit_p0 == 2'b00);

  // a checkpoint offered right after a cold restart was taken under the old mode
  a_no_restore_after_cold :
  assert property (@(posedge clk) disable iff (!rst_n) ($past(
      gm_btb_cold, 2
  ) && $past(
      gm_iag_restore_p0
  )) |-> !gm_btb_out_vld_p0_q);

  // training
  a_no_train_disabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      !gm_btb_en |-> (gm_btb_trn_rd_go == 2'b00 && !gm_btb_trn_wr_go));

  a_ready_when_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) !gm_btb_en |-> gm_btb_trn_ready);

  a_steal_is_a_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|gm_btb_stole) |-> ((gm_btb_stole & ~gm_btb_pred_read) == 2'b00));

  // one port per bank: a training read never shares its bank with the training write
  a_read_write_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      (gm_btb_trn_wr_go && gm_btb_trn_rd_go[gm_btb_trn_wr_way]) |->
      (gm_btb_trn_wr_bank != (gm_btb_trn_wr_way ? gm_btb_trn_rd_bank1 : gm_btb_trn_rd_bank0)));

  c_steal :
  cover property (@(posedge clk) disable iff (!rst_n) |gm_btb_stole);
  c_write :
  cover property (@(posedge clk) disable iff (!rst_n) gm_btb_trn_wr_go);
  c_take :
  cover property (@(posedge clk) disable iff (!rst_n) gm_ghm_trn_btb_valid && gm_btb_trn_ready);

  // entries passing the row and owner check into the middle stage
  // the rows on the port were read in the cycle before, so that cycle's owner is the one to match
  wire gm_btb_take_p2 = gm_btb_adv && !gm_btb_cold && gm_btb_rd_vld_p2_q;

  for (genvar half = 0; half < 2; half++) begin : g_part
    wire [GM_BTB_E_W-1:0] entry0 = gm_btb_flight0 ? gm_btb_row0_p2[(2+half)*GM_BTB_E_W+:GM_BTB_E_W] :
        gm_btb_row0_p2[half*GM_BTB_E_W+:GM_BTB_E_W];
    wire [GM_BTB_E_W-1:0] entry1 = gm_btb_flight1 ? gm_btb_row1_p2[(2+half)*GM_BTB_E_W+:GM_BTB_E_W] :
        gm_btb_row1_p2[half*GM_BTB_E_W+:GM_BTB_E_W];
    wire ok0 = gm_btb_half0_p2[half*GM_BTB_P_W+GM_BTB_P_OK_BIT];
    wire ok1 = gm_btb_half1_p2[half*GM_BTB_P_W+GM_BTB_P_OK_BIT];

    a_way0_hit_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
        gm_btb_take_p2 && ok0 |-> entry0[GM_BTB_E_VALID_BIT] && gm_btb_rv0_p2);
    a_way1_hit_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
        gm_btb_take_p2 && ok1 |-> entry1[GM_BTB_E_VALID_BIT] && gm_btb_rv1_p2);
    a_way0_hit_owner :
    assert property (@(posedge clk) disable iff (!rst_n) gm_btb_take_p2 && ok0 && $past(
        gm_cfg_part_en
    ) |-> entry0[GM_BTB_E_OWNER_LSB+:GM_OWNER_W] == $past(
        gm_cfg_owner
    ));
    a_way1_hit_owner :
    assert property (@(posedge clk) disable iff (!rst_n) gm_btb_take_p2 && ok1 && $past(
        gm_cfg_part_en
    ) |-> entry1[GM_BTB_E_OWNER_LSB+:GM_OWNER_W] == $past(
        gm_cfg_owner
    ));
  end

endmodule

`default_nettype none
bind gm_btb gm_btb_sva u_gm_btb_sva (
    .clk(clk),
    .rst_n(rst_n),
    .gm_btb_en(gm_btb_en),
    .gm_btb_cold(gm_btb_cold),
    .gm_iag_restore_p0(gm_iag_restore_p0),
    .gm_ghm_trn_urgent(gm_ghm_trn_urgent),
    .gm_btb_trn_held(u_train.gm_btb_held),
    .gm_btb_trn_quiet(u_train.gm_btb_quiet),
    .gm_ghm_trn_btb_valid(gm_ghm_trn_btb_valid),
    .gm_btb_trn_ready(gm_btb_trn_ready),
    .gm_btb_stall_p0(gm_btb_stall_p0),
    .gm_btb_hit_p0(gm_btb_hit_p0),
    .gm_btb_out_vld_p0_q(gm_btb_out_vld_p0_q),
    .gm_btb_stole(gm_btb_stole),
    .gm_btb_trn_rd_go(gm_btb_trn_rd_go),
    .gm_btb_trn_wr_go(gm_btb_trn_wr_go),
    .gm_btb_trn_wr_way(gm_btb_trn_wr_way),
    .gm_btb_trn_wr_bank(gm_btb_trn_wr_row[0]),
    .gm_btb_trn_rd_bank0(gm_btb_trn_rd_row0[0]),
    .gm_btb_trn_rd_bank1(gm_btb_trn_rd_row1[0]),
    .gm_btb_pred_read(gm_btb_pred_read),
    .gm_btb_adv(gm_btb_adv),
    .gm_btb_restore(gm_btb_restore),
    .gm_btb_rd_vld_p2_q(gm_btb_rd_vld_p2_q),
    .gm_btb_flight0(gm_btb_flight0),
    .gm_btb_flight1(gm_btb_flight1),
    .gm_btb_rv0_p2(gm_btb_rowv0_q[gm_btb_rd_row0_p2_q]),
    .gm_btb_rv1_p2(gm_btb_rowv1_q[gm_btb_rd_row1_p2_q]),
    .gm_btb_row0_p2(gm_btb_row0_p2),
    .gm_btb_row1_p2(gm_btb_row1_p2),
    .gm_btb_half0_p2(gm_btb_half0_p2),
    .gm_btb_half1_p2(gm_btb_half1_p2),
    .gm_cfg_part_en(gm_cfg_part_en),
    .gm_cfg_owner(gm_cfg_owner)
);
`default_nettype wire

// training pipeline hazards
module gm_btb_train_sva #(
    parameter int ROW_W = 9,
    parameter int OPQ_CNT_W = 4,
    parameter int WQ_CNT_W = 3
) (
    input logic clk,
    input logic rst_n,
    input logic gm_btb_run,
    input logic gm_btb_accept,
    input logic [1:0] gm_btb_pushes,
    input logic [OPQ_CNT_W-1:0] gm_btb_opq_count,
    input logic gm_btb_issue,
    input logic gm_btb_r_vld,
    input logic gm_btb_merge,
    input logic gm_btb_in_b,
    input logic gm_btb_cway_a,
    input logic [1:0] gm_btb_need,
    input logic [ROW_W-1:0] gm_btb_row0,
    input logic [ROW_W-1:0] gm_btb_row1,
    input logic [1:0] gm_btb_rv,
    input logic [435:0] gm_btb_data0,
    input logic [435:0] gm_btb_data1,
    input logic gm_btb_push,
    input logic gm_btb_push_way,
    input logic [ROW_W-1:0] gm_btb_push_row,
    input logic [435:0] gm_btb_push_data,
    input logic [1:0] gm_btb_push_col,
    input logic [WQ_CNT_W-1:0] gm_btb_wq_count,
    input logic gm_btb_wr_go
);

  `include "gm_defs.vh"

  localparam int ROWS = 1 << ROW_W;

  // the row every merged operation left, in merge order, for rows merged since the last drop of
  // the pipeline; a drop loses the writes still queued, so those rows are no longer known
  logic [GM_BTB_ROW_BITS-1:0] latest[2][ROWS];
  logic known[2][ROWS];
  logic last_a;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int w = 0; w < 2; w++) for (int r = 0; r < ROWS; r++) known[w][r] <= 1'b0;
      last_a <= 1'b0;
    end else if (!gm_btb_run) begin
      for (int w = 0; w < 2; w++) for (int r = 0; r < ROWS; r++) known[w][r] <= 1'b0;
      last_a <= 1'b0;
    end else begin
      if (gm_btb_push) begin
        known[gm_btb_push_way][gm_btb_push_row]  <= 1'b1;
        latest[gm_btb_push_way][gm_btb_push_row] <= gm_btb_push_data;
      end
      if (gm_btb_merge) last_a <= !gm_btb_in_b;
    end
  end

  wire known0 = known[0][gm_btb_row0];
  wire known1 = known[1][gm_btb_row1];
  wire same0 = gm_btb_rv[0] && (gm_btb_data0 == latest[0][gm_btb_row0]);
  wire same1 = gm_btb_rv[1] && (gm_btb_data1 == latest[1][gm_btb_row1]);

  // a merge sees the row as every older operation left it, whether that row is still queued,
  // was written while the read was out, or is in the RAM
  a_merge_row0_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      gm_btb_merge && gm_btb_need[0] && known0 |-> same0);
  a_merge_row1_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      gm_btb_merge && gm_btb_need[1] && known1 |-> same1);

  // a row written for the first time since the flush carries no entry but the merged one, so no
  // entry from before the flush comes back
  logic fresh_clean;
  always_comb begin
    fresh_clean = 1'b1;
    for (int c = 0; c < GM_BTB_COLS; c++)
      if (c != gm_btb_push_col && gm_btb_push_data[c*GM_BTB_E_W+GM_BTB_E_VALID_BIT]) fresh_clean = 1'b0;
  end

  a_fresh_row_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      gm_btb_push && !gm_btb_rv[gm_btb_push_way] |-> fresh_clean);

  // a predecessor operation that takes its way from the own-entry operation follows it directly
  a_way_from_own_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      gm_btb_merge && gm_btb_in_b && gm_btb_cway_a |-> last_a);

  // queues never overflow, and a merge always finds a write-queue place
  a_opq_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      gm_btb_accept |-> (gm_btb_opq_count + gm_btb_pushes) <= GM_BTB_OPQ_DEPTH);
  a_wq_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      gm_btb_push |-> (gm_btb_wq_count < GM_BTB_WQ_DEPTH) || gm_btb_wr_go);
  a_read_to_merge :
  assert property (@(posedge clk) disable iff (!rst_n)
      gm_btb_run && gm_btb_issue |=> !gm_btb_run || gm_btb_r_vld);

  c_forward0 :
  cover property (@(posedge clk) disable iff (!rst_n)
      gm_btb_merge && gm_btb_need[0] && known0 && $past(gm_btb_push));
  c_predecessor_after_own :
  cover property (@(posedge clk) disable iff (!rst_n) gm_btb_merge && gm_btb_in_b && gm_btb_cway_a);

endmodule

`default_nettype none
bind gm_btb_train gm_btb_train_sva #(
    .ROW_W(ROW_W),
    .OPQ_CNT_W(OPQ_CNT_W),
    .WQ_CNT_W(WQ_CNT_W)
) u_gm_btb_train_sva (
    .clk(clk),
    .rst_n(rst_n),
    .gm_btb_run(gm_btb_run),
    .gm_btb_accept(gm_btb_accept),
    .gm_btb_pushes(gm_btb_pushes),
    .gm_btb_opq_count(gm_btb_opq_count_t0_q),
    .gm_btb_issue(gm_btb_issue),
    .gm_btb_r_vld(gm_btb_r_vld_t1_q),
    .gm_btb_merge(gm_btb_merge),
    .gm_btb_in_b(gm_btb_in_b),
    .gm_btb_cway_a(gm_btb_c_op_t2_q[OP_CWAY_A_BIT]),
    .gm_btb_need(gm_btb_c_op_t2_q[OP_NEED_LSB+:2]),
    .gm_btb_row0(gm_btb_c_row0),
    .gm_btb_row1(gm_btb_c_row1),
    .gm_btb_rv(gm_btb_c_rv_t2_q | gm_btb_fwd_hit),
    .gm_btb_data0(gm_btb_c_row0_data),
    .gm_btb_data1(gm_btb_c_row1_data),
    .gm_btb_push(gm_btb_m_push),
    .gm_btb_push_way(gm_btb_m_way),
    .gm_btb_push_row(gm_btb_m_way ? gm_btb_c_row1 : gm_btb_c_row0),
    .gm_btb_push_data(gm_btb_m_row),
    .gm_btb_push_col(u_merge.gm_btb_m_col),
    .gm_btb_wq_count(gm_btb_wq_count),
    .gm_btb_wr_go(gm_btb_wr_go)
);
`default_nettype wire
