module gm_btb_merge (
    gm_cfg_part_en,
    gm_btb_buf0,
    gm_btb_buf1,
    gm_btb_rv,
    gm_btb_is_b,
    gm_btb_need,
    gm_btb_col0,
    gm_btb_col1,
    gm_btb_owner,
    gm_btb_tag,
    gm_btb_found,
    gm_btb_hitway,
    gm_btb_rr,
    gm_btb_pdi,
    gm_btb_t0_enc,
    gm_btb_t1_enc,
    gm_btb_s0_direct,
    gm_btb_s1_direct,
    gm_btb_exit,
    gm_btb_c_way,
    gm_btb_set_ftdi,
    gm_btb_set_way,
    gm_btb_m_way,
    gm_btb_m_alloc,
    gm_btb_m_old,
    gm_btb_m_new,
    gm_btb_m_row
);

  `include "gm_defs.vh"

  localparam integer E_W = GM_BTB_E_W;
  localparam integer RB = GM_BTB_ROW_BITS;

  input gm_cfg_part_en;
  input [RB-1:0] gm_btb_buf0;
  input [RB-1:0] gm_btb_buf1;
  input [1:0] gm_btb_rv;
  input gm_btb_is_b;
  input [1:0] gm_btb_need;
  input [1:0] gm_btb_col0;
  input [1:0] gm_btb_col1;
  input [GM_OWNER_W-1:0] gm_btb_owner;
  input [GM_BTB_TAG_W-1:0] gm_btb_tag;
  input gm_btb_found;
  input gm_btb_hitway;
  input gm_btb_rr;
  input [GM_DINFO_W-1:0] gm_btb_pdi;
  input [GM_BTBT_W-1:0] gm_btb_t0_enc;
  input [GM_BTBT_W-1:0] gm_btb_t1_enc;
  input gm_btb_s0_direct;
  input gm_btb_s1_direct;
  input [GM_EXIT_W-1:0] gm_btb_exit;
  input gm_btb_c_way;
  input gm_btb_set_ftdi;
  input gm_btb_set_way;
  output reg gm_btb_m_way;
  output reg gm_btb_m_alloc;
  output reg [E_W-1:0] gm_btb_m_old;
  output reg [E_W-1:0] gm_btb_m_new;
  output reg [RB-1:0] gm_btb_m_row;

  // merge inputs
  wire [ RB-1:0] gm_btb_vmask;
  wire [ RB-1:0] gm_btb_rowm0;
  wire [ RB-1:0] gm_btb_rowm1;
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

  // entry matches against the operation's tag: the block's own for an own-entry operation,
  // the predecessor's for a predecessor operation
  wire gm_btb_v0;
  wire gm_btb_v1;
  wire gm_btb_own0;
  wire gm_btb_own1;
  wire gm_btb_cm0;
  wire gm_btb_cm1;

  assign gm_btb_v0 = gm_btb_e0[GM_BTB_E_VALID_BIT];
  assign gm_btb_v1 = gm_btb_e1[GM_BTB_E_VALID_BIT];
  assign gm_btb_own0 = gm_btb_e0[GM_BTB_E_OWNER_LSB+:GM_OWNER_W] == gm_btb_owner;
  assign gm_btb_own1 = gm_btb_e1[GM_BTB_E_OWNER_LSB+:GM_OWNER_W] == gm_btb_owner;
  assign gm_btb_cm0 = gm_btb_need[0] && gm_btb_v0 && (!gm_cfg_part_en || gm_btb_own0) &&
      (gm_btb_e0[GM_BTB_E_TAG_LSB+:GM_BTB_TAG_W] == gm_btb_tag);
  assign gm_btb_cm1 = gm_btb_need[1] && gm_btb_v1 && (!gm_cfg_part_en || gm_btb_own1) &&
      (gm_btb_e1[GM_BTB_E_TAG_LSB+:GM_BTB_TAG_W] == gm_btb_tag);

  // a predecessor whose lookup missed was allocated by the operation before, in either way
  wire gm_btb_b_way;
  wire gm_btb_pm;

  assign gm_btb_b_way = (gm_btb_need == 2'b11) ? !gm_btb_cm0 : gm_btb_need[1];
  assign gm_btb_pm = gm_btb_is_b && (gm_btb_b_way ? gm_btb_cm1 : gm_btb_cm0);

  // way bit of the exit that reached the block
  reg [2:0] gm_btb_m_ways;
  reg [1:0] gm_btb_m_col;

  always @* begin
    gm_btb_m_ways = gm_btb_m_old[GM_BTBE_WAYS_LSB+:3];
    case (gm_btb_exit)
      GM_EXIT_FALL: gm_btb_m_ways[GM_BTBE_WAY_FALL] = gm_btb_c_way;
      GM_EXIT_SLOT0: gm_btb_m_ways[GM_BTBE_WAY_SLOT0] = gm_btb_c_way;
      GM_EXIT_SLOT1: gm_btb_m_ways[GM_BTBE_WAY_SLOT1] = gm_btb_c_way;
      default: gm_btb_m_ways = gm_btb_m_old[GM_BTBE_WAYS_LSB+:3];
    endcase
  end

  // merge
  reg [E_W-1:0] gm_btb_m_fresh;
  reg [E_W-1:0] gm_btb_m_upd;
  integer col;

  always @* begin
    gm_btb_m_fresh = {E_W{1'b0}};
    gm_btb_m_fresh[GM_BTB_E_VALID_BIT] = 1'b1;
    gm_btb_m_fresh[GM_BTB_E_OWNER_LSB+:GM_OWNER_W] = gm_btb_owner;
    gm_btb_m_fresh[GM_BTB_E_TAG_LSB+:GM_BTB_TAG_W] = gm_btb_tag;

    gm_btb_m_alloc = 1'b0;
    if (gm_btb_is_b) begin
      gm_btb_m_way = gm_btb_b_way;
    end else if (gm_btb_found) begin
      gm_btb_m_way   = gm_btb_hitway;
      gm_btb_m_alloc = !(gm_btb_hitway ? gm_btb_cm1 : gm_btb_cm0);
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

    if (!gm_btb_is_b) begin
      gm_btb_m_new[GM_BTBE_DINFO_LSB+:GM_DINFO_W] = gm_btb_pdi;
      if (gm_btb_s0_direct) begin
        gm_btb_m_new[GM_BTBE_TGT0_LSB+:GM_BTBT_W] = gm_btb_t0_enc;
      end
      if (gm_btb_s1_direct) begin
        gm_btb_m_new[GM_BTBE_TGT1_LSB+:GM_BTBT_W] = gm_btb_t1_enc;
      end
    end else if (gm_btb_pm) begin
      if (gm_btb_set_ftdi) begin
        gm_btb_m_new[GM_BTBE_FTDI_LSB+:GM_DINFO_W] = gm_btb_pdi;
        gm_btb_m_new[GM_BTBE_FTDI_VALID_BIT] = 1'b1;
      end
      if (gm_btb_set_way) begin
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
