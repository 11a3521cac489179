function [GM_XLEN-1:0] extend;
  input [GM_VA_W-1:0] address;
  input [GM_MODE_W-1:0] mode;
  begin
    case (mode)
      GM_MODE_SV39: extend = {{(GM_XLEN - 39) {address[38]}}, address[38:0]};
      GM_MODE_SV48: extend = {{(GM_XLEN - 48) {address[47]}}, address[47:0]};
      default: extend = {{(GM_XLEN - GM_VA_W) {1'b0}}, address};
    endcase
  end
endfunction
