module gm_cbp_sva (
    input logic clk,
    input logic rst_n,
    input logic gm_iag_adv_p0,
    input logic gm_iag_restore_p0,
    input logic gm_cbp_cold,
    input logic gm_cbp_stall_p0,
    input logic [3:0] gm_cbp_valid_q,
    input logic [3:0] gm_cbp_valid_e,
    input logic [1:0] gm_cbp_taken_p0,
    input logic gm_cbp_steal_q,
    input logic gm_ghm_trn_urgent,
    input logic gm_ghm_trn_cbp_valid,
    input logic gm_cbp_trn_ready,
    input logic [4:0] gm_cbp_miss_q,
    input logic [3:0] gm_cbp_op_valid_t,
    input logic [3:0] gm_cbp_op_ready_t,
    input logic gm_cbp_bop_valid_t,
    input logic gm_cbp_bop_ready_t,
    input logic [143:0] gm_cbp_meta_p0,
    input logic gm_cbp_cur0_p0,
    input logic gm_cbp_cur1_p0
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // environment
  a_no_adv_on_stall :
  assert property (gm_cbp_stall_p0 |-> !gm_iag_adv_p0);
  c_adv_on_restore :
  cover property (gm_iag_restore_p0 && gm_iag_adv_p0);

  // outputs
  a_taken_needs_valid :
  assert property (!gm_cbp_valid_e[3] |-> gm_cbp_taken_p0 == 2'b00);
  a_meta_valid :
  assert property (gm_cbp_meta_p0[0] == gm_cbp_valid_e[3]);
  a_cold_clears :
  assert property (gm_cbp_cold |=> gm_cbp_valid_q == 4'b0000);
  a_stall_source :
  assert property (gm_cbp_stall_p0 |-> gm_cbp_steal_q || (|gm_cbp_miss_q));
  a_steal_only_urgent :
  assert property (gm_cbp_steal_q |-> $past(gm_ghm_trn_urgent));
  a_miss_after_steal :
  assert property ((|gm_cbp_miss_q) |-> $past(gm_cbp_steal_q));

  // training handshake and dispatch
  a_dispatch_idle :
  assert property ((gm_cbp_op_valid_t & ~gm_cbp_op_ready_t) == 4'b0000);
  a_bim_dispatch_idle :
  assert property (gm_cbp_bop_valid_t |-> gm_cbp_bop_ready_t);
  c_record_taken :
  cover property (gm_ghm_trn_cbp_valid && gm_cbp_trn_ready);
  c_steal :
  cover property (gm_cbp_steal_q && gm_cbp_stall_p0);

  // each of the four candidates picked by two bits of the block itself
  covergroup cg_cbp_candidate @(posedge clk);
    pick : coverpoint {gm_cbp_cur1_p0, gm_cbp_cur0_p0} iff (rst_n && gm_iag_adv_p0 && gm_cbp_valid_q[3]) {
      bins candidate[] = {[0:3]};
    }
  endgroup

  cg_cbp_candidate u_candidate = new();

endmodule

module gm_cbp_table_sva (
    input logic clk,
    input logic rst_n,
    input logic gm_cbp_en,
    input logic gm_cfg_part_en,
    input logic [5:0] gm_cfg_owner,
    input logic gm_cbp_rv_p3,
    input logic [47:0] gm_cbp_cands_p3,
    input logic [255:0] gm_cbp_rdata_p3,
    input logic gm_cbp_half_p3,
    input logic [1:0] gm_cbp_state_q,
    input logic gm_cbp_trn_go,
    input logic gm_cbp_pred_read,
    input logic [8:0] gm_cbp_pred_row,
    input logic [8:0] gm_cbp_op_row,
    input logic gm_cbp_steal_q,
    input logic gm_iag_restore_p0,
    input logic gm_cbp_flush_t,
    input logic [1:0] gm_cbp_bank_we
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // lookups hit only valid rows and entries of the current owner
  for (genvar i = 0; i < 4; i++) begin : g_col
    wire [31:0] entry = gm_cbp_rdata_p3[(gm_cbp_half_p3*4+i)*32+:32];
    wire hit = |gm_cbp_cands_p3[i*12+:4];
    a_hit_valid_row :
    assert property (hit |-> gm_cbp_en && gm_cbp_rv_p3 && entry[20]);
    a_hit_owner :
    assert property (hit && gm_cfg_part_en |-> entry[26:21] == gm_cfg_owner);
  end

  // port sharing between prediction and training
  a_bank_shared_only_on_steal :
  assert property (gm_cbp_trn_go && gm_cbp_pred_read && gm_cbp_pred_row[8] == gm_cbp_op_row[8]
                   |-> gm_cbp_steal_q && !gm_iag_restore_p0);
  a_write_in_write_state :
  assert property ((|gm_cbp_bank_we) |-> gm_cbp_state_q inside {2'd2, 2'd3} && !gm_cbp_flush_t);
  a_one_bank_written :
  assert property (gm_cbp_bank_we != 2'b11);
  c_write :
  cover property (|gm_cbp_bank_we);

endmodule

module gm_cbp_bim_sva (
    input logic clk,
    input logic rst_n,
    input logic gm_cbp_en,
    input logic gm_cbp_ok_p3,
    input logic gm_cbp_trn_go,
    input logic gm_cbp_conflict,
    input logic gm_cbp_steal_q,
    input logic [1:0] gm_cbp_state_q,
    input logic gm_cbp_flush_t,
    input logic gm_cbp_s3_valid,
    input logic gm_cbp_half_valid_p3,
    input logic [5:0] gm_cbp_row_owner_p3,
    input logic gm_cfg_part_en,
    input logic [5:0] gm_cfg_owner
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  a_ok_needs_enable :
  assert property (gm_cbp_ok_p3 |-> gm_cbp_en);
  a_port_shared_only_on_steal :
  assert property (gm_cbp_trn_go && gm_cbp_conflict |-> gm_cbp_steal_q);
  a_no_go_on_flush :
  assert property (gm_cbp_trn_go |-> !gm_cbp_flush_t && gm_cbp_state_q != 2'd0);

  // counters are used only from a valid half row of the owner under which the row was read
  a_ok_valid :
  assert property (gm_cbp_s3_valid && gm_cbp_ok_p3 |-> gm_cbp_half_valid_p3);
  a_ok_owner :
  assert property (gm_cbp_s3_valid && gm_cbp_ok_p3 && $past(gm_cfg_part_en) |->
                   gm_cbp_row_owner_p3 == $past(gm_cfg_owner));

endmodule

`default_nettype none
bind gm_cbp gm_cbp_sva u_sva (.*);
bind gm_cbp_table gm_cbp_table_sva u_sva (.*);
bind gm_cbp_bim gm_cbp_bim_sva u_sva (
    .clk(clk),
    .rst_n(rst_n),
    .gm_cbp_en(gm_cbp_en),
    .gm_cbp_ok_p3(gm_cbp_ok_p3),
    .gm_cbp_trn_go(gm_cbp_trn_go),
    .gm_cbp_conflict(gm_cbp_conflict),
    .gm_cbp_steal_q(gm_cbp_steal_q),
    .gm_cbp_state_q(gm_cbp_state_q),
    .gm_cbp_flush_t(gm_cbp_flush_t),
    .gm_cbp_s3_valid(gm_cbp_s3_valid),
    .gm_cbp_half_valid_p3(gm_cbp_half_valid_q[{gm_cbp_row_p3, gm_cbp_colp_p3[1]}]),
    .gm_cbp_row_owner_p3(gm_cbp_row_owner_q[gm_cbp_row_p3]),
    .gm_cfg_part_en(gm_cfg_part_en),
    .gm_cfg_owner(gm_cfg_owner)
);
`default_nettype wire
