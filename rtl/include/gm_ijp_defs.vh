// indirect predictor geometry
localparam integer GM_IJP_ROW_W = 8;
localparam integer GM_IJP_TAG_W = 6;
localparam integer GM_IJP_TGT_W = 55;
localparam integer GM_IJP_COLS = 4;

// port cycles a training access waits before it takes the prediction's cycle
localparam integer GM_IJP_WAIT_LIMIT = 31;

// entry {valid, confidence, tag, target bits 55:1}, owner kept per row
localparam integer GM_IJP_ENT_TGT_LSB = 0;
localparam integer GM_IJP_ENT_TAG_LSB = 55;
localparam integer GM_IJP_ENT_CONF_LSB = 61;
localparam integer GM_IJP_ENT_VALID_BIT = 63;
localparam integer GM_IJP_ENT_W = 64;

// in-flight bits of B(k-2) and B(k-1)
localparam integer GM_IJP_FLY2 = 7;
localparam integer GM_IJP_FLY1 = 8;

// metadata {tag, col, row, confidence, hit, valid}
localparam integer GM_IJP_META_VALID_BIT = 0;
localparam integer GM_IJP_META_HIT_BIT = 1;
localparam integer GM_IJP_META_CONF_LSB = 2;
localparam integer GM_IJP_META_ROW_LSB = 4;
localparam integer GM_IJP_META_COL_LSB = 12;
localparam integer GM_IJP_META_TAG_LSB = 14;
localparam integer GM_IJP_META_W = 20;

// stage registers: s2 {tag, row}, s1 {two ways of {target, conf, hit}, col[1], tag, row},
// s0 {target, conf, hit, col, tag, row}
localparam integer GM_IJP_WAY_W = 1 + 2 + GM_IJP_TGT_W;
localparam integer GM_IJP_S2_W = GM_IJP_ROW_W + GM_IJP_TAG_W;
localparam integer GM_IJP_S1_W = GM_IJP_S2_W + 1 + 2 * GM_IJP_WAY_W;
localparam integer GM_IJP_S0_W = GM_IJP_S2_W + 2 + GM_IJP_WAY_W;

// checkpoint {valid s0..s2, s0, s1, s2}
localparam integer GM_IJP_SNAP_S2_LSB = 0;
localparam integer GM_IJP_SNAP_S1_LSB = GM_IJP_S2_W;
localparam integer GM_IJP_SNAP_S0_LSB = GM_IJP_SNAP_S1_LSB + GM_IJP_S1_W;
localparam integer GM_IJP_SNAP_V_LSB = GM_IJP_SNAP_S0_LSB + GM_IJP_S0_W;
localparam integer GM_IJP_SNAP_W = GM_IJP_SNAP_V_LSB + 3;

// read stage kept per FTQ entry {s2 valid, s2}
localparam integer GM_IJP_AHEAD_W = GM_IJP_S2_W + 1;
