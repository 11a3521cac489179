// the shared set is declared whole and every unit uses a subset of it
/* verilator lint_off UNUSEDPARAM */

// addresses
localparam integer GM_VA_W = 56;
localparam integer GM_PA_W = 56;
localparam integer GM_XLEN = 64;
localparam integer GM_PPN_W = 44;
localparam integer GM_VPN_W = 36;
localparam integer GM_ASID_W = 16;
localparam integer GM_BLK_BYTES = 32;
localparam integer GM_LINE_BYTES = 64;
localparam integer GM_HW_OFF_W = 4;
localparam integer GM_BLK_HW = 16;

// slot types
localparam integer GM_TYPE_W = 3;
localparam [2:0] GM_TYPE_COND = 3'd0;
localparam [2:0] GM_TYPE_JUMP = 3'd1;
localparam [2:0] GM_TYPE_CALL = 3'd2;
localparam [2:0] GM_TYPE_RET = 3'd3;
localparam [2:0] GM_TYPE_IJMP = 3'd4;
localparam [2:0] GM_TYPE_ICALL = 3'd5;

// slot field {valid, type, last halfword offset}
localparam integer GM_SLOT_W = 8;
localparam integer GM_SLOT_OFF_LSB = 0;
localparam integer GM_SLOT_TYPE_LSB = 4;
localparam integer GM_SLOT_VALID_BIT = 7;

// decode information {straddle, end, slot1, slot0}
localparam integer GM_DINFO_W = 21;
localparam integer GM_DI_SLOT0_LSB = 0;
localparam integer GM_DI_SLOT1_LSB = 8;
localparam integer GM_DI_END_LSB = 16;
localparam integer GM_DI_STRADDLE_BIT = 20;

// block exit
localparam integer GM_EXIT_W = 2;
localparam [1:0] GM_EXIT_FALL = 2'd0;
localparam [1:0] GM_EXIT_SLOT0 = 2'd1;
localparam [1:0] GM_EXIT_SLOT1 = 2'd2;

// how a block was reached
localparam integer GM_REACH_W = 2;
localparam [1:0] GM_REACH_FALL = 2'd0;
localparam [1:0] GM_REACH_TAKEN = 2'd1;
localparam [1:0] GM_REACH_RET = 2'd2;
localparam [1:0] GM_REACH_RESTART = 2'd3;

// decode information source
localparam integer GM_DSRC_W = 3;
localparam [2:0] GM_DSRC_NONE = 3'd0;
localparam [2:0] GM_DSRC_OWN = 3'd1;
localparam [2:0] GM_DSRC_RET = 3'd2;
localparam [2:0] GM_DSRC_FTSUCC = 3'd3;
localparam [2:0] GM_DSRC_TWO = 3'd4;
localparam [2:0] GM_DSRC_REDIRECT = 3'd5;

// return stack operation
localparam integer GM_RAS_OP_W = 2;
localparam [1:0] GM_RAS_NONE = 2'd0;
localparam [1:0] GM_RAS_PUSH = 2'd1;
localparam [1:0] GM_RAS_POP = 2'd2;
localparam [1:0] GM_RAS_POPPUSH = 2'd3;

// owner {privilege, context}
localparam integer GM_OWNER_W = 6;
localparam integer GM_CTX_W = 4;
localparam integer GM_PRIV_W = 2;
localparam [1:0] GM_PRIV_U = 2'd0;
localparam [1:0] GM_PRIV_S = 2'd1;
localparam [1:0] GM_PRIV_M = 2'd3;

// translation mode
localparam integer GM_MODE_W = 2;
localparam [1:0] GM_MODE_BARE = 2'd0;
localparam [1:0] GM_MODE_SV39 = 2'd1;
localparam [1:0] GM_MODE_SV48 = 2'd2;

// epoch
localparam integer GM_EPOCH_W = 4;

// redirect kinds inside the block
localparam integer GM_RDR_W = 2;
localparam [1:0] GM_RDR_SERIAL = 2'd0;
localparam [1:0] GM_RDR_MISPRED = 2'd1;
localparam [1:0] GM_RDR_REFETCH = 2'd2;
localparam [1:0] GM_RDR_MISFETCH = 2'd3;

