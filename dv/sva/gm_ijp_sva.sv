module gm_ijp_sva (
    input logic clk,
    input logic rst_n,
    input logic gm_iag_adv_p0,
    input logic gm_iag_restore_p0,
    input logic gm_iag_ahead_p0,
    input logic gm_ijp_quiet,
    input logic gm_ijp_cold,
    input logic gm_ijp_en,
    input logic gm_ijp_stall_p0,
    input logic gm_ijp_valid_p0,
    input logic [2:0] gm_ijp_valid_q,
    input logic [2:0] gm_ijp_valid_e,
    input logic gm_ijp_steal_q,
    input logic gm_ijp_miss_q,
    input logic gm_ijp_wait_expired,
    input logic gm_ijp_wait,
    input logic gm_ghm_trn_urgent,
    input logic gm_ijp_trn_go,
    input logic gm_ijp_pred_read,
    input logic gm_ijp_flush,
    input logic [1:0] gm_ijp_state_q,
    input logic gm_ijp_op_valid,
    input logic gm_ijp_rv_p2,
    input logic gm_ijp_row_ok_p2,
    input logic [115:0] gm_ijp_ways_p2,
    input logic [19:0] gm_ijp_meta_p0
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // environment
  a_no_adv_on_stall :
  assert property (gm_ijp_stall_p0 |-> !gm_iag_adv_p0);
  c_adv_on_restore :
  cover property (gm_iag_restore_p0 && gm_iag_adv_p0);

  // outputs
  a_valid_needs_stage :
  assert property (gm_ijp_valid_p0 |-> gm_ijp_valid_e[2]);
  a_meta_valid :
  assert property (gm_ijp_meta_p0[0] == gm_ijp_valid_e[2]);
  a_cold_clears :
  assert property (gm_ijp_cold |=> gm_ijp_valid_q == 3'b000);
  a_stall_source :
  assert property (gm_ijp_stall_p0 |-> gm_ijp_steal_q || gm_ijp_miss_q);
  a_steal_only_urgent :
  assert property (gm_ijp_steal_q |-> $past(gm_ghm_trn_urgent || gm_ijp_wait_expired));

  // a training access waits at most 32 cycles for the port, a restore aside
  logic [5:0] wait_run;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wait_run <= '0;
    else if (!gm_ijp_wait || gm_iag_restore_p0 || gm_iag_ahead_p0 || gm_ijp_quiet) wait_run <= '0;
    else wait_run <= wait_run + 6'd1;
  end
  a_wait_bound :
  assert property (wait_run <= 6'd32);
  a_steal_granted :
  assert property (gm_ijp_steal_q && !gm_iag_restore_p0 && !gm_iag_ahead_p0 && !gm_ijp_flush
                   |-> gm_ijp_trn_go);

  // lookups hit only valid rows of the current owner
  a_hit_row :
  assert property ((gm_ijp_ways_p2[0] || gm_ijp_ways_p2[58]) |-> gm_ijp_en && gm_ijp_rv_p2);
  a_row_ok :
  assert property (gm_ijp_row_ok_p2 |-> gm_ijp_en && gm_ijp_rv_p2);

  // port and training engine
  a_port_shared_only_on_steal :
  assert property (gm_ijp_trn_go && gm_ijp_pred_read |-> gm_ijp_steal_q && !gm_iag_restore_p0 &&
                   !gm_iag_ahead_p0);
  a_no_go_on_flush :
  assert property (gm_ijp_trn_go |-> !gm_ijp_flush && gm_ijp_state_q != 2'd0);
  a_dispatch_idle :
  assert property (gm_ijp_op_valid |-> gm_ijp_state_q == 2'd0);
  c_write :
  cover property (gm_ijp_trn_go && gm_ijp_state_q inside {2'd2, 2'd3});

endmodule

`default_nettype none
bind gm_ijp gm_ijp_sva u_sva (.*);
`default_nettype wire

// partitioning and valid checks of the lookup
module gm_ijp_part_sva (
    input logic clk,
    input logic rst_n,
    input logic gm_iag_adv_p0,
    input logic gm_iag_restore_p0,
    input logic gm_ijp_cold,
    input logic gm_ijp_s2_valid,
    input logic gm_ijp_half_p2,
    input logic gm_ijp_rv_p2,
    input logic [255:0] gm_ijp_rdata,
    input logic [115:0] gm_ijp_ways_p2,
    input logic [5:0] gm_ijp_row_owner_p2,
    input logic gm_cfg_part_en,
    input logic [5:0] gm_cfg_owner
);

  `include "gm_defs.vh"

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // a hit entering the k-1 stage; the row was read in the cycle before, under that cycle's owner
  wire take_p2 = gm_iag_adv_p0 && !gm_iag_restore_p0 && !gm_ijp_cold && gm_ijp_s2_valid;

  for (genvar way = 0; way < 2; way++) begin : g_way
    wire [GM_IJP_ENT_W-1:0] entry = gm_ijp_rdata[(gm_ijp_half_p2*2+way)*GM_IJP_ENT_W+:GM_IJP_ENT_W];
    wire hit = gm_ijp_ways_p2[way*GM_IJP_WAY_W];

    a_hit_valid :
    assert property (take_p2 && hit |-> entry[GM_IJP_ENT_VALID_BIT] && gm_ijp_rv_p2);
    a_hit_owner :
    assert property (take_p2 && hit && $past(
        gm_cfg_part_en
    ) |-> gm_ijp_row_owner_p2 == $past(
        gm_cfg_owner
    ));
  end

endmodule

`default_nettype none
bind gm_ijp gm_ijp_part_sva u_part_sva (
    .clk(clk),
    .rst_n(rst_n),
    .gm_iag_adv_p0(gm_iag_adv_p0),
    .gm_iag_restore_p0(gm_iag_restore_p0),
    .gm_ijp_cold(gm_ijp_cold),
    .gm_ijp_s2_valid(gm_ijp_valid_q[0]),
    .gm_ijp_half_p2(gm_ijp_half_p2),
    .gm_ijp_rv_p2(gm_ijp_row_valid_q[gm_ijp_row_p2]),
    .gm_ijp_rdata(gm_ijp_rdata),
    .gm_ijp_ways_p2(gm_ijp_ways_p2),
    .gm_ijp_row_owner_p2(gm_ijp_row_owner_q[gm_ijp_row_p2]),
    .gm_cfg_part_en(gm_cfg_part_en),
    .gm_cfg_owner(gm_cfg_owner)
);
`default_nettype wire
