// conditional predictor geometry
localparam integer GM_CBP_TABLES = 4;
localparam integer GM_CBP_ROW_W = 9;
localparam integer GM_CBP_BANK_ROWS = 256;
localparam integer GM_CBP_TAG_W = 12;
localparam integer GM_CBP_BIM_ROW_W = 8;
localparam integer GM_CBP_BIM_COL_W = 6;
localparam integer GM_CBP_AGE_W = 8;

// tagged entry in a 32-bit column {pad, owner, valid, useful, ctr1, ctr0, tag}
localparam integer GM_CBP_ENT_W = 32;
localparam integer GM_CBP_ENT_TAG_LSB = 0;
localparam integer GM_CBP_ENT_CTR0_LSB = 12;
localparam integer GM_CBP_ENT_CTR1_LSB = 15;
localparam integer GM_CBP_ENT_U_LSB = 18;
localparam integer GM_CBP_ENT_VALID_BIT = 20;
localparam integer GM_CBP_ENT_OWNER_LSB = 21;

// bimodal entry {ctr1, ctr0} and its reset value (weakly not taken)
localparam integer GM_CBP_BENT_W = 4;
localparam [3:0] GM_CBP_BENT_INIT = 4'b0101;

// entry as carried through the ahead stages {u, ctr1, ctr0, hit[3:0]}, hit indexed by the
// second bit of B(k) and the bit of B(k-1), {cur1, b1}
localparam integer GM_CBP_CAND_W = 12;
localparam integer GM_CBP_CAND_HIT_LSB = 0;
localparam integer GM_CBP_CAND_CTR_LSB = 4;
localparam integer GM_CBP_CAND_U_LSB = 10;

// entry as handed to the provider choice {u, ctr1, ctr0, hit}
localparam integer GM_CBP_TC_W = 9;
localparam integer GM_CBP_TC_HIT_BIT = 0;
localparam integer GM_CBP_TC_CTR_LSB = 1;
localparam integer GM_CBP_TC_U_LSB = 7;

