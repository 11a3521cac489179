// btb metadata and checkpoint widths
localparam integer GM_BTB_META_W = 48;
localparam integer GM_BTB_SNAP_W = 512;
