// temporal prefetcher geometry
localparam integer GM_TPF_LINE_W = GM_PA_W - 6;
localparam integer GM_TPF_HIST_ENTRIES = 2048;
localparam integer GM_TPF_HIST_POS_W = 11;
localparam integer GM_TPF_HIST_ROWS = 512;
localparam integer GM_TPF_HIST_ROW_W = 9;
localparam integer GM_TPF_REC_PER_ROW = 4;
localparam integer GM_TPF_IDX_SETS = 256;
localparam integer GM_TPF_IDX_SET_W = 8;
localparam integer GM_TPF_IDX_WAYS = 8;
localparam integer GM_TPF_WINDOW = 8;
localparam integer GM_TPF_QUEUE = 4;
localparam integer GM_TPF_HINTQ = 4;

// history record, four to a 256-bit row: {zero, owner, line}
localparam integer GM_TPF_REC_W = 64;
localparam integer GM_TPF_REC_LINE_LSB = 0;
localparam integer GM_TPF_REC_OWNER_LSB = GM_TPF_LINE_W;

// index entry, eight to a 256-bit row: {history position, owner, partial tag}
localparam integer GM_TPF_IDX_W = 32;
localparam integer GM_TPF_IDX_TAG_W = GM_TPF_IDX_W - GM_OWNER_W - GM_TPF_HIST_POS_W;
localparam integer GM_TPF_IDX_TAG_LSB = 0;
localparam integer GM_TPF_IDX_OWNER_LSB = GM_TPF_IDX_TAG_W;
localparam integer GM_TPF_IDX_POS_LSB = GM_TPF_IDX_OWNER_LSB + GM_OWNER_W;

// status counters
localparam integer GM_TPF_STAT_W = 32;