// in-flight bit positions of B(k-3), B(k-2), B(k-1) per structure, {k-1, k-2, k-3} in 4-bit fields
localparam [11:0] GM_CBP_FLY_BIM = {4'd5, 4'd3, 4'd1};
localparam [11:0] GM_CBP_FLY_T0 = {4'd1, 4'd4, 4'd2};
localparam [11:0] GM_CBP_FLY_T1 = {4'd2, 4'd5, 4'd3};
localparam [11:0] GM_CBP_FLY_T2 = {4'd3, 4'd1, 4'd4};
localparam [11:0] GM_CBP_FLY_T3 = {4'd4, 4'd2, 4'd5};
localparam [47:0] GM_CBP_FLY_TABLES = {GM_CBP_FLY_T3, GM_CBP_FLY_T2, GM_CBP_FLY_T1, GM_CBP_FLY_T0};
// two bits of B(k) itself pick one of four candidates, shared by all structures:
// cur0 = pc[3] ^ pc[6] is a column bit, cur1 = pc[2] ^ pc[5] a tag bit
localparam integer GM_CBP_CUR0_BIT_A = 3;
localparam integer GM_CBP_CUR0_BIT_B = 6;
localparam integer GM_CBP_CUR1_BIT_A = 2;
localparam integer GM_CBP_CUR1_BIT_B = 5;
// tag bits that take the bit of B(k-1) and cur1, per table
localparam [15:0] GM_CBP_TAGX_POS = {4'd9, 4'd6, 4'd3, 4'd0};
localparam [15:0] GM_CBP_TAGY_POS = {4'd10, 4'd7, 4'd4, 4'd1};

// tag bits that each bit of the second tag fold is added to, bit j in bits [12*j+:12], three
// each; the table is written by dv/unit/cbp/gm_cbp_tag_spread.py, which also checks it
localparam [131:0] GM_CBP_TAG2_SPREAD = {
  12'h444, 12'h822, 12'h007, 12'h061, 12'h0a4, 12'h301, 12'h821, 12'h640, 12'h2c0, 12'h148, 12'h910
};

// an allocation takes the two shortest longer tables with a free entry
localparam integer GM_CBP_ALLOC_TABLES = 2;

// path hashes of whole start addresses in the partial tag: pc[12:1] ^ pc[24:13] ^ pc[36:25],
// rotated left by 5 for B(k-3) over the whole tag, and by 9 for B(k-2) on two tag bits per
// table, {second, first} in 4-bit fields
localparam integer GM_CBP_PATH3_ROT = 5;
localparam integer GM_CBP_PATH2_ROT = 9;
localparam integer GM_CBP_LATE_W = 2;
localparam [31:0] GM_CBP_TAGP_POS = {4'd1, 4'd0, 4'd1, 4'd0, 4'd1, 4'd0, 4'd3, 4'd2};

// metadata: valid, per table {u, tag, col, row}, bimodal, provider data, predictions
localparam integer GM_CBP_MT_W = 26;
localparam integer GM_CBP_MT_ROW_LSB = 0;
localparam integer GM_CBP_MT_COL_LSB = 9;
localparam integer GM_CBP_MT_TAG_LSB = 12;
localparam integer GM_CBP_MT_U_LSB = 24;
localparam integer GM_CBP_META_VALID_BIT = 0;
localparam integer GM_CBP_META_T_LSB = 1;
localparam integer GM_CBP_META_BROW_LSB = GM_CBP_META_T_LSB + GM_CBP_TABLES * GM_CBP_MT_W;
localparam integer GM_CBP_META_BCOL_LSB = GM_CBP_META_BROW_LSB + GM_CBP_BIM_ROW_W;
localparam integer GM_CBP_META_BOK_BIT = GM_CBP_META_BCOL_LSB + GM_CBP_BIM_COL_W;
localparam integer GM_CBP_META_BCTR_LSB = GM_CBP_META_BOK_BIT + 1;
localparam integer GM_CBP_META_PROV_LSB = GM_CBP_META_BCTR_LSB + 4;
localparam integer GM_CBP_META_ALT_LSB = GM_CBP_META_PROV_LSB + 3;
localparam integer GM_CBP_META_PCTR_LSB = GM_CBP_META_ALT_LSB + 3;
localparam integer GM_CBP_META_ACTR_LSB = GM_CBP_META_PCTR_LSB + 6;
localparam integer GM_CBP_META_TAKEN_LSB = GM_CBP_META_ACTR_LSB + 6;
localparam integer GM_CBP_META_W = GM_CBP_META_TAKEN_LSB + 2;

// per-candidate part of the last stage {taken, actr, pctr, alt, prov, bctr, u[4]}
localparam integer GM_CBP_CANDS = 4;
localparam integer GM_CBP_PC_U_LSB = 0;
localparam integer GM_CBP_PC_BCTR_LSB = 8;
localparam integer GM_CBP_PC_PROV_LSB = 12;
localparam integer GM_CBP_PC_ALT_LSB = 15;
localparam integer GM_CBP_PC_PCTR_LSB = 18;
localparam integer GM_CBP_PC_ACTR_LSB = 24;
localparam integer GM_CBP_PC_TAKEN_LSB = 30;
localparam integer GM_CBP_PC_W = 32;

// per-table common part of the last stage {tag, c2, c3, column hash bit 0, row}
localparam integer GM_CBP_PT_ROW_LSB = 0;
localparam integer GM_CBP_PT_COLX0_BIT = 9;
localparam integer GM_CBP_PT_C3_BIT = 10;
localparam integer GM_CBP_PT_C2_BIT = 11;
localparam integer GM_CBP_PT_TAG_LSB = 12;
localparam integer GM_CBP_PT_W = 24;

// tagged stage registers, s3 {column hash, tag, row}
localparam integer GM_CBP_TS3_ROW_LSB = 0;
localparam integer GM_CBP_TS3_TAG_LSB = 9;
localparam integer GM_CBP_TS3_COLX_LSB = 21;
localparam integer GM_CBP_TS3_W = 24;
// s2 {late tag bits[4], candidates[4], column half, column hash bits 1:0, tag, row}
localparam integer GM_CBP_TS2_ROW_LSB = 0;
localparam integer GM_CBP_TS2_TAG_LSB = 9;
localparam integer GM_CBP_TS2_COLX_LSB = 21;
localparam integer GM_CBP_TS2_HALF_BIT = 23;
localparam integer GM_CBP_TS2_CAND_LSB = 24;
localparam integer GM_CBP_TS2_LATE_LSB = GM_CBP_TS2_CAND_LSB + 4 * GM_CBP_CAND_W;
localparam integer GM_CBP_TS2_W = GM_CBP_TS2_LATE_LSB + 4 * GM_CBP_LATE_W;
// s1 {candidates[2], c2, c3, column hash bit 0, tag, row}
localparam integer GM_CBP_TS1_ROW_LSB = 0;
localparam integer GM_CBP_TS1_TAG_LSB = 9;
localparam integer GM_CBP_TS1_COLX0_BIT = 21;
localparam integer GM_CBP_TS1_C3_BIT = 22;
localparam integer GM_CBP_TS1_C2_BIT = 23;
localparam integer GM_CBP_TS1_CAND_LSB = 24;
localparam integer GM_CBP_TS1_W = GM_CBP_TS1_CAND_LSB + 2 * GM_CBP_CAND_W;
localparam integer GM_CBP_TSNAP_W = GM_CBP_TS3_W + GM_CBP_TS2_W + GM_CBP_TS1_W;

// bimodal stage registers, s3 {column pair, row}
localparam integer GM_CBP_BS3_ROW_LSB = 0;
localparam integer GM_CBP_BS3_COLP_LSB = 8;
localparam integer GM_CBP_BS3_W = 10;
// s2 {entries[8], ok, b3, column pair, row}
localparam integer GM_CBP_BS2_ROW_LSB = 0;
localparam integer GM_CBP_BS2_COLP_LSB = 8;
localparam integer GM_CBP_BS2_B3_BIT = 10;
localparam integer GM_CBP_BS2_OK_BIT = 11;
localparam integer GM_CBP_BS2_ENT_LSB = 12;
localparam integer GM_CBP_BS2_W = GM_CBP_BS2_ENT_LSB + 8 * GM_CBP_BENT_W;
// s1 {entries[4], ok, b2, b3, column pair, row}
localparam integer GM_CBP_BS1_B2_BIT = 11;
localparam integer GM_CBP_BS1_OK_BIT = 12;
localparam integer GM_CBP_BS1_ENT_LSB = 13;
localparam integer GM_CBP_BS1_W = GM_CBP_BS1_ENT_LSB + 4 * GM_CBP_BENT_W;
localparam integer GM_CBP_BSNAP_W = GM_CBP_BS3_W + GM_CBP_BS2_W + GM_CBP_BS1_W;
// common part of the last stage {ok, b1, b2, b3, column pair, row}
localparam integer GM_CBP_BC_ROW_LSB = 0;
localparam integer GM_CBP_BC_COLP_LSB = 8;
localparam integer GM_CBP_BC_B3_BIT = 10;
localparam integer GM_CBP_BC_B2_BIT = 11;
localparam integer GM_CBP_BC_B1_BIT = 12;
localparam integer GM_CBP_BC_OK_BIT = 13;
localparam integer GM_CBP_BC_W = 14;

// last stage {candidates, bimodal common, tagged common}
localparam integer GM_CBP_S0_T_LSB = 0;
localparam integer GM_CBP_S0_B_LSB = GM_CBP_TABLES * GM_CBP_PT_W;
localparam integer GM_CBP_S0_C_LSB = GM_CBP_S0_B_LSB + GM_CBP_BC_W;
localparam integer GM_CBP_S0_W = GM_CBP_S0_C_LSB + GM_CBP_CANDS * GM_CBP_PC_W;

// checkpoint {valid s0..s3, s0, bimodal, tables}
localparam integer GM_CBP_SNAP_T_LSB = 0;
localparam integer GM_CBP_SNAP_B_LSB = GM_CBP_TABLES * GM_CBP_TSNAP_W;
localparam integer GM_CBP_SNAP_S0_LSB = GM_CBP_SNAP_B_LSB + GM_CBP_BSNAP_W;
localparam integer GM_CBP_SNAP_V_LSB = GM_CBP_SNAP_S0_LSB + GM_CBP_S0_W;
localparam integer GM_CBP_SNAP_W = GM_CBP_SNAP_V_LSB + 4;

// read stages kept per FTQ entry {s3 valid, bimodal s3, tagged s3 per table}
localparam integer GM_CBP_AHEAD_B_LSB = GM_CBP_TABLES * GM_CBP_TS3_W;
localparam integer GM_CBP_AHEAD_V_BIT = GM_CBP_AHEAD_B_LSB + GM_CBP_BS3_W;
localparam integer GM_CBP_AHEAD_W = GM_CBP_AHEAD_V_BIT + 1;

// tagged training operation {u op, ctr dir, ctr enable, owner, tag, kind, col, row}
localparam integer GM_CBP_OP_ROW_LSB = 0;
localparam integer GM_CBP_OP_COL_LSB = 9;
localparam integer GM_CBP_OP_KIND_LSB = 12;
localparam integer GM_CBP_OP_TAG_LSB = 14;
localparam integer GM_CBP_OP_OWNER_LSB = 26;
localparam integer GM_CBP_OP_EN_LSB = 32;
localparam integer GM_CBP_OP_DIR_LSB = 34;
localparam integer GM_CBP_OP_U_LSB = 36;
localparam integer GM_CBP_OP_W = 38;

// bimodal training operation {ctr dir, ctr enable, owner, col, row}
localparam integer GM_CBP_BOP_ROW_LSB = 0;
localparam integer GM_CBP_BOP_COL_LSB = 8;
localparam integer GM_CBP_BOP_OWNER_LSB = 14;
localparam integer GM_CBP_BOP_EN_LSB = 20;
localparam integer GM_CBP_BOP_DIR_LSB = 22;
localparam integer GM_CBP_BOP_W = 24;
