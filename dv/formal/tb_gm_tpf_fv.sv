`define GM_FV_NAME "tpf"
module tb_gm_tpf_fv;
  `include "tb_formal_sva.svh"

  logic tpf_en, flush, change, new_part, new_owner, trig_valid, fill_valid;
  logic fill_owner, fill_hinted, fill_rec_en, fill_l2miss, hint_ready;
  logic [49:0] trig_line, fill_line;

  function automatic logic [49:0] pick_line();
    return {41'd0, 1'($urandom), 7'd0, 1'($urandom)};
  endfunction

  // four lines in two sets, fills about one in three cycles, rare changes
  always @(negedge clk) begin
    tpf_en = ($urandom % 400) != 0 || !tpf_en;
    flush = ($urandom % 300) == 0;
    change = ($urandom % 100) == 0;
    new_part = ($urandom % 2) == 0;
    new_owner = ($urandom % 4) == 0;
    trig_valid = ($urandom % 4) == 0;
    trig_line = pick_line();
    fill_valid = ($urandom % 3) == 0;
    fill_line = pick_line();
    fill_owner = ($urandom % 4) == 0;
    {fill_hinted, fill_l2miss} = 2'($urandom);
    fill_rec_en = ($urandom % 8) != 0;
    hint_ready = ($urandom % 3) != 0;
  end

  initial tpf_en = 1'b1;

  gm_tpf_fv dut (.*);

  // the run must send hints
  int hints = 0;
  always @(posedge clk) if (rst_n && dut.fire) hints++;
  final begin
    $display("tpf: %0d hints sent", hints);
    if (hints == 0) $error("Assertion failed in tb.a_flush_owner_sva: no hints");
  end
endmodule
