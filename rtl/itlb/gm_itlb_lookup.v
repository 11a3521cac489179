module gm_itlb_lookup (
    gm_itlb_lk_va,
    gm_itlb_lk_translate,
    gm_itlb_lk_mode,
    gm_itlb_lk_priv,
    gm_itlb_lk_entry_enable,
    gm_itlb_lk_entry_one,
    gm_itlb_lk_entry_zero,
    gm_itlb_lk_entry_va_lo,
    gm_itlb_lk_entry_va_mid,
    gm_itlb_lk_entry_exec_u,
    gm_itlb_lk_entry_exec_s,
    gm_itlb_lk_entry_ppn,
    gm_itlb_lk_hit,
    gm_itlb_lk_miss,
    gm_itlb_lk_ppn,
    gm_itlb_lk_exc,
    gm_itlb_lk_match
);

  `include "gm_defs.vh"

  parameter integer ENTRIES = 48;

  input [GM_VA_W-1:12] gm_itlb_lk_va;
  input gm_itlb_lk_translate;
  input [GM_MODE_W-1:0] gm_itlb_lk_mode;
  input [GM_PRIV_W-1:0] gm_itlb_lk_priv;
  input [ENTRIES-1:0] gm_itlb_lk_entry_enable;
  input [ENTRIES*GM_VPN_W-1:0] gm_itlb_lk_entry_one;
  input [ENTRIES*GM_VPN_W-1:0] gm_itlb_lk_entry_zero;
  input [ENTRIES-1:0] gm_itlb_lk_entry_va_lo;
  input [ENTRIES-1:0] gm_itlb_lk_entry_va_mid;
  input [ENTRIES-1:0] gm_itlb_lk_entry_exec_u;
  input [ENTRIES-1:0] gm_itlb_lk_entry_exec_s;
  input [ENTRIES*GM_PPN_W-1:0] gm_itlb_lk_entry_ppn;
  output gm_itlb_lk_hit;
  output gm_itlb_lk_miss;
  output [GM_PPN_W-1:0] gm_itlb_lk_ppn;
  output [GM_EXC_W-1:0] gm_itlb_lk_exc;
  output [ENTRIES-1:0] gm_itlb_lk_match;

  wire [GM_VPN_W-1:0] gm_itlb_va_vpn;
  wire gm_itlb_canonical;
  wire gm_itlb_user;
  reg [ENTRIES-1:0] gm_itlb_match;
  reg [ENTRIES-1:0] gm_itlb_permit;
  reg [GM_PPN_W-1:0] gm_itlb_sel_ppn;
  wire gm_itlb_any;
  wire gm_itlb_perm_hit;
  reg [GM_PPN_W-1:0] gm_itlb_entry_ppn;
  integer i;

  assign gm_itlb_va_vpn = gm_itlb_lk_va[47:12];
  assign gm_itlb_user = (gm_itlb_lk_priv == GM_PRIV_U);

  // canonical form per mode
  assign gm_itlb_canonical = (gm_itlb_lk_mode == GM_MODE_SV48) ?
      (&gm_itlb_lk_va[55:47] || ~|gm_itlb_lk_va[55:47]) :
      (&gm_itlb_lk_va[55:38] || ~|gm_itlb_lk_va[55:38]);

  // ternary compare
  always @(*) begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      gm_itlb_match[i] = gm_itlb_lk_entry_enable[i] &&
          ~|((gm_itlb_va_vpn & gm_itlb_lk_entry_zero[i*GM_VPN_W+:GM_VPN_W]) |
             (~gm_itlb_va_vpn & gm_itlb_lk_entry_one[i*GM_VPN_W+:GM_VPN_W]));
      gm_itlb_permit[i] = gm_itlb_user ? gm_itlb_lk_entry_exec_u[i] : gm_itlb_lk_entry_exec_s[i];
    end
  end

  // one-hot and-or select
  // Superpage offset bits are taken from the address per entry ahead of the select, and the
  // untranslated address joins the or as one more term, so nothing follows the or tree on the
  // path from the match.
  always @(*) begin
    gm_itlb_sel_ppn   = {GM_PPN_W{1'b0}};
    gm_itlb_entry_ppn = {GM_PPN_W{1'b0}};
    for (i = 0; i < ENTRIES; i = i + 1) begin
      gm_itlb_entry_ppn = gm_itlb_lk_entry_ppn[i*GM_PPN_W+:GM_PPN_W];
      if (gm_itlb_lk_entry_va_mid[i]) begin
        gm_itlb_entry_ppn[17:9] = gm_itlb_va_vpn[17:9];
      end
      if (gm_itlb_lk_entry_va_lo[i]) begin
        gm_itlb_entry_ppn[8:0] = gm_itlb_va_vpn[8:0];
      end
      gm_itlb_sel_ppn = gm_itlb_sel_ppn | ({GM_PPN_W{gm_itlb_match[i]}} & gm_itlb_entry_ppn);
    end
  end

  assign gm_itlb_any = |gm_itlb_match;
  assign gm_itlb_perm_hit = |(gm_itlb_match & gm_itlb_permit);

  assign gm_itlb_lk_hit = !gm_itlb_lk_translate || (gm_itlb_canonical && gm_itlb_perm_hit);
  assign gm_itlb_lk_miss = gm_itlb_lk_translate && gm_itlb_canonical && !gm_itlb_any;
  assign gm_itlb_lk_ppn = gm_itlb_sel_ppn | ({GM_PPN_W{!gm_itlb_lk_translate}} & gm_itlb_lk_va[55:12]);
  assign gm_itlb_lk_exc = (gm_itlb_lk_translate &&
                           (!gm_itlb_canonical || (gm_itlb_any && !gm_itlb_perm_hit))) ?
      GM_EXC_PAGE : GM_EXC_NONE;
  assign gm_itlb_lk_match = gm_itlb_match;

endmodule
