`define GM_FV_NAME "ras"
module tb_gm_ras_fv;
  `include "tb_formal_sva.svh"

  logic adv_req, valid, fault, rdr_req, early_req;
  logic [1:0] rdr_kind, op, rdr_op;
  logic [2:0] ftq_idx, rdr_m;
  logic [55:0] push_pc, rdr_push_pc;
  logic [6:0] enable;
  logic [10:0] flush;

  always @(negedge clk) begin
    {adv_req, valid, rdr_kind, op, rdr_op, ftq_idx, rdr_m} = 15'($urandom);
    // pop-push is never issued
    if (op == 2'd3) op = 2'd0;
    if (rdr_op == 2'd3) rdr_op = 2'd0;
    fault = ($urandom % 4) == 0;
    rdr_req = ($urandom % 8) == 0;
    early_req = $urandom % 2;
    push_pc = {$urandom, $urandom};
    rdr_push_pc = {$urandom, $urandom};
    enable = (($urandom % 16) == 0) ? 7'($urandom) : 7'h7f;
    flush = (($urandom % 64) == 0) ? 11'h3ff : 11'd0;
  end

  gm_ras_fv dut (.*);
endmodule
