module gm_btb_merge (
    gm_cfg_part_en,
    gm_btb_buf0,
    gm_btb_buf1,
    gm_btb_rv,
    gm_btb_in_b,
    gm_btb_need,
    gm_btb_p_col,
    gm_btb_c_col0,
    gm_btb_c_col1,
    gm_btb_c_owner,
    gm_btb_c_tag,
    gm_btb_p_tag,
    gm_btb_p_way,
    gm_btb_c_found,
    gm_btb_c_hitway,
    gm_btb_rr,
    gm_btb_pc_hi,
    gm_btb_c_tgt0,
    gm_btb_c_tgt1,
    gm_btb_c_pdi,
    gm_btb_s0_direct,
    gm_btb_s1_direct,
    gm_btb_p_exit,
    gm_btb_c_way,
    gm_btb_want_ftdi,
    gm_btb_want_way,
    gm_btb_pm,
    gm_btb_m_way,
    gm_btb_m_alloc,
    gm_btb_m_old,
    gm_btb_m_new,
    gm_btb_m_col,
    gm_btb_m_row
);

  `include "gm_defs.vh"

  localparam integer E_W = GM_BTB_E_W;
  localparam integer RB = GM_BTB_ROW_BITS;

  input gm_cfg_part_en;
  input [RB-1:0] gm_btb_buf0;
  input [RB-1:0] gm_btb_buf1;
  input [1:0] gm_btb_rv;
  input gm_btb_in_b;
  input [1:0] gm_btb_need;
  input [1:0] gm_btb_p_col;
  input [1:0] gm_btb_c_col0;
  input [1:0] gm_btb_c_col1;
  input [GM_OWNER_W-1:0] gm_btb_c_owner;
  input [GM_BTB_TAG_W-1:0] gm_btb_c_tag;
  input [GM_BTB_TAG_W-1:0] gm_btb_p_tag;
  input gm_btb_p_way;
  input gm_btb_c_found;
  input gm_btb_c_hitway;
  input gm_btb_rr;
  input [GM_VA_W-22:0] gm_btb_pc_hi;
  input [GM_VA_W-1:1] gm_btb_c_tgt0;
  input [GM_VA_W-1:1] gm_btb_c_tgt1;
  input [GM_DINFO_W-1:0] gm_btb_c_pdi;
  input gm_btb_s0_direct;
  input gm_btb_s1_direct;
  input [GM_EXIT_W-1:0] gm_btb_p_exit;
  input gm_btb_c_way;
  input gm_btb_want_ftdi;
  input gm_btb_want_way;
  output gm_btb_pm;
  output reg gm_btb_m_way;
  output reg gm_btb_m_alloc;
  output reg [E_W-1:0] gm_btb_m_old;
  output reg [E_W-1:0] gm_btb_m_new;
  output reg [1:0] gm_btb_m_col;
  output reg [RB-1:0] gm_btb_m_row;

  // merge inputs
  wire [RB-1:0] gm_btb_vmask;
  wire [RB-1:0] gm_btb_rowm0;
  wire [RB-1:0] gm_btb_rowm1;
  wire [1:0] gm_btb_col0;
  wire [1:0] gm_btb_col1;
  wire [E_W-1:0] gm_btb_e0;
  wire [E_W-1:0] gm_btb_e1;

  genvar c;
  generate
    for (c = 0; c < GM_BTB_COLS; c = c + 1) begin : g_vmask
      assign gm_btb_vmask[c*E_W+:E_W] = {
        {(E_W - 1 - GM_BTB_E_VALID_BIT) {1'b0}}, 1'b1, {GM_BTB_E_VALID_BIT{1'b0}}
      };
    end
  endgenerate

  // entries of a row that was never written since the flush are invalid
  assign gm_btb_rowm0 = gm_btb_rv[0] ? gm_btb_buf0 : (gm_btb_buf0 & ~gm_btb_vmask);
  assign gm_btb_rowm1 = gm_btb_rv[1] ? gm_btb_buf1 : (gm_btb_buf1 & ~gm_btb_vmask);
  assign gm_btb_col0  = gm_btb_in_b ? gm_btb_p_col : gm_btb_c_col0;
  assign gm_btb_col1  = gm_btb_in_b ? gm_btb_p_col : gm_btb_c_col1;
  wire [E_W-1:0] gm_btb_cols0[0:GM_BTB_COLS-1];
  wire [E_W-1:0] gm_btb_cols1[0:GM_BTB_COLS-1];

  generate
    for (c = 0; c < GM_BTB_COLS; c = c + 1) begin : g_cols
      assign gm_btb_cols0[c] = gm_btb_rowm0[c*E_W+:E_W];
      assign gm_btb_cols1[c] = gm_btb_rowm1[c*E_W+:E_W];
    end
  endgenerate

  assign gm_btb_e0 = gm_btb_cols0[gm_btb_col0];
  assign gm_btb_e1 = gm_btb_cols1[gm_btb_col1];

  // entry matches
  wire gm_btb_v0;
  wire gm_btb_v1;
  wire gm_btb_own0;
  wire gm_btb_own1;
  wire gm_btb_cm0;
  wire gm_btb_cm1;

  assign gm_btb_v0 = gm_btb_e0[GM_BTB_E_VALID_BIT];
  assign gm_btb_v1 = gm_btb_e1[GM_BTB_E_VALID_BIT];
  assign gm_btb_own0 = gm_btb_e0[GM_BTB_E_OWNER_LSB+:GM_OWNER_W] == gm_btb_c_owner;
  assign gm_btb_own1 = gm_btb_e1[GM_BTB_E_OWNER_LSB+:GM_OWNER_W] == gm_btb_c_owner;
  assign gm_btb_cm0 = gm_btb_need[0] && gm_btb_v0 && (!gm_cfg_part_en || gm_btb_own0) &&
      (gm_btb_e0[GM_BTB_E_TAG_LSB+:GM_BTB_TAG_W] == gm_btb_c_tag);
  assign gm_btb_cm1 = gm_btb_need[1] && gm_btb_v1 && (!gm_cfg_part_en || gm_btb_own1) &&
      (gm_btb_e1[GM_BTB_E_TAG_LSB+:GM_BTB_TAG_W] == gm_btb_c_tag);
  assign gm_btb_pm = gm_btb_p_way ?
      (gm_btb_v1 && (!gm_cfg_part_en || gm_btb_own1) &&
       (gm_btb_e1[GM_BTB_E_TAG_LSB+:GM_BTB_TAG_W] == gm_btb_p_tag)) :
      (gm_btb_v0 && (!gm_cfg_part_en || gm_btb_own0) &&
       (gm_btb_e0[GM_BTB_E_TAG_LSB+:GM_BTB_TAG_W] == gm_btb_p_tag));

  // stored targets
  wire [GM_BTBT_W-1:0] gm_btb_t0_enc;
  wire [GM_BTBT_W-1:0] gm_btb_t1_enc;
  wire [GM_VA_W-22:0] gm_btb_pc_up;
  wire [GM_VA_W-22:0] gm_btb_pc_down;
  wire [1:0] gm_btb_t0_region;
  wire [1:0] gm_btb_t1_region;

  assign gm_btb_pc_up = gm_btb_pc_hi + 1'b1;
  assign gm_btb_pc_down = gm_btb_pc_hi - 1'b1;
  assign gm_btb_t0_region = (gm_btb_c_tgt0[GM_VA_W-1:21] == gm_btb_pc_up) ? GM_REGION_UP :
      (gm_btb_c_tgt0[GM_VA_W-1:21] == gm_btb_pc_down) ? GM_REGION_DOWN : GM_REGION_SAME;
  assign gm_btb_t1_region = (gm_btb_c_tgt1[GM_VA_W-1:21] == gm_btb_pc_up) ? GM_REGION_UP :
      (gm_btb_c_tgt1[GM_VA_W-1:21] == gm_btb_pc_down) ? GM_REGION_DOWN : GM_REGION_SAME;
  assign gm_btb_t0_enc[GM_BTB_T_REGION_LSB+:2] = gm_btb_t0_region;
  assign gm_btb_t0_enc[GM_BTB_T_LOW_LSB+:GM_BTBT_LOW_W] = gm_btb_c_tgt0[GM_BTBT_LOW_W:1];
  assign gm_btb_t1_enc[GM_BTB_T_REGION_LSB+:2] = gm_btb_t1_region;
  assign gm_btb_t1_enc[GM_BTB_T_LOW_LSB+:GM_BTBT_LOW_W] = gm_btb_c_tgt1[GM_BTBT_LOW_W:1];

  // merge
  reg [E_W-1:0] gm_btb_m_fresh;
  reg [E_W-1:0] gm_btb_m_upd;
  reg [2:0] gm_btb_m_ways;
  integer col;

  // way bit of the exit that reached this block
  always @* begin
    gm_btb_m_ways = gm_btb_m_old[GM_BTBE_WAYS_LSB+:3];
    case (gm_btb_p_exit)
      GM_EXIT_FALL: gm_btb_m_ways[GM_BTBE_WAY_FALL] = gm_btb_c_way;
      GM_EXIT_SLOT0: gm_btb_m_ways[GM_BTBE_WAY_SLOT0] = gm_btb_c_way;
      GM_EXIT_SLOT1: gm_btb_m_ways[GM_BTBE_WAY_SLOT1] = gm_btb_c_way;
      default: gm_btb_m_ways = gm_btb_m_old[GM_BTBE_WAYS_LSB+:3];
    endcase
  end

  always @* begin
    gm_btb_m_fresh = {E_W{1'b0}};
    gm_btb_m_fresh[GM_BTB_E_VALID_BIT] = 1'b1;
    gm_btb_m_fresh[GM_BTB_E_OWNER_LSB+:GM_OWNER_W] = gm_btb_c_owner;
    gm_btb_m_fresh[GM_BTB_E_TAG_LSB+:GM_BTB_TAG_W] = gm_btb_c_tag;

    gm_btb_m_alloc = 1'b0;
    if (gm_btb_in_b) begin
      gm_btb_m_way = gm_btb_p_way;
    end else if (gm_btb_c_found) begin
      gm_btb_m_way   = gm_btb_c_hitway;
      gm_btb_m_alloc = !(gm_btb_c_hitway ? gm_btb_cm1 : gm_btb_cm0);
    end else if (gm_btb_cm0 || gm_btb_cm1) begin
      gm_btb_m_way = !gm_btb_cm0;
    end else begin
      gm_btb_m_alloc = 1'b1;
      if (!gm_btb_v0) begin
        gm_btb_m_way = 1'b0;
      end else if (!gm_btb_v1) begin
        gm_btb_m_way = 1'b1;
      end else if (gm_cfg_part_en && !gm_btb_own0) begin
        gm_btb_m_way = 1'b0;
      end else if (gm_cfg_part_en && !gm_btb_own1) begin
        gm_btb_m_way = 1'b1;
      end else begin
        gm_btb_m_way = gm_btb_rr;
      end
    end

    gm_btb_m_old = gm_btb_m_way ? gm_btb_e1 : gm_btb_e0;
    gm_btb_m_col = gm_btb_m_way ? gm_btb_col1 : gm_btb_col0;
    gm_btb_m_upd = gm_btb_m_alloc ? gm_btb_m_fresh : gm_btb_m_old;
    gm_btb_m_new = gm_btb_m_upd;

    if (!gm_btb_in_b) begin
      gm_btb_m_new[GM_BTBE_DINFO_LSB+:GM_DINFO_W] = gm_btb_c_pdi;
      if (gm_btb_s0_direct) begin
        gm_btb_m_new[GM_BTBE_TGT0_LSB+:GM_BTBT_W] = gm_btb_t0_enc;
      end
      if (gm_btb_s1_direct) begin
        gm_btb_m_new[GM_BTBE_TGT1_LSB+:GM_BTBT_W] = gm_btb_t1_enc;
      end
    end else if (gm_btb_pm) begin
      if (gm_btb_want_ftdi) begin
        gm_btb_m_new[GM_BTBE_FTDI_LSB+:GM_DINFO_W] = gm_btb_c_pdi;
        gm_btb_m_new[GM_BTBE_FTDI_VALID_BIT] = 1'b1;
      end
      if (gm_btb_want_way) begin
        gm_btb_m_new[GM_BTBE_WAYS_LSB+:3] = gm_btb_m_ways;
      end
    end

    gm_btb_m_row = gm_btb_m_way ? gm_btb_rowm1 : gm_btb_rowm0;
    for (col = 0; col < GM_BTB_COLS; col = col + 1) begin
      if (gm_btb_m_col == col[1:0]) begin
        gm_btb_m_row[col*E_W+:E_W] = gm_btb_m_new;
      end
    end
  end

endmodule
