// A translated address is extended from bit 55. A canonical one extends as from bit 38 or 47, and
// a sum that ran past the end of the lower half keeps the carry it holds in bit 38 or 47, so it
// stays the non-canonical address it is.
function [GM_XLEN-1:0] extend;
  input [GM_VA_W-1:0] address;
  input [GM_MODE_W-1:0] mode;
  begin
    if (mode == GM_MODE_BARE) extend = {{(GM_XLEN - GM_VA_W) {1'b0}}, address};
    else extend = {{(GM_XLEN - GM_VA_W) {address[GM_VA_W-1]}}, address};
  end
endfunction

// address a whole number of halfwords from base, less one halfword when back is set
// The offset moves the address by less than a line, so only the low six bits are added and the
// line number is taken as it is, one up or one down. This keeps a full adder off the path.
function [GM_VA_W-1:0] halfword_address;
  input [GM_VA_W-1:0] base;
  input [GM_HW_OFF_W-1:0] offset;
  input back;
  reg [7:0] low;
  begin
    low = {2'b00, base[5:0]} + {{(7 - GM_HW_OFF_W) {1'b0}}, offset, 1'b0} - {6'd0, back, 1'b0};
    halfword_address = {
      low[7] ? base[GM_VA_W-1:6] - 1'b1 : low[6] ? base[GM_VA_W-1:6] + 1'b1 : base[GM_VA_W-1:6],
      low[5:0]
    };
  end
endfunction

// A direct offset reaches at most 1 MiB, so a 56-bit direct target that wrapped lies in the first
// 2 MiB when its base lies in the last, or the reverse.
function direct_wraps;
  input [GM_VA_W-1:21] base;
  input [GM_VA_W-1:21] target;
  begin
    direct_wraps = ((&base) && !(|target)) || (!(|base) && (&target));
  end
endfunction

// whole address of a wrapped 56-bit address, which lies above the space when its bit 55 is clear
// and below zero when it is set
function [GM_XLEN-1:0] past_end;
  input [GM_VA_W-1:0] address;
  begin
    past_end = {{(GM_XLEN - GM_VA_W - 1) {address[GM_VA_W-1]}}, 1'b1, address};
  end
endfunction
