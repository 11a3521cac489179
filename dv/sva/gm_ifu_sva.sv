module gm_ifu_sva (
    input logic clk,
    input logic rst_n,
    input logic [1:0] gm_cfg_priv,
    input logic [1:0] gm_cfg_mode,
    input logic [15:0] gm_cfg_asid,
    input logic [1:0] gm_itlb_cur_priv_q,
    input logic [1:0] gm_itlb_cur_mode_q,
    input logic [15:0] gm_itlb_cur_asid_q
);

  default clocking @(posedge clk);
  endclocking

  // the ITLB's own copy of the active mode never differs from gm_cfg's
  a_itlb_mode_copy : assert property (disable iff (!rst_n)
      gm_itlb_cur_priv_q == gm_cfg_priv && gm_itlb_cur_mode_q == gm_cfg_mode &&
      gm_itlb_cur_asid_q == gm_cfg_asid);

endmodule

`default_nettype none
bind gm_ifu gm_ifu_sva u_gm_ifu_sva (
    .clk(clk),
    .rst_n(gm_ifu_rst_n),
    .gm_cfg_priv(gm_cfg_priv),
    .gm_cfg_mode(gm_cfg_mode),
    .gm_cfg_asid(u_cfg.gm_cfg_act_asid_q),
    .gm_itlb_cur_priv_q(u_itlb.gm_itlb_cur_priv_q),
    .gm_itlb_cur_mode_q(u_itlb.gm_itlb_cur_mode_q),
    .gm_itlb_cur_asid_q(u_itlb.gm_itlb_cur_asid_q)
);
`default_nettype wire
