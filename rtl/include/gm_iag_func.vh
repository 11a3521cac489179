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

// machine mode fetches untranslated whatever the mode register holds
function canonical;
  input [GM_XLEN-1:38] high;
  input [GM_MODE_W-1:0] mode;
  input [GM_PRIV_W-1:0] priv;
  begin
    if ((priv == GM_PRIV_M) || (mode == GM_MODE_BARE)) canonical = !(|high[GM_XLEN-1:GM_VA_W]);
    else if (mode == GM_MODE_SV39) canonical = (&high[GM_XLEN-1:38]) || !(|high[GM_XLEN-1:38]);
    else canonical = (&high[GM_XLEN-1:47]) || !(|high[GM_XLEN-1:47]);
  end
endfunction
