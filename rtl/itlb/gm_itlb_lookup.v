module gm_itlb_lookup (
    gm_itlb_lk_va,
    gm_itlb_lk_translate,
    gm_itlb_lk_mode,
    gm_itlb_lk_priv,
    gm_itlb_lk_asid,
    gm_itlb_lk_entry_valid,
    gm_itlb_lk_entry_vpn,
    gm_itlb_lk_entry_size,
    gm_itlb_lk_entry_asid,
    gm_itlb_lk_entry_g,
    gm_itlb_lk_entry_u,
    gm_itlb_lk_entry_x,
    gm_itlb_lk_entry_a,
    gm_itlb_lk_entry_ppn,
    gm_itlb_lk_hit,
    gm_itlb_lk_miss,
    gm_itlb_lk_ppn,
    gm_itlb_lk_exc,
    gm_itlb_lk_match
);

  `include "gm_defs.vh"

  parameter integer ENTRIES = 48;

  localparam [1:0] SIZE_4K = 2'd0;
  localparam [1:0] SIZE_2M = 2'd1;

  input [GM_VA_W-1:12] gm_itlb_lk_va;
  input gm_itlb_lk_translate;
  input [GM_MODE_W-1:0] gm_itlb_lk_mode;
  input [GM_PRIV_W-1:0] gm_itlb_lk_priv;
  input [GM_ASID_W-1:0] gm_itlb_lk_asid;
  input [ENTRIES-1:0] gm_itlb_lk_entry_valid;
  input [ENTRIES*GM_VPN_W-1:0] gm_itlb_lk_entry_vpn;
  input [ENTRIES*2-1:0] gm_itlb_lk_entry_size;
  input [ENTRIES*GM_ASID_W-1:0] gm_itlb_lk_entry_asid;
  input [ENTRIES-1:0] gm_itlb_lk_entry_g;
  input [ENTRIES-1:0] gm_itlb_lk_entry_u;
  input [ENTRIES-1:0] gm_itlb_lk_entry_x;
  input [ENTRIES-1:0] gm_itlb_lk_entry_a;
  input [ENTRIES*GM_PPN_W-1:0] gm_itlb_lk_entry_ppn;
  output gm_itlb_lk_hit;
  output gm_itlb_lk_miss;
  output [GM_PPN_W-1:0] gm_itlb_lk_ppn;
  output [GM_EXC_W-1:0] gm_itlb_lk_exc;
  output [ENTRIES-1:0] gm_itlb_lk_match;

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

  assign gm_itlb_va_vpn = gm_itlb_lk_va[47:12];

  // canonical form per mode
  assign gm_itlb_canonical = (gm_itlb_lk_mode == GM_MODE_SV48) ? (&gm_itlb_lk_va[55:47] || ~|gm_itlb_lk_va[55:47]) :
                                                      (&gm_itlb_lk_va[55:38] || ~|gm_itlb_lk_va[55:38]);

  // compare and one-hot select
  always @(*) begin
    gm_itlb_match = {ENTRIES{1'b0}};
    gm_itlb_sel_ppn = {GM_PPN_W{1'b0}};
    gm_itlb_sel_size = 2'd0;
    gm_itlb_sel_u = 1'b0;
    gm_itlb_sel_x = 1'b0;
    gm_itlb_sel_a = 1'b0;
    for (i = 0; i < ENTRIES; i = i + 1) begin
      gm_itlb_match[i] = gm_itlb_lk_entry_valid[i] &&
          (gm_itlb_lk_entry_g[i] || (gm_itlb_lk_entry_asid[i*GM_ASID_W+:GM_ASID_W] == gm_itlb_lk_asid)) &&
          (gm_itlb_lk_entry_vpn[i*GM_VPN_W+18+:18] == gm_itlb_va_vpn[35:18]) &&
          ((gm_itlb_lk_entry_size[i*2+:2] != SIZE_4K && gm_itlb_lk_entry_size[i*2+:2] != SIZE_2M) ||
           (gm_itlb_lk_entry_vpn[i*GM_VPN_W+9+:9] == gm_itlb_va_vpn[17:9])) &&
          ((gm_itlb_lk_entry_size[i*2+:2] != SIZE_4K) || (gm_itlb_lk_entry_vpn[i*GM_VPN_W+:9] == gm_itlb_va_vpn[8:0]));
      if (gm_itlb_match[i]) begin
        gm_itlb_sel_ppn = gm_itlb_sel_ppn | gm_itlb_lk_entry_ppn[i*GM_PPN_W+:GM_PPN_W];
        gm_itlb_sel_size = gm_itlb_sel_size | gm_itlb_lk_entry_size[i*2+:2];
        gm_itlb_sel_u = gm_itlb_sel_u | gm_itlb_lk_entry_u[i];
        gm_itlb_sel_x = gm_itlb_sel_x | gm_itlb_lk_entry_x[i];
        gm_itlb_sel_a = gm_itlb_sel_a | gm_itlb_lk_entry_a[i];
      end
    end
  end

  assign gm_itlb_any = |gm_itlb_match;

  // execute permission, no SUM for fetch
  assign gm_itlb_perm_ok = gm_itlb_sel_x && gm_itlb_sel_a &&
                           ((gm_itlb_lk_priv == GM_PRIV_U) ? gm_itlb_sel_u : !gm_itlb_sel_u);

  // superpage offset bits come from the address
  assign gm_itlb_tr_ppn[43:18] = gm_itlb_sel_ppn[43:18];
  assign gm_itlb_tr_ppn[17:9] = (gm_itlb_sel_size == SIZE_4K || gm_itlb_sel_size == SIZE_2M) ?
                                gm_itlb_sel_ppn[17:9] : gm_itlb_va_vpn[17:9];
  assign gm_itlb_tr_ppn[8:0] = (gm_itlb_sel_size == SIZE_4K) ? gm_itlb_sel_ppn[8:0] :
                                                                gm_itlb_va_vpn[8:0];

  assign gm_itlb_lk_hit = !gm_itlb_lk_translate || (gm_itlb_canonical && gm_itlb_any && gm_itlb_perm_ok);
  assign gm_itlb_lk_miss = gm_itlb_lk_translate && gm_itlb_canonical && !gm_itlb_any;
  assign gm_itlb_lk_ppn = gm_itlb_lk_translate ? gm_itlb_tr_ppn : gm_itlb_lk_va[55:12];
  assign gm_itlb_lk_exc = (gm_itlb_lk_translate && (!gm_itlb_canonical || (gm_itlb_any && !gm_itlb_perm_ok))) ?
               GM_EXC_PAGE : GM_EXC_NONE;
  assign gm_itlb_lk_match = gm_itlb_match;

endmodule
