// loop predictor geometry
localparam integer GM_LP_ENTRIES = 32;
localparam integer GM_LP_WAYS = 4;
localparam integer GM_LP_SETS = 8;
localparam integer GM_LP_SET_W = 3;
localparam integer GM_LP_WAY_W = 2;
localparam integer GM_LP_TAG_W = 12;
localparam integer GM_LP_CNT_W = 12;
localparam integer GM_LP_CONF_W = 2;
localparam integer GM_LP_AGE_W = 2;
localparam integer GM_LP_ALLOC_W = 8;
localparam [GM_LP_CNT_W-1:0] GM_LP_CNT_MAX = {GM_LP_CNT_W{1'b1}};
localparam [GM_LP_CONF_W-1:0] GM_LP_CONF_MAX = {GM_LP_CONF_W{1'b1}};
localparam [GM_LP_AGE_W-1:0] GM_LP_AGE_MAX = {GM_LP_AGE_W{1'b1}};
// a new entry starts at the highest age, so it outlives a few failed allocations in its set
localparam [GM_LP_AGE_W-1:0] GM_LP_AGE_NEW = GM_LP_AGE_MAX;

// branch address A (address of the branch's last halfword): set A[3:1] ^ A[8:6],
// tag A[15:4] ^ A[27:16]
localparam integer GM_LP_SET_LO_LSB = 1;
localparam integer GM_LP_SET_HI_LSB = 6;
localparam integer GM_LP_TAG_LO_LSB = 4;
localparam integer GM_LP_TAG_HI_LSB = 16;

// metadata of one slot
// {set, count seen, allocation number, offset looked up, way, override used, hit}
localparam integer GM_LP_MS_HIT_BIT = 0;
localparam integer GM_LP_MS_OVR_BIT = 1;
localparam integer GM_LP_MS_WAY_LSB = 2;
localparam integer GM_LP_MS_OFF_LSB = GM_LP_MS_WAY_LSB + GM_LP_WAY_W;
localparam integer GM_LP_MS_ALLOC_LSB = GM_LP_MS_OFF_LSB + GM_HW_OFF_W;
localparam integer GM_LP_MS_CNT_LSB = GM_LP_MS_ALLOC_LSB + GM_LP_ALLOC_W;
localparam integer GM_LP_MS_SET_LSB = GM_LP_MS_CNT_LSB + GM_LP_CNT_W;
localparam integer GM_LP_MS_W = GM_LP_MS_SET_LSB + GM_LP_SET_W;
// block metadata {slot 1, slot 0}
localparam integer GM_LP_META_W = 2 * GM_LP_MS_W;

// checkpoint: the speculative count of every entry, entry e at bits e*GM_LP_CNT_W
localparam integer GM_LP_SNAP_W = GM_LP_ENTRIES * GM_LP_CNT_W;
