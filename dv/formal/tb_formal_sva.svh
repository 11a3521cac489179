  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned seed = 1;
  int unsigned cycles = 4000;

  always #5 clk = ~clk;

  // reset, then random inputs driven away from the clock edge
  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", cycles));
    void'($urandom(seed));
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (cycles) @(posedge clk);
    $display("%s: %0d cycles, seed %0d, done", `GM_FV_NAME, cycles, seed);
    $finish;
  end
