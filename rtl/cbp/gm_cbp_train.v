module gm_cbp_train (
    clk,
    rst_n,
    gm_ghm_trn_cbp_valid,
    gm_ghm_trn_cbp_rec,
    gm_cbp_trn_ready,
    gm_cbp_tage_en,
    gm_cbp_bim_en,
    gm_cbp_flush_t,
    gm_cbp_op_ready_t,
    gm_cbp_bop_ready_t,
    gm_cbp_op_valid_t,
    gm_cbp_ops_t,
    gm_cbp_bop_valid_t,
    gm_cbp_bop_t,
    gm_cbp_age_t
);

  `include "gm_defs.vh"

  localparam [1:0] OP_UPDATE = 2'd0;
  localparam [1:0] OP_ALLOC = 2'd1;
  localparam [1:0] OP_UDEC = 2'd2;
  localparam [1:0] U_KEEP = 2'd0;
  localparam [1:0] U_INC = 2'd1;
  localparam [1:0] U_DEC = 2'd2;

  input clk;
  input rst_n;
  input gm_ghm_trn_cbp_valid;
  input [GM_TR_W-1:0] gm_ghm_trn_cbp_rec;
  output gm_cbp_trn_ready;
  input gm_cbp_tage_en;
  input gm_cbp_bim_en;
  input gm_cbp_flush_t;
  input [GM_CBP_TABLES-1:0] gm_cbp_op_ready_t;
  input gm_cbp_bop_ready_t;
  output [GM_CBP_TABLES-1:0] gm_cbp_op_valid_t;
  output reg [GM_CBP_TABLES*GM_CBP_OP_W-1:0] gm_cbp_ops_t;
  output gm_cbp_bop_valid_t;
  output [GM_CBP_BOP_W-1:0] gm_cbp_bop_t;
  output gm_cbp_age_t;

  integer t;
  integer s;

  // record register
  localparam integer KEEP_W = GM_OWNER_W + GM_DINFO_W + 5 + GM_CBP_META_W;

  reg gm_cbp_rec_valid_q;
  reg [KEEP_W-1:0] gm_cbp_rec_q;
  reg [GM_CBP_AGE_W-1:0] gm_cbp_age_q;
  wire gm_cbp_engines_ready;
  wire gm_cbp_dispatch;

  assign gm_cbp_trn_ready = rst_n && (!gm_cbp_rec_valid_q || gm_cbp_dispatch);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_cbp_rec_valid_q <= 1'b0;
    end else if (gm_cbp_flush_t) begin
      gm_cbp_rec_valid_q <= 1'b0;
    end else if (gm_cbp_trn_ready) begin
      gm_cbp_rec_valid_q <= gm_ghm_trn_cbp_valid;
    end
  end

  // A flush clears the valid bit, and the record is then never read, so the record load leaves
  // the flush out to keep that port off its enable.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_cbp_rec_q <= {KEEP_W{1'b0}};
    end else if (gm_ghm_trn_cbp_valid && (!gm_cbp_rec_valid_q || gm_cbp_engines_ready)) begin
      gm_cbp_rec_q <= {
        gm_ghm_trn_cbp_rec[GM_TR_CBPM_LSB+:GM_CBP_META_W],
        gm_ghm_trn_cbp_rec[GM_TR_RTAKEN_LSB+:2],
        gm_ghm_trn_cbp_rec[GM_TR_RVALID_LSB+:2],
        gm_ghm_trn_cbp_rec[GM_TR_PDIV_BIT],
        gm_ghm_trn_cbp_rec[GM_TR_PDI_LSB+:GM_DINFO_W],
        gm_ghm_trn_cbp_rec[GM_TR_OWNER_LSB+:GM_OWNER_W]
      };
    end
  end

  // record fields
  wire [GM_OWNER_W-1:0] gm_cbp_owner_t;
  wire [GM_DINFO_W-1:0] gm_cbp_pdi_t;
  wire gm_cbp_pdiv_t;
  wire [1:0] gm_cbp_rvalid_t;
  wire [1:0] gm_cbp_out_t;
  wire [GM_CBP_META_W-1:0] gm_cbp_meta_t;

  assign gm_cbp_owner_t = gm_cbp_rec_q[0+:GM_OWNER_W];
  assign gm_cbp_pdi_t = gm_cbp_rec_q[GM_OWNER_W+:GM_DINFO_W];
  assign gm_cbp_pdiv_t = gm_cbp_rec_q[GM_OWNER_W+GM_DINFO_W];
  assign gm_cbp_rvalid_t = gm_cbp_rec_q[GM_OWNER_W+GM_DINFO_W+1+:2];
  assign gm_cbp_out_t = gm_cbp_rec_q[GM_OWNER_W+GM_DINFO_W+3+:2];
  assign gm_cbp_meta_t = gm_cbp_rec_q[GM_OWNER_W+GM_DINFO_W+5+:GM_CBP_META_W];

  // trained slots
  reg [1:0] gm_cbp_trn_t;
  reg [GM_SLOT_W-1:0] gm_cbp_slot;

  always @(*) begin
    for (s = 0; s < 2; s = s + 1) begin
      gm_cbp_slot = gm_cbp_pdi_t[s*GM_SLOT_W+:GM_SLOT_W];
      gm_cbp_trn_t[s] = gm_cbp_meta_t[GM_CBP_META_VALID_BIT] && gm_cbp_pdiv_t &&
          gm_cbp_slot[GM_SLOT_VALID_BIT] && gm_cbp_rvalid_t[s] &&
          (gm_cbp_slot[GM_SLOT_TYPE_LSB+:GM_TYPE_W] == GM_TYPE_COND);
    end
  end

  // provider and alternate views
  wire [2:0] gm_cbp_prov_t;
  wire [2:0] gm_cbp_alt_t;
  wire [5:0] gm_cbp_pctr_t;
  wire [5:0] gm_cbp_actr_t;
  wire [3:0] gm_cbp_bctr_t;
  wire gm_cbp_bok_t;
  wire [1:0] gm_cbp_taken_t;
  wire [1:0] gm_cbp_bpred_t;
  wire [1:0] gm_cbp_ppred_t;
  wire [1:0] gm_cbp_apred_t;
  wire [1:0] gm_cbp_pu_t;
  wire gm_cbp_misp_t;
  wire gm_cbp_prov_ok_t;
  wire gm_cbp_alt_ok_t;
  reg [7:0] gm_cbp_u_all_t;

  assign gm_cbp_prov_t = gm_cbp_meta_t[GM_CBP_META_PROV_LSB+:3];
  assign gm_cbp_alt_t = gm_cbp_meta_t[GM_CBP_META_ALT_LSB+:3];
  assign gm_cbp_pctr_t = gm_cbp_meta_t[GM_CBP_META_PCTR_LSB+:6];
  assign gm_cbp_actr_t = gm_cbp_meta_t[GM_CBP_META_ACTR_LSB+:6];
  assign gm_cbp_bctr_t = gm_cbp_meta_t[GM_CBP_META_BCTR_LSB+:4];
  assign gm_cbp_bok_t = gm_cbp_meta_t[GM_CBP_META_BOK_BIT];
  assign gm_cbp_taken_t = gm_cbp_meta_t[GM_CBP_META_TAKEN_LSB+:2];
  assign gm_cbp_bpred_t = {gm_cbp_bok_t && gm_cbp_bctr_t[3], gm_cbp_bok_t && gm_cbp_bctr_t[1]};
  assign gm_cbp_ppred_t = (gm_cbp_prov_t != 3'd0) ? {gm_cbp_pctr_t[5], gm_cbp_pctr_t[2]} :
                          gm_cbp_bpred_t;
  assign gm_cbp_apred_t = (gm_cbp_alt_t != 3'd0) ? {gm_cbp_actr_t[5], gm_cbp_actr_t[2]} :
                          gm_cbp_bpred_t;
  assign gm_cbp_misp_t = |(gm_cbp_trn_t & (gm_cbp_taken_t ^ gm_cbp_out_t));
  assign gm_cbp_prov_ok_t = !(|(gm_cbp_trn_t & (gm_cbp_ppred_t ^ gm_cbp_out_t)));
  assign gm_cbp_alt_ok_t = !(|(gm_cbp_trn_t & (gm_cbp_apred_t ^ gm_cbp_out_t)));

  always @(*) begin
    for (t = 0; t < GM_CBP_TABLES; t = t + 1) begin
      gm_cbp_u_all_t[t*2+:2] = gm_cbp_meta_t[GM_CBP_META_T_LSB+t*GM_CBP_MT_W+GM_CBP_MT_U_LSB+:2];
    end
  end

  // providers 1 to 4 index the four useful fields in two bits
  assign gm_cbp_pu_t = (gm_cbp_prov_t == 3'd0) ? 2'd0 :
      gm_cbp_u_all_t[{gm_cbp_prov_t[1:0] - 2'd1, 1'b0}+:2];

  // counter changes
  function [1:0] ctr3_moves;
    input [1:0] trn;
    input [1:0] out;
    input [5:0] ctr;
    begin
      ctr3_moves = {trn[1] && (out[1] ? (ctr[5:3] != 3'd7) : (ctr[5:3] != 3'd0)),
                    trn[0] && (out[0] ? (ctr[2:0] != 3'd7) : (ctr[2:0] != 3'd0))};
    end
  endfunction

  wire [1:0] gm_cbp_pmove_t;
  wire [1:0] gm_cbp_amove_t;
  wire [1:0] gm_cbp_uop_t;
  wire gm_cbp_umove_t;
  reg [1:0] gm_cbp_bmove_t;

  assign gm_cbp_pmove_t = ctr3_moves(gm_cbp_trn_t, gm_cbp_out_t, gm_cbp_pctr_t);
  assign gm_cbp_amove_t = ctr3_moves(gm_cbp_trn_t, gm_cbp_out_t, gm_cbp_actr_t);
  assign gm_cbp_uop_t = (gm_cbp_prov_ok_t == gm_cbp_alt_ok_t) ? U_KEEP :
                        gm_cbp_prov_ok_t ? U_INC : U_DEC;
  assign gm_cbp_umove_t = (gm_cbp_uop_t == U_INC && gm_cbp_pu_t != 2'd3) ||
                          (gm_cbp_uop_t == U_DEC && gm_cbp_pu_t != 2'd0);

  always @(*) begin
    for (s = 0; s < 2; s = s + 1) begin
      gm_cbp_bmove_t[s] = gm_cbp_trn_t[s] &&
          (gm_cbp_out_t[s] ? (gm_cbp_bctr_t[s*2+:2] != 2'd3) : (gm_cbp_bctr_t[s*2+:2] != 2'd0));
    end
  end

  // allocation targets: the two shortest longer tables with a free entry
  wire gm_cbp_alloc_t;
  reg [GM_CBP_TABLES-1:0] gm_cbp_free_t;
  reg [GM_CBP_TABLES-1:0] gm_cbp_longer_t;
  reg [GM_CBP_TABLES-1:0] gm_cbp_pick_t;
  reg [2:0] gm_cbp_picked_t;
  reg gm_cbp_found_t;

  assign gm_cbp_alloc_t = gm_cbp_misp_t && gm_cbp_tage_en && (gm_cbp_prov_t != 3'd4);

  always @(*) begin
    gm_cbp_found_t  = 1'b0;
    gm_cbp_picked_t = 3'd0;
    for (t = 0; t < GM_CBP_TABLES; t = t + 1) begin
      gm_cbp_longer_t[t] = (t >= gm_cbp_prov_t);
      gm_cbp_free_t[t] = gm_cbp_longer_t[t] && (gm_cbp_u_all_t[t*2+:2] == 2'd0);
      gm_cbp_pick_t[t] = gm_cbp_free_t[t] && ({29'd0, gm_cbp_picked_t} < GM_CBP_ALLOC_TABLES);
      gm_cbp_picked_t = gm_cbp_picked_t + {2'd0, gm_cbp_pick_t[t]};
      gm_cbp_found_t = gm_cbp_found_t || gm_cbp_free_t[t];
    end
  end

  // tagged table operations
  reg [GM_CBP_TABLES-1:0] gm_cbp_op_need_t;
  reg [GM_CBP_OP_W-1:0] gm_cbp_op;
  reg [GM_CBP_MT_U_LSB-1:0] gm_cbp_mt;

  always @(*) begin
    for (t = 0; t < GM_CBP_TABLES; t = t + 1) begin
      gm_cbp_mt = gm_cbp_meta_t[GM_CBP_META_T_LSB+t*GM_CBP_MT_W+:GM_CBP_MT_U_LSB];
      gm_cbp_op = {GM_CBP_OP_W{1'b0}};
      gm_cbp_op[GM_CBP_OP_ROW_LSB+:GM_CBP_ROW_W] = gm_cbp_mt[GM_CBP_MT_ROW_LSB+:GM_CBP_ROW_W];
      gm_cbp_op[GM_CBP_OP_COL_LSB+:3] = gm_cbp_mt[GM_CBP_MT_COL_LSB+:3];
      gm_cbp_op[GM_CBP_OP_TAG_LSB+:GM_CBP_TAG_W] = gm_cbp_mt[GM_CBP_MT_TAG_LSB+:GM_CBP_TAG_W];
      gm_cbp_op[GM_CBP_OP_OWNER_LSB+:GM_OWNER_W] = gm_cbp_owner_t;
      gm_cbp_op[GM_CBP_OP_EN_LSB+:2] = gm_cbp_trn_t;
      gm_cbp_op[GM_CBP_OP_DIR_LSB+:2] = gm_cbp_out_t;
      gm_cbp_op_need_t[t] = 1'b0;
      if (gm_cbp_tage_en && (|gm_cbp_trn_t)) begin
        if (gm_cbp_prov_t == t[2:0] + 3'd1) begin
          gm_cbp_op[GM_CBP_OP_KIND_LSB+:2] = OP_UPDATE;
          gm_cbp_op[GM_CBP_OP_U_LSB+:2] = gm_cbp_uop_t;
          gm_cbp_op_need_t[t] = (|gm_cbp_pmove_t) || gm_cbp_umove_t;
        end else if (gm_cbp_alt_t == t[2:0] + 3'd1) begin
          gm_cbp_op[GM_CBP_OP_KIND_LSB+:2] = OP_UPDATE;
          gm_cbp_op_need_t[t] = (gm_cbp_pu_t == 2'd0) && (|gm_cbp_amove_t);
        end else if (gm_cbp_alloc_t && gm_cbp_pick_t[t]) begin
          gm_cbp_op[GM_CBP_OP_KIND_LSB+:2] = OP_ALLOC;
          gm_cbp_op_need_t[t] = 1'b1;
        end else if (gm_cbp_alloc_t && !gm_cbp_found_t && gm_cbp_longer_t[t]) begin
          gm_cbp_op[GM_CBP_OP_KIND_LSB+:2] = OP_UDEC;
          gm_cbp_op_need_t[t] = 1'b1;
        end
      end
      gm_cbp_ops_t[t*GM_CBP_OP_W+:GM_CBP_OP_W] = gm_cbp_op;
    end
  end

  // bimodal operation: provider, or alternate of a provider with no useful count
  wire gm_cbp_bim_use_t;
  wire gm_cbp_bop_need_t;

  assign gm_cbp_bim_use_t = (gm_cbp_prov_t == 3'd0) ||
                            (gm_cbp_alt_t == 3'd0 && gm_cbp_pu_t == 2'd0);
  assign gm_cbp_bop_need_t = gm_cbp_bim_en && (|gm_cbp_trn_t) && gm_cbp_bim_use_t &&
                             (!gm_cbp_bok_t || (|gm_cbp_bmove_t));
  assign gm_cbp_bop_t = {
    gm_cbp_out_t,
    gm_cbp_trn_t,
    gm_cbp_owner_t,
    gm_cbp_meta_t[GM_CBP_META_BCOL_LSB+:GM_CBP_BIM_COL_W],
    gm_cbp_meta_t[GM_CBP_META_BROW_LSB+:GM_CBP_BIM_ROW_W]
  };

  // dispatch once every engine that gets an operation is idle
  assign gm_cbp_engines_ready = ((gm_cbp_op_need_t & ~gm_cbp_op_ready_t) == {GM_CBP_TABLES{1'b0}})
      && (!gm_cbp_bop_need_t || gm_cbp_bop_ready_t);
  assign gm_cbp_dispatch = gm_cbp_rec_valid_q && !gm_cbp_flush_t && gm_cbp_engines_ready;
  assign gm_cbp_bop_valid_t = gm_cbp_dispatch && gm_cbp_bop_need_t;
  assign gm_cbp_op_valid_t = gm_cbp_dispatch ? gm_cbp_op_need_t : {GM_CBP_TABLES{1'b0}};

  // useful aging after a run of failed allocations
  wire gm_cbp_alloc_fail_t;

  assign gm_cbp_alloc_fail_t = gm_cbp_dispatch && gm_cbp_alloc_t && !gm_cbp_found_t;
  assign gm_cbp_age_t = gm_cbp_alloc_fail_t && (gm_cbp_age_q == {GM_CBP_AGE_W{1'b1}} - 1'b1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_cbp_age_q <= {GM_CBP_AGE_W{1'b0}};
    end else if (gm_cbp_age_t) begin
      gm_cbp_age_q <= {GM_CBP_AGE_W{1'b0}};
    end else if (gm_cbp_alloc_fail_t) begin
      gm_cbp_age_q <= gm_cbp_age_q + 1'b1;
    end else if (gm_cbp_dispatch && gm_cbp_alloc_t && gm_cbp_age_q != {GM_CBP_AGE_W{1'b0}}) begin
      gm_cbp_age_q <= gm_cbp_age_q - 1'b1;
    end
  end

endmodule
