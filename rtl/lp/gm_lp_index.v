module gm_lp_index (
    gm_lp_pc,
    gm_lp_off,
    gm_lp_set,
    gm_lp_tag
);

  `include "gm_defs.vh"

  input [GM_VA_W-1:0] gm_lp_pc;
  input [GM_HW_OFF_W-1:0] gm_lp_off;
  output [GM_LP_SET_W-1:0] gm_lp_set;
  output [GM_LP_TAG_W-1:0] gm_lp_tag;

  // branch address
  // The halfword index wraps inside the line, so the line address bits never see a carry.
  wire [4:0] gm_lp_hw;
  wire [GM_VA_W-1:0] gm_lp_addr;

  assign gm_lp_hw = gm_lp_pc[5:1] + {1'b0, gm_lp_off};
  assign gm_lp_addr = {gm_lp_pc[GM_VA_W-1:6], gm_lp_hw, 1'b0};

  assign gm_lp_set = gm_lp_addr[GM_LP_SET_LO_LSB+:GM_LP_SET_W] ^
      gm_lp_addr[GM_LP_SET_HI_LSB+:GM_LP_SET_W];
  assign gm_lp_tag = gm_lp_addr[GM_LP_TAG_LO_LSB+:GM_LP_TAG_W] ^
      gm_lp_addr[GM_LP_TAG_HI_LSB+:GM_LP_TAG_W];

  wire gm_lp_unused;
  assign gm_lp_unused = ^{gm_lp_addr[GM_VA_W-1:GM_LP_TAG_HI_LSB+GM_LP_TAG_W], gm_lp_addr[0], gm_lp_pc[0]};

endmodule
