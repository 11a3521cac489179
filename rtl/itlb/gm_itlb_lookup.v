module gm_itlb_lookup (
    va,
    translate,
    mode,
    priv,
    asid,
    entry_valid,
    entry_vpn,
    entry_size,
    entry_asid,
    entry_g,
    entry_u,
    entry_x,
    entry_a,
    entry_ppn,
    hit,
    miss,
    ppn,
    exc,
    match
);

`include "gm_defs.vh"

  parameter integer ENTRIES = 48;

  localparam [1:0] SIZE_4K = 2'd0;
  localparam [1:0] SIZE_2M = 2'd1;

  input [GM_VA_W-1:12] va;
  input translate;
  input [GM_MODE_W-1:0] mode;
  input [GM_PRIV_W-1:0] priv;
  input [GM_ASID_W-1:0] asid;
  input [ENTRIES-1:0] entry_valid;
  input [ENTRIES*GM_VPN_W-1:0] entry_vpn;
  input [ENTRIES*2-1:0] entry_size;
  input [ENTRIES*GM_ASID_W-1:0] entry_asid;
  input [ENTRIES-1:0] entry_g;
  input [ENTRIES-1:0] entry_u;
  input [ENTRIES-1:0] entry_x;
  input [ENTRIES-1:0] entry_a;
  input [ENTRIES*GM_PPN_W-1:0] entry_ppn;
  output hit;
  output miss;
  output [GM_PPN_W-1:0] ppn;
  output [GM_EXC_W-1:0] exc;
  output [ENTRIES-1:0] match;

  wire [GM_VPN_W-1:0] gm_itlb_va_vpn;
  wire gm_itlb_canonical;
  reg [ENTRIES-1:0] gm_itlb_match;
  reg [GM_PPN_W-1:0] gm_itlb_sel_ppn;
  reg [1:0] gm_itlb_sel_size;
  reg gm_itlb_sel_u;
  reg gm_itlb_sel_x;
  reg gm_itlb_sel_a;
  wire gm_itlb_any;
  wire gm_itlb_perm_ok;
  wire [GM_PPN_W-1:0] gm_itlb_tr_ppn;
  integer i;

  assign gm_itlb_va_vpn = va[47:12];

  // canonical form per mode
  assign gm_itlb_canonical = (mode == GM_MODE_SV48) ? (&va[55:47] || ~|va[55:47]) :
                                                      (&va[55:38] || ~|va[55:38]);

  // compare and one-hot select
  always @(*) begin
    gm_itlb_match = {ENTRIES{1'b0}};
    gm_itlb_sel_ppn = {GM_PPN_W{1'b0}};
    gm_itlb_sel_size = 2'd0;
    gm_itlb_sel_u = 1'b0;
    gm_itlb_sel_x = 1'b0;
    gm_itlb_sel_a = 1'b0;
    for (i = 0; i < ENTRIES; i = i + 1) begin
      gm_itlb_match[i] = entry_valid[i] &&
          (entry_g[i] || (entry_asid[i*GM_ASID_W+:GM_ASID_W] == asid)) &&
          (entry_vpn[i*GM_VPN_W+18+:18] == gm_itlb_va_vpn[35:18]) &&
          ((entry_size[i*2+:2] != SIZE_4K && entry_size[i*2+:2] != SIZE_2M) ||
           (entry_vpn[i*GM_VPN_W+9+:9] == gm_itlb_va_vpn[17:9])) &&
          ((entry_size[i*2+:2] != SIZE_4K) || (entry_vpn[i*GM_VPN_W+:9] == gm_itlb_va_vpn[8:0]));
      if (gm_itlb_match[i]) begin
        gm_itlb_sel_ppn = gm_itlb_sel_ppn | entry_ppn[i*GM_PPN_W+:GM_PPN_W];
        gm_itlb_sel_size = gm_itlb_sel_size | entry_size[i*2+:2];
        gm_itlb_sel_u = gm_itlb_sel_u | entry_u[i];
        gm_itlb_sel_x = gm_itlb_sel_x | entry_x[i];
        gm_itlb_sel_a = gm_itlb_sel_a | entry_a[i];
      end
    end
  end

  assign gm_itlb_any = |gm_itlb_match;

  // execute permission, no SUM for fetch
  assign gm_itlb_perm_ok = gm_itlb_sel_x && gm_itlb_sel_a &&
                           ((priv == GM_PRIV_U) ? gm_itlb_sel_u : !gm_itlb_sel_u);

  // superpage offset bits come from the address
  assign gm_itlb_tr_ppn[43:18] = gm_itlb_sel_ppn[43:18];
  assign gm_itlb_tr_ppn[17:9] = (gm_itlb_sel_size == SIZE_4K || gm_itlb_sel_size == SIZE_2M) ?
                                gm_itlb_sel_ppn[17:9] : gm_itlb_va_vpn[17:9];
  assign gm_itlb_tr_ppn[8:0] = (gm_itlb_sel_size == SIZE_4K) ? gm_itlb_sel_ppn[8:0] :
                                                                gm_itlb_va_vpn[8:0];

  assign hit = !translate || (gm_itlb_canonical && gm_itlb_any && gm_itlb_perm_ok);
  assign miss = translate && gm_itlb_canonical && !gm_itlb_any;
  assign ppn = translate ? gm_itlb_tr_ppn : va[55:12];
  assign exc = (translate && (!gm_itlb_canonical || (gm_itlb_any && !gm_itlb_perm_ok))) ?
               GM_EXC_PAGE : GM_EXC_NONE;
  assign match = gm_itlb_match;

endmodule
