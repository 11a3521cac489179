`define GM_FV_NAME "ghm"
module tb_gm_ghm_fv;
  `include "tb_formal_sva.svh"

  logic [1:0] trn_valid;
  logic [2047:0] trn_payload;
  logic [10:0] flush;
  logic policy;
  logic [4:0] ready;

  always @(negedge clk) begin
    trn_valid = 2'($urandom);
    trn_payload = {64{$urandom}};
    flush = (($urandom % 32) == 0) ? 11'($urandom) : 11'd0;
    policy = (($urandom % 64) == 0) ? !policy : policy;
    ready = 5'($urandom) & 5'($urandom);
  end

  initial policy = 1'b0;

  gm_ghm_fv dut (.*);
endmodule
