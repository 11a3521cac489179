module gm_ghm_fold (
    gm_ghm_fold_base,
    gm_ghm_ins_cnt,
    gm_ghm_ins_bits,
    gm_ghm_out_bits,
    gm_ghm_fold_next
);

  `include "gm_defs.vh"

  parameter integer LENGTH = 8;
  parameter integer WIDTH = 10;

  input [WIDTH-1:0] gm_ghm_fold_base;
  input [1:0] gm_ghm_ins_cnt;
  input [2:0] gm_ghm_ins_bits;
  input [2:0] gm_ghm_out_bits;
  output [WIDTH-1:0] gm_ghm_fold_next;

  // a bit of age a sits at position a mod WIDTH, so the bit leaving at age LENGTH lands here
  localparam integer OUT_POS = LENGTH % WIDTH;

  function [WIDTH-1:0] fold_step;
    input [WIDTH-1:0] fold;
    input in_bit;
    input out_bit;
    reg [WIDTH-1:0] rotated;
    begin
      rotated = {fold[WIDTH-2:0], fold[WIDTH-1]};
      rotated[0] = rotated[0] ^ in_bit;
      rotated[OUT_POS] = rotated[OUT_POS] ^ out_bit;
      fold_step = rotated;
    end
  endfunction

  wire [WIDTH-1:0] gm_ghm_fold_one;
  wire [WIDTH-1:0] gm_ghm_fold_two;
  wire [WIDTH-1:0] gm_ghm_fold_three;

  assign gm_ghm_fold_one = fold_step(gm_ghm_fold_base, gm_ghm_ins_bits[0], gm_ghm_out_bits[0]);
  assign gm_ghm_fold_two = fold_step(gm_ghm_fold_one, gm_ghm_ins_bits[1], gm_ghm_out_bits[1]);
  assign gm_ghm_fold_three = fold_step(gm_ghm_fold_two, gm_ghm_ins_bits[2], gm_ghm_out_bits[2]);

  assign gm_ghm_fold_next = (gm_ghm_ins_cnt == 2'd0) ? gm_ghm_fold_base :
                            (gm_ghm_ins_cnt == 2'd1) ? gm_ghm_fold_one :
                            (gm_ghm_ins_cnt == 2'd2) ? gm_ghm_fold_two : gm_ghm_fold_three;

endmodule
