// decode-information predictor metadata and checkpoint widths
localparam integer GM_DIP_META_W = 16;
localparam integer GM_DIP_SNAP_W = 40;

// return-decode table
localparam integer GM_DIP_RET_ENTRIES = 64;
localparam integer GM_DIP_RET_IDX_W = 6;
localparam integer GM_DIP_RET_TAG_W = 25;

// two-ahead table, two entries per row
localparam integer GM_DIP_TWO_ROWS = 256;
localparam integer GM_DIP_TWO_IDX_W = 8;
localparam integer GM_DIP_TWO_TAG_W = 36;
localparam integer GM_DIP_TWO_COLS = 2;
localparam integer GM_DIP_TWO_BITS = 128;
localparam integer GM_DIP_T_DINFO_LSB = 0;
localparam integer GM_DIP_T_TAG_LSB = GM_DINFO_W;
localparam integer GM_DIP_T_OWNER_LSB = GM_DIP_T_TAG_LSB + GM_DIP_TWO_TAG_W;
localparam integer GM_DIP_T_VALID_BIT = GM_DIP_T_OWNER_LSB + GM_OWNER_W;
localparam integer GM_DIP_T_W = GM_DIP_T_VALID_BIT + 1;

// metadata {hit, looked up, row}
localparam integer GM_DIP_M_IDX_LSB = 0;
localparam integer GM_DIP_M_LOOK_BIT = GM_DIP_TWO_IDX_W;
localparam integer GM_DIP_M_HIT_BIT = GM_DIP_M_LOOK_BIT + 1;

// checkpoint {read stage, output stage}
localparam integer GM_DIP_S_OUT_DINFO_LSB = 0;
localparam integer GM_DIP_S_OUT_HIT_BIT = GM_DINFO_W;
localparam integer GM_DIP_S_OUT_LOOK_BIT = GM_DIP_S_OUT_HIT_BIT + 1;
localparam integer GM_DIP_S_OUT_IDX_LSB = GM_DIP_S_OUT_LOOK_BIT + 1;
localparam integer GM_DIP_S_RD_IDX_LSB = GM_DIP_S_OUT_IDX_LSB + GM_DIP_TWO_IDX_W;
localparam integer GM_DIP_S_RD_VLD_BIT = GM_DIP_S_RD_IDX_LSB + GM_DIP_TWO_IDX_W;

// read stage kept per FTQ entry, the top of the checkpoint {valid, index}
localparam integer GM_DIP_AHEAD_W = GM_DIP_TWO_IDX_W + 1;

// hash bit positions
localparam integer GM_DIP_RET_IDX_HI_LSB = 6;
localparam integer GM_DIP_RET_TAG_LSB = 6;
localparam integer GM_DIP_RET_TAG_HI_LSB = 31;
localparam integer GM_DIP_TWO_IDX_HI_LSB = 9;
localparam integer GM_DIP_TWO_IDX_TOP_LSB = 17;
localparam integer GM_DIP_TWO_TAG_HI_LSB = 36;

// in-flight address bit: column of the two-ahead row
localparam integer GM_DIP_FLIGHT_BIT = 3;