// resolve port kinds
localparam integer GM_RES_W = 2;
localparam [1:0] GM_RES_RESOLVED = 2'd0;
localparam [1:0] GM_RES_MISPREDICT = 2'd1;
localparam [1:0] GM_RES_REFETCH = 2'd2;

// serializing commands
localparam integer GM_SER_W = 2;
localparam [1:0] GM_SER_NONE = 2'd0;
localparam [1:0] GM_SER_FENCEI = 2'd1;
localparam [1:0] GM_SER_SFENCE = 2'd2;

// fetch exceptions
localparam integer GM_EXC_W = 2;
localparam [1:0] GM_EXC_NONE = 2'd0;
localparam [1:0] GM_EXC_ACCESS = 2'd1;
localparam [1:0] GM_EXC_PAGE = 2'd2;
localparam [3:0] GM_CAUSE_ACCESS = 4'd1;
localparam [3:0] GM_CAUSE_PAGE = 4'd12;

// structure enables and flushes
localparam integer GM_EN_W = 7;
localparam integer GM_EN_BIM = 0;
localparam integer GM_EN_TAGE = 1;
localparam integer GM_EN_BTB = 2;
localparam integer GM_EN_IJP = 3;
localparam integer GM_EN_RAS = 4;
localparam integer GM_EN_DIP = 5;
localparam integer GM_EN_IC = 6;
localparam integer GM_FL_W = 11;
localparam integer GM_FL_BIM = 0;
localparam integer GM_FL_TAGE = 1;
localparam integer GM_FL_BTB = 2;
localparam integer GM_FL_IJP = 3;
localparam integer GM_FL_RAS = 4;
localparam integer GM_FL_DIP = 5;
localparam integer GM_FL_IC = 6;
localparam integer GM_FL_ITLB = 7;
localparam integer GM_FL_HIST = 8;
localparam integer GM_FL_LP = 9;
localparam integer GM_FL_TPF = 10;

// fetch-block policy
localparam GM_POLICY_BYPASS1 = 1'b0;
localparam GM_POLICY_NOBYPASS = 1'b1;

// axi
localparam integer GM_AXI_ID_W = 2;
localparam integer GM_AXI_DATA_W = 256;
localparam [1:0] GM_AXI_BURST_WRAP = 2'b10;
localparam [2:0] GM_AXI_SIZE_32B = 3'd5;
// ruser bit 0: the line missed in L2
localparam integer GM_AXI_RUSER_W = 1;
localparam [1:0] GM_AXI_RESP_OKAY = 2'b00;

// page walker response level
localparam integer GM_LVL_W = 2;
localparam [1:0] GM_LVL_4K = 2'd0;
localparam [1:0] GM_LVL_2M = 2'd1;
localparam [1:0] GM_LVL_1G = 2'd2;
localparam [1:0] GM_LVL_512G = 2'd3;

// walker permission bits {g, u, x, a}
localparam integer GM_PERM_W = 4;
localparam integer GM_PERM_A = 0;
localparam integer GM_PERM_X = 1;
localparam integer GM_PERM_U = 2;
localparam integer GM_PERM_G = 3;

// history folds per tagged table {tag2, tag1, idx}
localparam integer GM_TAGE_TABLES = 4;
localparam integer GM_FOLD_IDX_W = 10;
localparam integer GM_FOLD_TAG1_W = 12;
localparam integer GM_FOLD_TAG2_W = 11;
localparam integer GM_FOLD_W = GM_FOLD_IDX_W + GM_FOLD_TAG1_W + GM_FOLD_TAG2_W;
// history lengths of the tagged tables in 10-bit fields, shortest first; the shortest is 4 and
// not 8 because the in-flight bits of B(k-3) to B(k-1) stand in for the newest outcomes
localparam integer GM_HIST_LEN_W = 10;
localparam [4*GM_HIST_LEN_W-1:0] GM_HIST_LENGTHS = {10'd512, 10'd128, 10'd32, 10'd4};
localparam integer GM_FOLDS_W = GM_TAGE_TABLES * GM_FOLD_W;
localparam integer GM_PATH_W = 16;
localparam integer GM_GHIST_W = 1024;

