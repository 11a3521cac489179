module gm_align_predecode (
    gm_align_data,
    gm_align_pc_low,
    gm_align_rvc,
    gm_align_start0,
    gm_align_start1,
    gm_align_ctv,
    gm_align_ctt,
    gm_align_avail
);

  `include "gm_defs.vh"

  input [255:0] gm_align_data;
  input [4:0] gm_align_pc_low;
  output [GM_BLK_HW-1:0] gm_align_rvc;
  output [GM_BLK_HW-1:0] gm_align_start0;
  output [GM_BLK_HW-1:0] gm_align_start1;
  output [GM_BLK_HW-1:0] gm_align_ctv;
  output [GM_BLK_HW*GM_TYPE_W-1:0] gm_align_ctt;
  output [GM_BLK_HW-1:0] gm_align_avail;

  wire [271:0] gm_align_padded = {16'd0, gm_align_data};
  wire [GM_BLK_HW-1:0] gm_align_ct_raw;

  genvar i;
  generate
    for (i = 0; i < GM_BLK_HW; i = i + 1) begin : g_hw
      wire [31:0] gm_align_word = gm_align_rvc[i] ? {16'd0, gm_align_padded[16*i+:16]} :
          gm_align_padded[16*i+:32];

      assign gm_align_rvc[i] = gm_align_data[16*i+:2] != 2'b11;

      gm_align_ctdecode u_ctdecode (
          .gm_align_word(gm_align_word),
          .gm_align_ct  (gm_align_ct_raw[i]),
          .gm_align_type(gm_align_ctt[GM_TYPE_W*i+:GM_TYPE_W])
      );

      // the last halfword cannot start a whole 32-bit instruction
      if (i == GM_BLK_HW - 1) begin : g_last
        assign gm_align_ctv[i] = gm_align_ct_raw[i] & gm_align_rvc[i];
      end else begin : g_inner
        assign gm_align_ctv[i] = gm_align_ct_raw[i];
      end

      // halfwords up to the line end
      localparam [4:0] HW_INDEX = i;
      assign gm_align_avail[i] = !gm_align_pc_low[4] |
          ({1'b0, gm_align_pc_low[3:0]} + HW_INDEX <= 5'd15);
    end
  endgenerate

  // instruction starts, with and without a carried first half
  reg [GM_BLK_HW-1:0] gm_align_start0_d;
  reg [GM_BLK_HW-1:0] gm_align_start1_d;
  integer k;
  always @(*) begin
    gm_align_start0_d[0] = 1'b1;
    gm_align_start1_d[0] = 1'b0;
    for (k = 1; k < GM_BLK_HW; k = k + 1) begin
      gm_align_start0_d[k] = !gm_align_start0_d[k-1] | gm_align_rvc[k-1];
      gm_align_start1_d[k] = !gm_align_start1_d[k-1] | gm_align_rvc[k-1];
    end
  end

  assign gm_align_start0 = gm_align_start0_d;
  assign gm_align_start1 = gm_align_start1_d;

endmodule
