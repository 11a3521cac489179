module gm_ghm_recover (
    gm_ghm_buf,
    gm_ghm_head,
    gm_ghm_fold,
    gm_ghm_newest,
    gm_ghm_out_bits
);

  `include "gm_defs.vh"

  localparam integer HEAD_W = $clog2(GM_GHIST_W);
  localparam integer WINDOW = {
    22'd0, GM_HIST_LENGTHS[(GM_TAGE_TABLES-1)*GM_HIST_LEN_W+:GM_HIST_LEN_W]
  };
  localparam integer OBS_W = 64;

  input [GM_GHIST_W-1:0] gm_ghm_buf;
  input [HEAD_W-1:0] gm_ghm_head;
  output [GM_FOLDS_W-1:0] gm_ghm_fold;
  output [OBS_W-1:0] gm_ghm_newest;
  output [3*GM_TAGE_TABLES-1:0] gm_ghm_out_bits;

  // window of the newest bits before head, bit 0 newest
  wire [2*GM_GHIST_W-1:0] gm_ghm_doubled;
  wire [2*GM_GHIST_W-1:0] gm_ghm_shifted;
  wire [WINDOW-1:0] gm_ghm_window;

  assign gm_ghm_doubled = {gm_ghm_buf, gm_ghm_buf};
  assign gm_ghm_shifted = gm_ghm_doubled >> gm_ghm_head;

  genvar age;
  generate
    for (age = 0; age < WINDOW; age = age + 1) begin : g_age
      assign gm_ghm_window[age] = gm_ghm_shifted[GM_GHIST_W-1-age];
    end
  endgenerate

  assign gm_ghm_newest = gm_ghm_window[OBS_W-1:0];

  // folds straight from the window
  genvar table_id;
  generate
    for (table_id = 0; table_id < GM_TAGE_TABLES; table_id = table_id + 1) begin : g_table
      localparam integer LENGTH = {22'd0, GM_HIST_LENGTHS[table_id*GM_HIST_LEN_W+:GM_HIST_LEN_W]};
      localparam integer FOLD_LSB = table_id * GM_FOLD_W;
      reg [GM_FOLD_IDX_W-1:0] gm_ghm_idx;
      reg [GM_FOLD_TAG1_W-1:0] gm_ghm_tag1;
      reg [GM_FOLD_TAG2_W-1:0] gm_ghm_tag2;
      integer bit_age;

      always @(*) begin
        gm_ghm_idx  = {GM_FOLD_IDX_W{1'b0}};
        gm_ghm_tag1 = {GM_FOLD_TAG1_W{1'b0}};
        gm_ghm_tag2 = {GM_FOLD_TAG2_W{1'b0}};
        for (bit_age = 0; bit_age < LENGTH; bit_age = bit_age + 1) begin
          gm_ghm_idx[bit_age%GM_FOLD_IDX_W] = gm_ghm_idx[bit_age%GM_FOLD_IDX_W] ^
              gm_ghm_window[bit_age];
          gm_ghm_tag1[bit_age%GM_FOLD_TAG1_W] = gm_ghm_tag1[bit_age%GM_FOLD_TAG1_W] ^
              gm_ghm_window[bit_age];
          gm_ghm_tag2[bit_age%GM_FOLD_TAG2_W] = gm_ghm_tag2[bit_age%GM_FOLD_TAG2_W] ^
              gm_ghm_window[bit_age];
        end
      end

      assign gm_ghm_fold[FOLD_LSB+:GM_FOLD_W] = {gm_ghm_tag2, gm_ghm_tag1, gm_ghm_idx};

      // bits leaving the window, oldest first
      assign gm_ghm_out_bits[3*table_id+:3] = {
        gm_ghm_window[LENGTH-3], gm_ghm_window[LENGTH-2], gm_ghm_window[LENGTH-1]
      };
    end
  endgenerate

endmodule
