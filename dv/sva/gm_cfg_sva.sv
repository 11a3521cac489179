module gm_cfg_sva (
    input logic clk,
    input logic rst_n,
    input logic gm_ifu_psel,
    input logic gm_ifu_penable,
    input logic gm_ifu_pwrite,
    input logic [11:0] gm_ifu_paddr,
    input logic [31:0] gm_ifu_pwdata,
    input logic gm_ifu_pready,
    input logic gm_ifu_pslverr,
    input logic gm_ifu_ser_valid,
    input logic gm_cfg_ser_req,
    input logic gm_cfg_ser_cold,
    input logic gm_iag_rdr_valid,
    input logic [1:0] gm_iag_rdr_kind,
    input logic [6:0] gm_cfg_enable,
    input logic gm_cfg_policy,
    input logic gm_cfg_part_en,
    input logic gm_cfg_lp_en,
    input logic [5:0] gm_cfg_owner,
    input logic [1:0] gm_cfg_mode,
    input logic [15:0] gm_cfg_asid,
    input logic [10:0] gm_cfg_flush,
    input logic gm_cfg_fencei,
    input logic gm_cfg_sfence,
    input logic [1:0] gm_lp_stat_ovr,
    input logic [1:0] gm_lp_stat_wrong,
    input logic gm_cfg_wr_loop_ovr,
    input logic gm_cfg_wr_loop_wrong,
    input logic [31:0] gm_cfg_loop_ovr_q,
    input logic [31:0] gm_cfg_loop_wrong_q
);

  localparam logic [1:0] RDR_SERIAL = 2'd0;
  localparam int FL_LP = 9;

  wire serial = gm_iag_rdr_valid && gm_iag_rdr_kind == RDR_SERIAL;

  // apb slave
  a_pready_reset :
  assert property (@(posedge clk) !rst_n |-> !gm_ifu_pready);
  a_pready_live :
  assert property (@(posedge clk) rst_n |-> gm_ifu_pready);
  a_pslverr_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      gm_ifu_pslverr |-> gm_ifu_psel && gm_ifu_penable);

  // apb master behaviour seen at the port
  a_apb_setup_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      gm_ifu_psel && !gm_ifu_penable |=> gm_ifu_psel && gm_ifu_penable);
  a_apb_hold :
  assert property (@(posedge clk) disable iff (!rst_n) gm_ifu_psel && !gm_ifu_penable |=> $stable(
      gm_ifu_paddr
  ) && $stable(
      gm_ifu_pwrite
  ) && $stable(
      gm_ifu_pwdata
  ));
  a_apb_enable :
  assert property (@(posedge clk) disable iff (!rst_n) gm_ifu_penable |-> gm_ifu_psel);

  // serializing request is the port registered once
  // The port is ignored in reset, so the first edge after the release is not compared.
  a_ser_registered :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> gm_cfg_ser_req == $past(gm_ifu_ser_valid));

  // commands and flushes only with a serializing redirect
  a_flush_serial :
  assert property (@(posedge clk) disable iff (!rst_n) |gm_cfg_flush |-> serial);
  a_fencei_serial :
  assert property (@(posedge clk) disable iff (!rst_n) gm_cfg_fencei |-> serial);
  a_sfence_serial :
  assert property (@(posedge clk) disable iff (!rst_n) gm_cfg_sfence |-> serial);

  // active state switches only at the end of a serializing redirect
  a_active_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !serial |=> $stable(
      {
        gm_cfg_enable, gm_cfg_policy, gm_cfg_part_en, gm_cfg_lp_en, gm_cfg_owner, gm_cfg_mode,
        gm_cfg_asid
      }
  ));

  // a change of owner, policy or enables restarts cold
  a_cold_change :
  assert property (@(posedge clk) disable iff (!rst_n) serial && gm_cfg_ser_req |=> !$changed(
      {gm_cfg_enable, gm_cfg_policy, gm_cfg_part_en, gm_cfg_lp_en, gm_cfg_owner}
  ) || $past(
      gm_cfg_ser_cold
  ));

  // a change of policy also flushed the loop predictor
  a_policy_flushes_lp :
  assert property (@(posedge clk) disable iff (!rst_n)
      $changed(gm_cfg_policy) |-> $past(gm_cfg_flush[FL_LP]));

  // loop predictor counters: add the slots of the cycle, saturate, and restart on a write
  function automatic logic [31:0] add_sat(input logic [31:0] count, input logic [1:0] bits);
    logic [32:0] sum;
    sum = {1'b0, count} + 33'(bits[0]) + 33'(bits[1]);
    return sum[32] ? 32'hFFFF_FFFF : sum[31:0];
  endfunction

  a_loop_ovr_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> gm_cfg_loop_ovr_q == ($past(gm_cfg_wr_loop_ovr) ?
      32'(2'($past(gm_lp_stat_ovr[0])) + 2'($past(gm_lp_stat_ovr[1]))) :
      add_sat($past(gm_cfg_loop_ovr_q), $past(gm_lp_stat_ovr))));
  a_loop_wrong_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> gm_cfg_loop_wrong_q == ($past(gm_cfg_wr_loop_wrong) ?
      32'(2'($past(gm_lp_stat_wrong[0])) + 2'($past(gm_lp_stat_wrong[1]))) :
      add_sat($past(gm_cfg_loop_wrong_q), $past(gm_lp_stat_wrong))));

endmodule

`default_nettype none
bind gm_cfg gm_cfg_sva u_gm_cfg_sva (
    .clk(clk),
    .rst_n(rst_n),
    .gm_ifu_psel(gm_ifu_psel),
    .gm_ifu_penable(gm_ifu_penable),
    .gm_ifu_pwrite(gm_ifu_pwrite),
    .gm_ifu_paddr(gm_ifu_paddr),
    .gm_ifu_pwdata(gm_ifu_pwdata),
    .gm_ifu_pready(gm_ifu_pready),
    .gm_ifu_pslverr(gm_ifu_pslverr),
    .gm_ifu_ser_valid(gm_ifu_ser_valid),
    .gm_cfg_ser_req(gm_cfg_ser_req),
    .gm_cfg_ser_cold(gm_cfg_ser_cold),
    .gm_iag_rdr_valid(gm_iag_rdr_valid),
    .gm_iag_rdr_kind(gm_iag_rdr_kind),
    .gm_cfg_enable(gm_cfg_enable),
    .gm_cfg_policy(gm_cfg_policy),
    .gm_cfg_part_en(gm_cfg_part_en),
    .gm_cfg_lp_en(gm_cfg_lp_en),
    .gm_cfg_owner(gm_cfg_owner),
    .gm_cfg_mode(gm_cfg_mode),
    .gm_cfg_asid(gm_cfg_act_asid_q),
    .gm_cfg_flush(gm_cfg_flush),
    .gm_cfg_fencei(gm_cfg_fencei),
    .gm_cfg_sfence(gm_cfg_sfence),
    .gm_lp_stat_ovr(gm_lp_stat_ovr),
    .gm_lp_stat_wrong(gm_lp_stat_wrong),
    .gm_cfg_wr_loop_ovr(gm_cfg_wr_loop_ovr),
    .gm_cfg_wr_loop_wrong(gm_cfg_wr_loop_wrong),
    .gm_cfg_loop_ovr_q(u_loop_overrides.gm_stat_count_q),
    .gm_cfg_loop_wrong_q(u_loop_wrong.gm_stat_count_q)
);
`default_nettype wire
