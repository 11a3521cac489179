module gm_clock_gate (
    clk,
    enable,
    test_enable,
    gclk
);

  input clk;
  input enable;
  input test_enable;
  output gclk;

`ifdef GM_SYNTH
  // the standard-cell integrated clock gate
  ICGx1_ASAP7_75t_R u_icg (
      .CLK(clk),
      .ENA(enable),
      .SE(test_enable),
      .GCLK(gclk)
  );
`else
  reg gm_cg_en_l;

  // latch open while the clock is low
  always @(*) begin
    if (!clk) begin
      gm_cg_en_l = enable | test_enable;
    end
  end

  assign gclk = clk & gm_cg_en_l;
`endif

endmodule
