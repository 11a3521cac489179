module gm_align_ctdecode (
    gm_align_word,
    gm_align_ct,
    gm_align_type
);

  `include "gm_defs.vh"

  input [31:0] gm_align_word;
  output gm_align_ct;
  output [GM_TYPE_W-1:0] gm_align_type;

  localparam [6:0] OP_BRANCH = 7'b1100011;
  localparam [6:0] OP_JAL = 7'b1101111;
  localparam [6:0] OP_JALR = 7'b1100111;

  wire [6:0] gm_align_opcode = gm_align_word[6:0];
  wire [2:0] gm_align_funct3 = gm_align_word[14:12];
  wire [4:0] gm_align_rd = gm_align_word[11:7];
  wire [4:0] gm_align_rs1 = gm_align_word[19:15];
  wire [2:0] gm_align_cfunct3 = gm_align_word[15:13];
  wire [4:0] gm_align_crs1 = gm_align_word[11:7];
  wire [4:0] gm_align_crs2 = gm_align_word[6:2];
  wire gm_align_rvc = gm_align_word[1:0] != 2'b11;

  // x1 and x5 are link registers
  wire gm_align_rd_link = (gm_align_rd == 5'd1) | (gm_align_rd == 5'd5);
  wire gm_align_rs1_link = (gm_align_rs1 == 5'd1) | (gm_align_rs1 == 5'd5);
  wire gm_align_crs1_link = (gm_align_crs1 == 5'd1) | (gm_align_crs1 == 5'd5);

  // 32-bit forms
  wire gm_align_branch = !gm_align_rvc & (gm_align_opcode == OP_BRANCH) &
      (gm_align_funct3[2:1] != 2'b01);
  wire gm_align_jal = !gm_align_rvc & (gm_align_opcode == OP_JAL);
  wire gm_align_jalr = !gm_align_rvc & (gm_align_opcode == OP_JALR) & (gm_align_funct3 == 3'd0);

  // compressed forms (c.jal is RV32 only)
  wire gm_align_cj = (gm_align_word[1:0] == 2'b01) & (gm_align_cfunct3 == 3'b101);
  wire gm_align_cb = (gm_align_word[1:0] == 2'b01) & (gm_align_cfunct3[2:1] == 2'b11);
  wire gm_align_cr = (gm_align_word[1:0] == 2'b10) & (gm_align_cfunct3 == 3'b100) &
      (gm_align_crs1 != 5'd0) & (gm_align_crs2 == 5'd0);
  wire gm_align_cjr = gm_align_cr & !gm_align_word[12];
  wire gm_align_cjalr = gm_align_cr & gm_align_word[12];

  reg [GM_TYPE_W-1:0] gm_align_type_d;
  always @(*) begin
    if (gm_align_branch | gm_align_cb) begin
      gm_align_type_d = GM_TYPE_COND;
    end else if (gm_align_jal) begin
      gm_align_type_d = gm_align_rd_link ? GM_TYPE_CALL : GM_TYPE_JUMP;
    end else if (gm_align_cj) begin
      gm_align_type_d = GM_TYPE_JUMP;
    end else if (gm_align_jalr) begin
      gm_align_type_d = gm_align_rd_link ? GM_TYPE_ICALL :
          gm_align_rs1_link ? GM_TYPE_RET : GM_TYPE_IJMP;
    end else if (gm_align_cjr) begin
      gm_align_type_d = gm_align_crs1_link ? GM_TYPE_RET : GM_TYPE_IJMP;
    end else begin
      gm_align_type_d = GM_TYPE_ICALL;
    end
  end

  assign gm_align_ct = gm_align_branch | gm_align_jal | gm_align_jalr | gm_align_cj |
      gm_align_cb | gm_align_cjr | gm_align_cjalr;
  assign gm_align_type = gm_align_type_d;

  wire gm_align_unused = &{1'b0, gm_align_word[31:20]};

endmodule
