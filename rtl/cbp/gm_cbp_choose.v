module gm_cbp_choose (
    gm_cbp_tc_p1,
    gm_cbp_bc_p1,
    gm_cbp_bok_p1,
    gm_cbp_pick_p1
);

  `include "gm_defs.vh"

  input [GM_CBP_TABLES*GM_CBP_TC_W-1:0] gm_cbp_tc_p1;
  input [3:0] gm_cbp_bc_p1;
  input gm_cbp_bok_p1;
  output [GM_CBP_PC_W-1:0] gm_cbp_pick_p1;

  integer t;

  // table entry {u, ctr1, ctr0, hit}
  reg [3:0] gm_cbp_hit;
  reg [7:0] gm_cbp_u;
  reg [2:0] gm_cbp_prov;
  reg [2:0] gm_cbp_alt;
  reg [5:0] gm_cbp_pctr;
  reg [5:0] gm_cbp_actr;
  reg [1:0] gm_cbp_pu;

  always @(*) begin
    gm_cbp_prov = 3'd0;
    gm_cbp_alt  = 3'd0;
    gm_cbp_pctr = 6'd0;
    gm_cbp_actr = 6'd0;
    gm_cbp_pu   = 2'd0;
    for (t = 0; t < GM_CBP_TABLES; t = t + 1) begin
      gm_cbp_hit[t] = gm_cbp_tc_p1[t*GM_CBP_TC_W+GM_CBP_TC_HIT_BIT];
      gm_cbp_u[t*2+:2] = gm_cbp_tc_p1[t*GM_CBP_TC_W+GM_CBP_TC_U_LSB+:2];
      if (gm_cbp_hit[t]) begin
        gm_cbp_alt  = gm_cbp_prov;
        gm_cbp_actr = gm_cbp_pctr;
        gm_cbp_prov = t[2:0] + 3'd1;
        gm_cbp_pctr = gm_cbp_tc_p1[t*GM_CBP_TC_W+GM_CBP_TC_CTR_LSB+:6];
        gm_cbp_pu   = gm_cbp_tc_p1[t*GM_CBP_TC_W+GM_CBP_TC_U_LSB+:2];
      end
    end
  end

  // predictions, alternate for a fresh entry that is still weak
  wire [1:0] gm_cbp_bpred;
  wire [1:0] gm_cbp_apred;
  wire [1:0] gm_cbp_weak;
  wire [1:0] gm_cbp_taken;

  assign gm_cbp_bpred = {gm_cbp_bok_p1 && gm_cbp_bc_p1[3], gm_cbp_bok_p1 && gm_cbp_bc_p1[1]};
  assign gm_cbp_apred = (gm_cbp_alt != 3'd0) ? {gm_cbp_actr[5], gm_cbp_actr[2]} : gm_cbp_bpred;
  assign gm_cbp_weak[0] = (gm_cbp_pctr[2:0] == 3'd3) || (gm_cbp_pctr[2:0] == 3'd4);
  assign gm_cbp_weak[1] = (gm_cbp_pctr[5:3] == 3'd3) || (gm_cbp_pctr[5:3] == 3'd4);
  assign gm_cbp_taken[0] = (gm_cbp_prov == 3'd0) ? gm_cbp_bpred[0] :
                           (gm_cbp_pu == 2'd0 && gm_cbp_weak[0]) ? gm_cbp_apred[0] : gm_cbp_pctr[2];
  assign gm_cbp_taken[1] = (gm_cbp_prov == 3'd0) ? gm_cbp_bpred[1] :
                           (gm_cbp_pu == 2'd0 && gm_cbp_weak[1]) ? gm_cbp_apred[1] : gm_cbp_pctr[5];

  assign gm_cbp_pick_p1 = {
    gm_cbp_taken, gm_cbp_actr, gm_cbp_pctr, gm_cbp_alt, gm_cbp_prov, gm_cbp_bc_p1, gm_cbp_u
  };

endmodule
