module gm_icache_victim (
    gm_icache_vc_valid_row,
    gm_icache_vc_nru_row,
    gm_icache_vc_held,
    gm_icache_vc_victim,
    gm_icache_vc_victim_ok
);

  parameter integer IC_WAYS = 4;
  parameter integer WAY_W = 2;

  input [IC_WAYS-1:0] gm_icache_vc_valid_row;
  input [IC_WAYS-1:0] gm_icache_vc_nru_row;
  input [IC_WAYS-1:0] gm_icache_vc_held;
  output [WAY_W-1:0] gm_icache_vc_victim;
  output gm_icache_vc_victim_ok;

  wire [IC_WAYS-1:0] gm_icache_free;
  wire [IC_WAYS-1:0] gm_icache_empty;
  wire [IC_WAYS-1:0] gm_icache_old;
  reg [WAY_W-1:0] gm_icache_first_empty;
  reg [WAY_W-1:0] gm_icache_first_old;
  reg [WAY_W-1:0] gm_icache_first_free;
  integer w;

  assign gm_icache_free  = ~gm_icache_vc_held;
  assign gm_icache_empty = gm_icache_free & ~gm_icache_vc_valid_row;
  assign gm_icache_old   = gm_icache_free & ~gm_icache_vc_nru_row;

  always @(*) begin
    gm_icache_first_empty = {WAY_W{1'b0}};
    gm_icache_first_old   = {WAY_W{1'b0}};
    gm_icache_first_free  = {WAY_W{1'b0}};
    for (w = IC_WAYS - 1; w >= 0; w = w - 1) begin
      if (gm_icache_empty[w]) begin
        gm_icache_first_empty = w[WAY_W-1:0];
      end
      if (gm_icache_old[w]) begin
        gm_icache_first_old = w[WAY_W-1:0];
      end
      if (gm_icache_free[w]) begin
        gm_icache_first_free = w[WAY_W-1:0];
      end
    end
  end

  assign gm_icache_vc_victim = (|gm_icache_empty) ? gm_icache_first_empty :
                  (|gm_icache_old) ? gm_icache_first_old : gm_icache_first_free;
  assign gm_icache_vc_victim_ok = |gm_icache_free;

endmodule
