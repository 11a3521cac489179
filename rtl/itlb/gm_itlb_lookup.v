module gm_itlb_lookup (
    gm_itlb_lk_va,
    gm_itlb_lk_translate,
    gm_itlb_lk_mode,
    gm_itlb_lk_priv,
    gm_itlb_lk_asid,
    gm_itlb_lk_entry_valid,
    gm_itlb_lk_entry_one,
    gm_itlb_lk_entry_zero,
    gm_itlb_lk_entry_asid_one,
    gm_itlb_lk_entry_asid_zero,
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
  input [GM_ASID_W-1:0] gm_itlb_lk_asid;
  input [ENTRIES-1:0] gm_itlb_lk_entry_valid;
  input [ENTRIES*GM_VPN_W-1:0] gm_itlb_lk_entry_one;
  input [ENTRIES*GM_VPN_W-1:0] gm_itlb_lk_entry_zero;
  input [ENTRIES*GM_ASID_W-1:0] gm_itlb_lk_entry_asid_one;
  input [ENTRIES*GM_ASID_W-1:0] gm_itlb_lk_entry_asid_zero;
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
  wire gm_itlb_sel_lo;
  wire gm_itlb_sel_mid;
  wire [GM_PPN_W-1:0] gm_itlb_tr_ppn;
  integer i;

  assign gm_itlb_va_vpn = gm_itlb_lk_va[47:12];
  assign gm_itlb_user = (gm_itlb_lk_priv == GM_PRIV_U);

  // canonical form per mode
  assign gm_itlb_canonical = (gm_itlb_lk_mode == GM_MODE_SV48) ?
      (&gm_itlb_lk_va[55:47] || ~|gm_itlb_lk_va[55:47]) :
      (&gm_itlb_lk_va[55:38] || ~|gm_itlb_lk_va[55:38]);

  // ternary compare
  // each stored bit is kept as a must-be-one and a must-be-zero flag with the page-size and
  // global masks already applied, so a bit compare is one and-or gate on the address
  always @(*) begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      gm_itlb_match[i] = gm_itlb_lk_entry_valid[i] &&
          ~|((gm_itlb_va_vpn & gm_itlb_lk_entry_zero[i*GM_VPN_W+:GM_VPN_W]) |
             (~gm_itlb_va_vpn & gm_itlb_lk_entry_one[i*GM_VPN_W+:GM_VPN_W])) &&
          ~|((gm_itlb_lk_asid & gm_itlb_lk_entry_asid_zero[i*GM_ASID_W+:GM_ASID_W]) |
             (~gm_itlb_lk_asid & gm_itlb_lk_entry_asid_one[i*GM_ASID_W+:GM_ASID_W]));
      gm_itlb_permit[i] = gm_itlb_user ? gm_itlb_lk_entry_exec_u[i] : gm_itlb_lk_entry_exec_s[i];
    end
  end

  // one-hot and-or select
  always @(*) begin
    gm_itlb_sel_ppn = {GM_PPN_W{1'b0}};
    for (i = 0; i < ENTRIES; i = i + 1) begin
      gm_itlb_sel_ppn = gm_itlb_sel_ppn |
          ({GM_PPN_W{gm_itlb_match[i]}} & gm_itlb_lk_entry_ppn[i*GM_PPN_W+:GM_PPN_W]);
    end
  end

  assign gm_itlb_any = |gm_itlb_match;
  assign gm_itlb_perm_hit = |(gm_itlb_match & gm_itlb_permit);
  assign gm_itlb_sel_lo = |(gm_itlb_match & gm_itlb_lk_entry_va_lo);
  assign gm_itlb_sel_mid = |(gm_itlb_match & gm_itlb_lk_entry_va_mid);

  // superpage offset bits come from the address, the stored ones are zero
  assign gm_itlb_tr_ppn[43:18] = gm_itlb_sel_ppn[43:18];
  assign gm_itlb_tr_ppn[17:9] = gm_itlb_sel_ppn[17:9] | ({9{gm_itlb_sel_mid}} & gm_itlb_va_vpn[17:9]);
  assign gm_itlb_tr_ppn[8:0] = gm_itlb_sel_ppn[8:0] | ({9{gm_itlb_sel_lo}} & gm_itlb_va_vpn[8:0]);

  assign gm_itlb_lk_hit = !gm_itlb_lk_translate || (gm_itlb_canonical && gm_itlb_perm_hit);
  assign gm_itlb_lk_miss = gm_itlb_lk_translate && gm_itlb_canonical && !gm_itlb_any;
  assign gm_itlb_lk_ppn = gm_itlb_lk_translate ? gm_itlb_tr_ppn : gm_itlb_lk_va[55:12];
  assign gm_itlb_lk_exc = (gm_itlb_lk_translate &&
                           (!gm_itlb_canonical || (gm_itlb_any && !gm_itlb_perm_hit))) ?
      GM_EXC_PAGE : GM_EXC_NONE;
  assign gm_itlb_lk_match = gm_itlb_match;

endmodule
