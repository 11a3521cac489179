module gm_tpf_sva (
    input logic clk,
    input logic rst_n,
    input logic gm_cfg_tpf_en,
    input logic gm_cfg_part_en,
    input logic [5:0] gm_cfg_owner,
    input logic gm_tpf_clear,
    input logic gm_tpf_kill,
    input logic gm_icache_tpf_trig_valid,
    input logic gm_tpf_trig_hit,
    input logic gm_tpf_rq_push,
    input logic gm_tpf_rq_pop,
    input logic [2:0] gm_tpf_rq_count,
    input logic gm_tpf_tq_push,
    input logic gm_tpf_tq_pop,
    input logic gm_tpf_tq_drop,
    input logic [2:0] gm_tpf_tq_count,
    input logic [2:0] gm_tpf_hq_count,
    input logic [3:0] gm_tpf_ahead_q,
    input logic gm_tpf_push_valid,
    input logic [5:0] gm_tpf_rd_owner,
    input logic gm_tpf_restart,
    input logic gm_tpf_check_fail,
    input logic gm_tpf_stat_hinted_fill,
    input logic gm_ifu_hint_valid,
    input logic gm_ifu_hint_ready,
    input logic [55:0] gm_ifu_hint_addr
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // queues
  a_rq_bound :
  assert property (gm_tpf_rq_count <= 3'd4);
  a_rq_no_overflow :
  assert property (gm_tpf_rq_push && (gm_tpf_rq_count == 3'd4) |-> gm_tpf_rq_pop);
  a_rq_pop_live :
  assert property (gm_tpf_rq_pop |-> gm_tpf_rq_count != 3'd0);
  a_tq_bound :
  assert property (gm_tpf_tq_count <= 3'd4);
  a_tq_push_room :
  assert property (gm_tpf_tq_push |-> gm_tpf_tq_count != 3'd4);
  a_tq_pop_live :
  assert property (gm_tpf_tq_pop |-> gm_tpf_tq_count != 3'd0);
  a_tq_drop_full :
  assert property (gm_tpf_tq_drop |-> gm_tpf_tq_count == 3'd4 && !gm_tpf_trig_hit);
  a_hq_bound :
  assert property (gm_tpf_hq_count <= 3'd4);
  a_hq_push_room :
  assert property (gm_tpf_push_valid |-> gm_tpf_hq_count != 3'd4);
  a_clear_keeps_one :
  assert property (gm_tpf_clear |=> gm_tpf_hq_count <= 3'd1);
  a_kill_empties_rq :
  assert property (gm_tpf_kill |=> gm_tpf_rq_count == 3'd0);

  // never more than the window ahead of the newest trigger in it
  a_ahead_bound :
  assert property (gm_tpf_ahead_q <= 4'd8);

  // hint handshake
  a_hint_stable :
  assert property (gm_ifu_hint_valid && !gm_ifu_hint_ready |=> gm_ifu_hint_valid && $stable(
      gm_ifu_hint_addr
  ));
  a_hint_line :
  assert property (gm_ifu_hint_valid |-> gm_ifu_hint_addr[5:0] == 6'd0);

  // owner rule and a quiet prefetcher while disabled
  a_push_owner :
  assert property (gm_tpf_push_valid && gm_cfg_part_en |-> gm_tpf_rd_owner == gm_cfg_owner);
  a_disabled_quiet :
  assert property (!gm_cfg_tpf_en |-> !gm_tpf_push_valid && !gm_tpf_rq_push && !gm_tpf_tq_push);
  a_window_not_queued :
  assert property (gm_tpf_trig_hit |-> !gm_tpf_tq_push && !gm_tpf_tq_drop);

  always @(posedge clk) begin
    if (!rst_n) begin
      a_reset_quiet : assert (!gm_ifu_hint_valid);
    end
  end

  // cover points
  c_stream_started :
  cover property (gm_tpf_restart);
  c_window_advance :
  cover property (gm_tpf_trig_hit);
  c_first_record_failed :
  cover property (gm_tpf_check_fail);
  c_hint_queue_full :
  cover property (gm_tpf_hq_count == 3'd4);
  c_trigger_dropped :
  cover property (gm_tpf_tq_drop);
  c_hinted_fill_recorded :
  cover property (gm_tpf_stat_hinted_fill);

endmodule

`default_nettype none
bind gm_tpf gm_tpf_sva u_gm_tpf_sva (
    .clk(clk),
    .rst_n(rst_n),
    .gm_cfg_tpf_en(gm_cfg_tpf_en),
    .gm_cfg_part_en(gm_cfg_part_en),
    .gm_cfg_owner(gm_cfg_owner),
    .gm_tpf_clear(gm_tpf_clear),
    .gm_tpf_kill(gm_tpf_kill),
    .gm_icache_tpf_trig_valid(gm_icache_tpf_trig_valid),
    .gm_tpf_trig_hit(gm_tpf_trig_hit),
    .gm_tpf_rq_push(gm_tpf_rq_push),
    .gm_tpf_rq_pop(gm_tpf_rq_pop),
    .gm_tpf_rq_count(gm_tpf_rq_count),
    .gm_tpf_tq_push(gm_tpf_tq_push),
    .gm_tpf_tq_pop(gm_tpf_tq_pop),
    .gm_tpf_tq_drop(gm_tpf_tq_drop),
    .gm_tpf_tq_count(gm_tpf_tq_count),
    .gm_tpf_hq_count(gm_tpf_hq_count),
    .gm_tpf_ahead_q(u_stream.gm_tpf_ahead_q),
    .gm_tpf_push_valid(gm_tpf_push_valid),
    .gm_tpf_rd_owner(gm_tpf_rd_owner),
    .gm_tpf_restart(gm_tpf_restart),
    .gm_tpf_check_fail(gm_tpf_check_fail),
    .gm_tpf_stat_hinted_fill(gm_tpf_stat_hinted_fill),
    .gm_ifu_hint_valid(gm_ifu_hint_valid),
    .gm_ifu_hint_ready(gm_ifu_hint_ready),
    .gm_ifu_hint_addr(gm_ifu_hint_addr)
);
`default_nettype wire