// btb entry as seen by final selection
localparam integer GM_BTBT_W = 22;
localparam integer GM_BTBT_LOW_W = 20;
localparam [1:0] GM_REGION_SAME = 2'd0;
localparam [1:0] GM_REGION_UP = 2'd1;
localparam [1:0] GM_REGION_DOWN = 2'd2;
localparam integer GM_BTBE_DINFO_LSB = 0;
localparam integer GM_BTBE_FTDI_LSB = 21;
localparam integer GM_BTBE_FTDI_VALID_BIT = 42;
localparam integer GM_BTBE_TGT0_LSB = 43;
localparam integer GM_BTBE_TGT1_LSB = 65;
localparam integer GM_BTBE_WAYS_LSB = 87;
localparam integer GM_BTBE_WAY_FALL = 0;
localparam integer GM_BTBE_WAY_SLOT0 = 1;
localparam integer GM_BTBE_WAY_SLOT1 = 2;
localparam integer GM_BTBE_W = 90;

// per-table metadata and checkpoint widths
`include "gm_cbp_defs.vh"
`include "gm_btb_defs.vh"
`include "gm_ijp_defs.vh"
`include "gm_dip_defs.vh"
`include "gm_lp_defs.vh"

// block record written by final selection into the fetch target queue
localparam integer GM_FR_PC_LSB = 0;
localparam integer GM_FR_DINFO_LSB = GM_FR_PC_LSB + GM_VA_W;
localparam integer GM_FR_DSRC_LSB = GM_FR_DINFO_LSB + GM_DINFO_W;
localparam integer GM_FR_TAKEN_LSB = GM_FR_DSRC_LSB + GM_DSRC_W;
localparam integer GM_FR_TGT0_LSB = GM_FR_TAKEN_LSB + 2;
localparam integer GM_FR_TGT1_LSB = GM_FR_TGT0_LSB + GM_VA_W;
localparam integer GM_FR_TGTV_LSB = GM_FR_TGT1_LSB + GM_VA_W;
localparam integer GM_FR_IJP_LSB = GM_FR_TGTV_LSB + 2;
localparam integer GM_FR_IJPV_BIT = GM_FR_IJP_LSB + GM_VA_W;
localparam integer GM_FR_RAS_LSB = GM_FR_IJPV_BIT + 1;
localparam integer GM_FR_WAYS_LSB = GM_FR_RAS_LSB + GM_VA_W;
localparam integer GM_FR_BTBHIT_LSB = GM_FR_WAYS_LSB + 3;
localparam integer GM_FR_FTDI_LSB = GM_FR_BTBHIT_LSB + 2;
localparam integer GM_FR_FTDIV_BIT = GM_FR_FTDI_LSB + GM_DINFO_W;
localparam integer GM_FR_EXIT_LSB = GM_FR_FTDIV_BIT + 1;
localparam integer GM_FR_NEXT_LSB = GM_FR_EXIT_LSB + GM_EXIT_W;
localparam integer GM_FR_OWNER_LSB = GM_FR_NEXT_LSB + GM_VA_W;
localparam integer GM_FR_FAULT_BIT = GM_FR_OWNER_LSB + GM_OWNER_W;
localparam integer GM_FR_REACH_LSB = GM_FR_FAULT_BIT + 1;
localparam integer GM_FR_POLICY_BIT = GM_FR_REACH_LSB + GM_REACH_W;
localparam integer GM_FR_CBPM_LSB = GM_FR_POLICY_BIT + 1;
localparam integer GM_FR_BTBM_LSB = GM_FR_CBPM_LSB + GM_CBP_META_W;
localparam integer GM_FR_IJPM_LSB = GM_FR_BTBM_LSB + GM_BTB_META_W;
localparam integer GM_FR_DIPM_LSB = GM_FR_IJPM_LSB + GM_IJP_META_W;
localparam integer GM_FR_LPM_LSB = GM_FR_DIPM_LSB + GM_DIP_META_W;
localparam integer GM_FR_W = GM_FR_LPM_LSB + GM_LP_META_W;

// training record built at commit
localparam integer GM_TR_PC_LSB = 0;
localparam integer GM_TR_PDI_LSB = GM_TR_PC_LSB + GM_VA_W;
localparam integer GM_TR_PDIV_BIT = GM_TR_PDI_LSB + GM_DINFO_W;
localparam integer GM_TR_DINFO_LSB = GM_TR_PDIV_BIT + 1;
localparam integer GM_TR_DSRC_LSB = GM_TR_DINFO_LSB + GM_DINFO_W;
localparam integer GM_TR_PTAKEN_LSB = GM_TR_DSRC_LSB + GM_DSRC_W;
localparam integer GM_TR_PEXIT_LSB = GM_TR_PTAKEN_LSB + 2;
localparam integer GM_TR_RTAKEN_LSB = GM_TR_PEXIT_LSB + GM_EXIT_W;
localparam integer GM_TR_RVALID_LSB = GM_TR_RTAKEN_LSB + 2;
localparam integer GM_TR_REXIT_LSB = GM_TR_RVALID_LSB + 2;
localparam integer GM_TR_TGT0_LSB = GM_TR_REXIT_LSB + GM_EXIT_W;
localparam integer GM_TR_TGT1_LSB = GM_TR_TGT0_LSB + GM_VA_W;
localparam integer GM_TR_NEXT_LSB = GM_TR_TGT1_LSB + GM_VA_W;
localparam integer GM_TR_MISP_BIT = GM_TR_NEXT_LSB + GM_VA_W;
localparam integer GM_TR_OWNER_LSB = GM_TR_MISP_BIT + 1;
localparam integer GM_TR_REACH_LSB = GM_TR_OWNER_LSB + GM_OWNER_W;
localparam integer GM_TR_WAYS_LSB = GM_TR_REACH_LSB + GM_REACH_W;
localparam integer GM_TR_BTBHIT_LSB = GM_TR_WAYS_LSB + 3;
localparam integer GM_TR_FTDI_LSB = GM_TR_BTBHIT_LSB + 2;
localparam integer GM_TR_FTDIV_BIT = GM_TR_FTDI_LSB + GM_DINFO_W;
localparam integer GM_TR_PREVV_BIT = GM_TR_FTDIV_BIT + 1;
localparam integer GM_TR_PREV_PC_LSB = GM_TR_PREVV_BIT + 1;
localparam integer GM_TR_PREV_EXIT_LSB = GM_TR_PREV_PC_LSB + GM_VA_W;
localparam integer GM_TR_PREV_HIT_LSB = GM_TR_PREV_EXIT_LSB + GM_EXIT_W;
localparam integer GM_TR_PREV_WAYS_LSB = GM_TR_PREV_HIT_LSB + 2;
localparam integer GM_TR_PREV_BTBM_LSB = GM_TR_PREV_WAYS_LSB + 3;
localparam integer GM_TR_PREV_FTDI_LSB = GM_TR_PREV_BTBM_LSB + GM_BTB_META_W;
localparam integer GM_TR_PREV_FTDIV_BIT = GM_TR_PREV_FTDI_LSB + GM_DINFO_W;
localparam integer GM_TR_CBPM_LSB = GM_TR_PREV_FTDIV_BIT + 1;
localparam integer GM_TR_BTBM_LSB = GM_TR_CBPM_LSB + GM_CBP_META_W;
localparam integer GM_TR_IJPM_LSB = GM_TR_BTBM_LSB + GM_BTB_META_W;
localparam integer GM_TR_DIPM_LSB = GM_TR_IJPM_LSB + GM_IJP_META_W;
// the exit slot's target at the lookup came from the block's own entry and was right
localparam integer GM_TR_TGTOK_BIT = GM_TR_DIPM_LSB + GM_DIP_META_W;
localparam integer GM_TR_LPM_LSB = GM_TR_TGTOK_BIT + 1;
localparam integer GM_TR_W = GM_TR_LPM_LSB + GM_LP_META_W;

/* verilator lint_on UNUSEDPARAM */
