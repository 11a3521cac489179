// btb metadata and checkpoint widths
localparam integer GM_BTB_META_W = 48;
localparam integer GM_BTB_SNAP_W = 687;

// stored entry, whose low bits are the final-selection layout
localparam integer GM_BTB_TAG_W = 12;
localparam integer GM_BTB_E_TAG_LSB = GM_BTBE_W;
localparam integer GM_BTB_E_VALID_BIT = GM_BTB_E_TAG_LSB + GM_BTB_TAG_W;
localparam integer GM_BTB_E_OWNER_LSB = GM_BTB_E_VALID_BIT + 1;
localparam integer GM_BTB_E_W = GM_BTB_E_OWNER_LSB + GM_OWNER_W;
localparam integer GM_BTB_COLS = 4;
localparam integer GM_BTB_ROW_BITS = GM_BTB_COLS * GM_BTB_E_W;

// entry inside the read pipeline: valid and owner reduced to one bit
localparam integer GM_BTB_P_OK_BIT = GM_BTB_E_VALID_BIT;
localparam integer GM_BTB_P_W = GM_BTB_E_VALID_BIT + 1;

// in-flight address bit of each way
localparam integer GM_BTB_W0_FLIGHT_BIT = 4;
localparam integer GM_BTB_W1_FLIGHT_BIT = 2;

// row fields sized for the largest build
localparam integer GM_BTB_ROW_MAX_W = 10;

// metadata {dinfo of the hit entry, hit, looked up, columns, rows}
localparam integer GM_BTB_M_ROW0_LSB = 0;
localparam integer GM_BTB_M_ROW1_LSB = GM_BTB_ROW_MAX_W;
localparam integer GM_BTB_M_COL0_LSB = 2 * GM_BTB_ROW_MAX_W;
localparam integer GM_BTB_M_COL1_LSB = GM_BTB_M_COL0_LSB + 2;
localparam integer GM_BTB_M_LOOK_BIT = GM_BTB_M_COL1_LSB + 2;
localparam integer GM_BTB_M_HIT_LSB = GM_BTB_M_LOOK_BIT + 1;
localparam integer GM_BTB_M_DINFO_LSB = GM_BTB_M_HIT_LSB + 2;

// checkpoint {read stage, middle stage, output stage}
localparam integer GM_BTB_S_OUT_E_LSB = 0;
localparam integer GM_BTB_S_OUT_ROW_LSB = GM_BTB_S_OUT_E_LSB + 2 * GM_BTB_P_W;
localparam integer GM_BTB_S_OUT_COL_LSB = GM_BTB_S_OUT_ROW_LSB + 2 * GM_BTB_ROW_MAX_W;
localparam integer GM_BTB_S_OUT_VLD_BIT = GM_BTB_S_OUT_COL_LSB + 4;
localparam integer GM_BTB_S_MID_E_LSB = GM_BTB_S_OUT_VLD_BIT + 1;
localparam integer GM_BTB_S_MID_ROW_LSB = GM_BTB_S_MID_E_LSB + 4 * GM_BTB_P_W;
localparam integer GM_BTB_S_MID_COL_LSB = GM_BTB_S_MID_ROW_LSB + 2 * GM_BTB_ROW_MAX_W;
localparam integer GM_BTB_S_MID_VLD_BIT = GM_BTB_S_MID_COL_LSB + 2;
localparam integer GM_BTB_S_RD_ROW_LSB = GM_BTB_S_MID_VLD_BIT + 1;
localparam integer GM_BTB_S_RD_VLD_BIT = GM_BTB_S_RD_ROW_LSB + 2 * GM_BTB_ROW_MAX_W;

// read stage kept per FTQ entry, the top of the checkpoint {valid, row of way 1, row of way 0}
localparam integer GM_BTB_AHEAD_W = 2 * GM_BTB_ROW_MAX_W + 1;

// partial tag: two folded halves of start address bits 24:1
localparam integer GM_BTB_TAG_LO_LSB = 1;
localparam integer GM_BTB_TAG_HI_LSB = 13;

// stored target {region, address bits 20:1}
localparam integer GM_BTB_T_LOW_LSB = 0;
localparam integer GM_BTB_T_REGION_LSB = GM_BTBT_LOW_W;

// training pipeline: operation queue and write queue depths
localparam integer GM_BTB_OPQ_DEPTH = 8;
localparam integer GM_BTB_WQ_DEPTH = 4;

// cycles an operation waits for a bank before it takes the prediction's port (all ones)
localparam integer GM_BTB_WAIT_W = 5;

// cycles after the repair cycle of a redirect in which a starved operation does not steal
localparam integer GM_BTB_QUIET_W = 3;
localparam integer GM_BTB_QUIET = 4;
