// indirect predictor metadata and checkpoint widths
localparam integer GM_IJP_META_W = 24;
localparam integer GM_IJP_SNAP_W = 192;
