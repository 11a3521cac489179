module gm_align_target (
    gm_align_word,
    gm_align_pc,
    gm_align_target
);

  `include "gm_defs.vh"

  input [31:0] gm_align_word;
  input [GM_VA_W-1:0] gm_align_pc;
  output [GM_VA_W-1:0] gm_align_target;

  wire gm_align_rvc = gm_align_word[1:0] != 2'b11;

  // immediates of the direct forms
  wire [20:0] gm_align_imm_b = {
    {8{gm_align_word[31]}},
    gm_align_word[31],
    gm_align_word[7],
    gm_align_word[30:25],
    gm_align_word[11:8],
    1'b0
  };
  wire [20:0] gm_align_imm_j = {
    gm_align_word[31], gm_align_word[19:12], gm_align_word[20], gm_align_word[30:21], 1'b0
  };
  wire [20:0] gm_align_imm_cj = {
    {9{gm_align_word[12]}},
    gm_align_word[12],
    gm_align_word[8],
    gm_align_word[10:9],
    gm_align_word[6],
    gm_align_word[7],
    gm_align_word[2],
    gm_align_word[11],
    gm_align_word[5:3],
    1'b0
  };
  wire [20:0] gm_align_imm_cb = {
    {12{gm_align_word[12]}},
    gm_align_word[12],
    gm_align_word[6:5],
    gm_align_word[2],
    gm_align_word[11:10],
    gm_align_word[4:3],
    1'b0
  };

  reg [20:0] gm_align_imm;
  always @(*) begin
    if (gm_align_rvc) begin
      gm_align_imm = gm_align_word[14] ? gm_align_imm_cb : gm_align_imm_cj;
    end else begin
      gm_align_imm = gm_align_word[2] ? gm_align_imm_j : gm_align_imm_b;
    end
  end

  assign gm_align_target = gm_align_pc + {{(GM_VA_W - 21) {gm_align_imm[20]}}, gm_align_imm};

endmodule
