`define GM_FV_NAME "ftq"
module tb_gm_ftq_fv;
  `include "tb_formal_sva.svh"

  logic block_req, adv_req, rdr_req, serial_req, rdr_rest, fetch_ready, pf_ready, pd_valid, pd_straddle_valid;
  logic fast_req;
  logic [1:0] rdr_pick, cmt_req, res_valid, res_slot, res_taken;
  logic [2:0] rdr_m, rd_idx, al_rd_idx, pd_idx;
  logic [3:0] rdr_offset, res_kind;
  logic [5:0] res_idx;
  logic [7:0] res_offset;
  logic [15:0] pd_straddle_hw;
  logic [20:0] pd_dinfo;
  logic [55:0] block_pc, pd_target0, pd_target1;
  logic [127:0] res_target;
  logic [2047:0] block_rec;

  always @(negedge clk) begin
    {block_req, adv_req, rdr_rest, fetch_ready, pf_ready, pd_valid, pd_straddle_valid} = 7'($urandom);
    rdr_req = ($urandom % 16) == 0;
    fast_req = ($urandom % 2) == 0;
    serial_req = ($urandom % 64) == 0;
    {rdr_pick, cmt_req, res_valid, res_slot, res_taken} = 10'($urandom);
    {rdr_m, rd_idx, al_rd_idx, pd_idx, rdr_offset, res_kind, res_idx} = 26'($urandom);
    {res_offset, pd_straddle_hw} = 24'($urandom);
    pd_dinfo = 21'($urandom);
    block_pc = {$urandom, $urandom};
    pd_target0 = {$urandom, $urandom};
    pd_target1 = {$urandom, $urandom};
    res_target = {$urandom, $urandom, $urandom, $urandom};
    block_rec = {64{$urandom}};
  end

  gm_ftq_fv dut (.*);
endmodule
