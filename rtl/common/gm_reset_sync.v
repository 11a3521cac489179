module gm_reset_sync (
    clk,
    rst_n,
    gm_rst_n_sync
);

  input clk;
  input rst_n;
  output gm_rst_n_sync;

  reg [1:0] gm_rst_sync_q;

  // assert asynchronously, release two edges later
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_rst_sync_q <= 2'b00;
    end else begin
      gm_rst_sync_q <= {gm_rst_sync_q[0], 1'b1};
    end
  end

  assign gm_rst_n_sync = gm_rst_sync_q[1];

endmodule
