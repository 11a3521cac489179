module gm_btb_sva (
    input logic clk,
    input logic rst_n,
    input logic gm_btb_en,
    input logic gm_btb_cold,
    input logic gm_iag_restore_p0,
    input logic gm_ghm_trn_urgent,
    input logic gm_ghm_trn_btb_valid,
    input logic gm_btb_trn_ready,
    input logic gm_btb_stall_p0,
    input logic [1:0] gm_btb_hit_p0,
    input logic gm_btb_out_vld_p0_q,
    input logic [1:0] gm_btb_stole,
    input logic [1:0] gm_btb_trn_rd_go,
    input logic gm_btb_trn_wr_go,
    input logic gm_btb_trn_wr_way,
    input logic gm_btb_trn_w_vld,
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

  a_steal_needs_urgent :
  assert property (@(posedge clk) disable iff (!rst_n) (|gm_btb_stole) |-> gm_ghm_trn_urgent);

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

  // a read never passes a pending write of its bank, so it returns the merged row
  a_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      (gm_btb_trn_w_vld && gm_btb_trn_rd_go[gm_btb_trn_wr_way]) |->
      (gm_btb_trn_wr_bank != (gm_btb_trn_wr_way ? gm_btb_trn_rd_bank1 : gm_btb_trn_rd_bank0)));

  c_steal :
  cover property (@(posedge clk) disable iff (!rst_n) |gm_btb_stole);
  c_write :
  cover property (@(posedge clk) disable iff (!rst_n) gm_btb_trn_wr_go);
  c_take :
  cover property (@(posedge clk) disable iff (!rst_n) gm_ghm_trn_btb_valid && gm_btb_trn_ready);

  // entries passing the row and owner check into the middle stage
  // the rows on the port were read in the cycle before, so that cycle's owner is the one to match
  wire gm_btb_take_p2 = gm_btb_adv && !gm_btb_cold && !gm_btb_restore && gm_btb_rd_vld_p2_q;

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

bind gm_btb gm_btb_sva u_gm_btb_sva (
    .clk(clk),
    .rst_n(rst_n),
    .gm_btb_en(gm_btb_en),
    .gm_btb_cold(gm_btb_cold),
    .gm_iag_restore_p0(gm_iag_restore_p0),
    .gm_ghm_trn_urgent(gm_ghm_trn_urgent),
    .gm_ghm_trn_btb_valid(gm_ghm_trn_btb_valid),
    .gm_btb_trn_ready(gm_btb_trn_ready),
    .gm_btb_stall_p0(gm_btb_stall_p0),
    .gm_btb_hit_p0(gm_btb_hit_p0),
    .gm_btb_out_vld_p0_q(gm_btb_out_vld_p0_q),
    .gm_btb_stole(gm_btb_stole),
    .gm_btb_trn_rd_go(gm_btb_trn_rd_go),
    .gm_btb_trn_wr_go(gm_btb_trn_wr_go),
    .gm_btb_trn_wr_way(gm_btb_trn_wr_way),
    .gm_btb_trn_w_vld(u_train.gm_btb_w_vld_t_q),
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
