// decode-information predictor metadata and checkpoint widths
localparam integer GM_DIP_META_W = 16;
localparam integer GM_DIP_SNAP_W = 64;
