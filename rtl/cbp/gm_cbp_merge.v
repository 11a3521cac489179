module gm_cbp_merge (
    gm_cbp_row_t,
    gm_cbp_op_t,
    gm_cbp_uvalid_t,
    gm_cfg_part_en,
    gm_cbp_merged_t
);

  `include "gm_defs.vh"

  localparam integer RAM_W = 8 * GM_CBP_ENT_W;
  localparam [1:0] OP_UPDATE = 2'd0;
  localparam [1:0] OP_ALLOC = 2'd1;
  localparam [1:0] U_INC = 2'd1;
  localparam [1:0] U_DEC = 2'd2;

  input [RAM_W-1:0] gm_cbp_row_t;
  input [GM_CBP_OP_W-1:GM_CBP_OP_COL_LSB] gm_cbp_op_t;
  input gm_cbp_uvalid_t;
  input gm_cfg_part_en;
  output reg [RAM_W-1:0] gm_cbp_merged_t;

  function [2:0] ctr_step;
    input [2:0] ctr;
    input up;
    begin
      if (up) ctr_step = (ctr == 3'd7) ? ctr : ctr + 3'd1;
      else ctr_step = (ctr == 3'd0) ? ctr : ctr - 3'd1;
    end
  endfunction

  wire [2:0] gm_cbp_col_t;
  wire [1:0] gm_cbp_kind_t;
  wire [GM_CBP_TAG_W-1:0] gm_cbp_tag_t;
  wire [GM_OWNER_W-1:0] gm_cbp_owner_t;
  wire [1:0] gm_cbp_en_t;
  wire [1:0] gm_cbp_dir_t;
  wire [1:0] gm_cbp_uop_t;

  assign gm_cbp_col_t = gm_cbp_op_t[GM_CBP_OP_COL_LSB+:3];
  assign gm_cbp_kind_t = gm_cbp_op_t[GM_CBP_OP_KIND_LSB+:2];
  assign gm_cbp_tag_t = gm_cbp_op_t[GM_CBP_OP_TAG_LSB+:GM_CBP_TAG_W];
  assign gm_cbp_owner_t = gm_cbp_op_t[GM_CBP_OP_OWNER_LSB+:GM_OWNER_W];
  assign gm_cbp_en_t = gm_cbp_op_t[GM_CBP_OP_EN_LSB+:2];
  assign gm_cbp_dir_t = gm_cbp_op_t[GM_CBP_OP_DIR_LSB+:2];
  assign gm_cbp_uop_t = gm_cbp_op_t[GM_CBP_OP_U_LSB+:2];

  integer col;
  reg [GM_CBP_ENT_W-1:0] gm_cbp_ent;
  reg [1:0] gm_cbp_u;
  reg gm_cbp_match;

  always @(*) begin
    for (col = 0; col < 8; col = col + 1) begin
      gm_cbp_ent = gm_cbp_row_t[col*GM_CBP_ENT_W+:GM_CBP_ENT_W];
      gm_cbp_u = gm_cbp_uvalid_t ? gm_cbp_ent[GM_CBP_ENT_U_LSB+:2] : 2'd0;
      gm_cbp_match = gm_cbp_ent[GM_CBP_ENT_VALID_BIT] &&
          (gm_cbp_ent[GM_CBP_ENT_TAG_LSB+:GM_CBP_TAG_W] == gm_cbp_tag_t) &&
          (!gm_cfg_part_en || gm_cbp_ent[GM_CBP_ENT_OWNER_LSB+:GM_OWNER_W] == gm_cbp_owner_t);
      if (col[2:0] == gm_cbp_col_t) begin
        if (gm_cbp_kind_t == OP_ALLOC) begin
          gm_cbp_ent = {GM_CBP_ENT_W{1'b0}};
          gm_cbp_ent[GM_CBP_ENT_TAG_LSB+:GM_CBP_TAG_W] = gm_cbp_tag_t;
          gm_cbp_ent[GM_CBP_ENT_CTR0_LSB+:3] = (gm_cbp_en_t[0] && gm_cbp_dir_t[0]) ? 3'd4 : 3'd3;
          gm_cbp_ent[GM_CBP_ENT_CTR1_LSB+:3] = (gm_cbp_en_t[1] && gm_cbp_dir_t[1]) ? 3'd4 : 3'd3;
          gm_cbp_ent[GM_CBP_ENT_VALID_BIT] = 1'b1;
          gm_cbp_ent[GM_CBP_ENT_OWNER_LSB+:GM_OWNER_W] = gm_cbp_owner_t;
          gm_cbp_u = 2'd0;
        end else if (gm_cbp_kind_t == OP_UPDATE) begin
          if (gm_cbp_match) begin
            if (gm_cbp_en_t[0]) begin
              gm_cbp_ent[GM_CBP_ENT_CTR0_LSB+:3] =
                  ctr_step(gm_cbp_ent[GM_CBP_ENT_CTR0_LSB+:3], gm_cbp_dir_t[0]);
            end
            if (gm_cbp_en_t[1]) begin
              gm_cbp_ent[GM_CBP_ENT_CTR1_LSB+:3] =
                  ctr_step(gm_cbp_ent[GM_CBP_ENT_CTR1_LSB+:3], gm_cbp_dir_t[1]);
            end
            if (gm_cbp_uop_t == U_INC && gm_cbp_u != 2'd3) gm_cbp_u = gm_cbp_u + 2'd1;
            if (gm_cbp_uop_t == U_DEC && gm_cbp_u != 2'd0) gm_cbp_u = gm_cbp_u - 2'd1;
          end
        end else if (gm_cbp_ent[GM_CBP_ENT_VALID_BIT] && gm_cbp_u != 2'd0) begin
          gm_cbp_u = gm_cbp_u - 2'd1;
        end
      end
      gm_cbp_ent[GM_CBP_ENT_U_LSB+:2] = gm_cbp_u;
      gm_cbp_merged_t[col*GM_CBP_ENT_W+:GM_CBP_ENT_W] = gm_cbp_ent;
    end
  end

endmodule
