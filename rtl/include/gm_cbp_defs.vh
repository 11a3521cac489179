// conditional predictor metadata and checkpoint widths
localparam integer GM_CBP_META_W = 128;
localparam integer GM_CBP_SNAP_W = 512;
