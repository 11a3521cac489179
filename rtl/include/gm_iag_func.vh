function way_bit;
  input [2:0] ways;
  input [GM_EXIT_W-1:0] exit_code;
  begin
    case (exit_code)
      GM_EXIT_SLOT0: way_bit = ways[GM_BTBE_WAY_SLOT0];
      GM_EXIT_SLOT1: way_bit = ways[GM_BTBE_WAY_SLOT1];
      default: way_bit = ways[GM_BTBE_WAY_FALL];
    endcase
  end
endfunction
