module gm_align_check (
    gm_align_data,
    gm_align_pc,
    gm_align_rvc,
    gm_align_start0,
    gm_align_start1,
    gm_align_ctv,
    gm_align_ctt,
    gm_align_avail,
    gm_align_sin,
    gm_align_fhw,
    gm_align_policy,
    gm_align_pdinfo,
    gm_align_pexit,
    gm_align_endv,
    gm_align_e32,
    gm_align_dinfo,
    gm_align_so,
    gm_align_so_hw,
    gm_align_lim_end,
    gm_align_match,
    gm_align_target0,
    gm_align_target1
);

  `include "gm_defs.vh"

  input [255:0] gm_align_data;
  input [GM_VA_W-1:0] gm_align_pc;
  input [GM_BLK_HW-1:0] gm_align_rvc;
  input [GM_BLK_HW-1:0] gm_align_start0;
  input [GM_BLK_HW-1:0] gm_align_start1;
  input [GM_BLK_HW-1:0] gm_align_ctv;
  input [GM_BLK_HW*GM_TYPE_W-1:0] gm_align_ctt;
  input [GM_BLK_HW-1:0] gm_align_avail;
  input gm_align_sin;
  input [15:0] gm_align_fhw;
  input gm_align_policy;
  input [GM_DINFO_W-1:0] gm_align_pdinfo;
  input [GM_EXIT_W-1:0] gm_align_pexit;
  output [GM_BLK_HW-1:0] gm_align_endv;
  output [GM_BLK_HW-1:0] gm_align_e32;
  output [GM_DINFO_W-1:0] gm_align_dinfo;
  output gm_align_so;
  output [15:0] gm_align_so_hw;
  output [GM_HW_OFF_W-1:0] gm_align_lim_end;
  output gm_align_match;
  output [GM_VA_W-1:0] gm_align_target0;
  output [GM_VA_W-1:0] gm_align_target1;

  wire [GM_BLK_HW-1:0] gm_align_start = gm_align_sin ? gm_align_start1 : gm_align_start0;

  // joined straddling instruction
  wire [31:0] gm_align_joined = {gm_align_data[15:0], gm_align_fhw};
  wire gm_align_joined_ct;
  wire [GM_TYPE_W-1:0] gm_align_joined_type;

  gm_align_ctdecode u_joined (
      .gm_align_word(gm_align_joined),
      .gm_align_ct  (gm_align_joined_ct),
      .gm_align_type(gm_align_joined_type)
  );

  // instruction ends, words and control transfers by last halfword
  reg [GM_BLK_HW-1:0] gm_align_endv_d;
  reg [GM_BLK_HW-1:0] gm_align_e32_d;
  reg [GM_BLK_HW-1:0] gm_align_ctm;
  reg [GM_BLK_HW*GM_TYPE_W-1:0] gm_align_ett;
  reg [GM_BLK_HW*32-1:0] gm_align_words;
  integer e;
  always @(*) begin
    for (e = 0; e < GM_BLK_HW; e = e + 1) begin
      if (e == 0) begin
        gm_align_e32_d[e] = gm_align_sin;
        gm_align_endv_d[e] = gm_align_avail[e] &
            (gm_align_sin | (gm_align_start[e] & gm_align_rvc[e]));
        gm_align_ctm[e] = gm_align_sin ? gm_align_joined_ct : gm_align_ctv[e];
        gm_align_ett[GM_TYPE_W*e+:GM_TYPE_W] = gm_align_sin ? gm_align_joined_type :
            gm_align_ctt[GM_TYPE_W*e+:GM_TYPE_W];
        gm_align_words[32*e+:32] = gm_align_sin ? gm_align_joined :
            {16'd0, gm_align_data[16*e+:16]};
      end else begin
        gm_align_e32_d[e] = gm_align_start[e-1] & !gm_align_rvc[e-1];
        gm_align_endv_d[e] = gm_align_avail[e] &
            (gm_align_e32_d[e] | (gm_align_start[e] & gm_align_rvc[e]));
        gm_align_ctm[e] = gm_align_e32_d[e] ? gm_align_ctv[e-1] : gm_align_ctv[e];
        gm_align_ett[GM_TYPE_W*e+:GM_TYPE_W] = gm_align_e32_d[e] ?
            gm_align_ctt[GM_TYPE_W*(e-1)+:GM_TYPE_W] : gm_align_ctt[GM_TYPE_W*e+:GM_TYPE_W];
        gm_align_words[32*e+:32] = gm_align_e32_d[e] ? gm_align_data[16*(e-1)+:32] :
            {16'd0, gm_align_data[16*e+:16]};
      end
      gm_align_ctm[e] = gm_align_ctm[e] & gm_align_endv_d[e];
    end
  end

  // last halfword before the limit
  wire [GM_HW_OFF_W-1:0] gm_align_lim = gm_align_pc[5] ? (4'd15 - gm_align_pc[4:1]) : 4'd15;
  assign gm_align_so = gm_align_start[gm_align_lim] & !gm_align_rvc[gm_align_lim];
  assign gm_align_so_hw = gm_align_data[{gm_align_lim, 4'd0}+:16];
  assign gm_align_lim_end = gm_align_lim;

  // first and second control transfer
  wire [GM_BLK_HW-1:0] gm_align_ctm2 = gm_align_ctm & (gm_align_ctm - 1'b1);
  reg [GM_HW_OFF_W-1:0] gm_align_first;
  reg [GM_HW_OFF_W-1:0] gm_align_second;
  reg [GM_TYPE_W-1:0] gm_align_type1;
  reg [GM_TYPE_W-1:0] gm_align_type2;
  integer p;
  always @(*) begin
    gm_align_first  = {GM_HW_OFF_W{1'b0}};
    gm_align_second = {GM_HW_OFF_W{1'b0}};
    gm_align_type1  = GM_TYPE_COND;
    gm_align_type2  = GM_TYPE_COND;
    for (p = GM_BLK_HW - 1; p >= 0; p = p - 1) begin
      if (gm_align_ctm[p]) begin
        gm_align_first = p[GM_HW_OFF_W-1:0];
        gm_align_type1 = gm_align_ett[GM_TYPE_W*p+:GM_TYPE_W];
      end
      if (gm_align_ctm2[p]) begin
        gm_align_second = p[GM_HW_OFF_W-1:0];
        gm_align_type2  = gm_align_ett[GM_TYPE_W*p+:GM_TYPE_W];
      end
    end
  end

  wire gm_align_any = |gm_align_ctm;
  wire gm_align_any2 = |gm_align_ctm2;
  wire gm_align_bypass = (gm_align_policy == GM_POLICY_BYPASS1) & gm_align_any &
      (gm_align_type1 == GM_TYPE_COND);

  // predecoded dinfo under the policy
  reg [GM_SLOT_W-1:0] gm_align_slot0;
  reg [GM_SLOT_W-1:0] gm_align_slot1;
  reg [GM_HW_OFF_W-1:0] gm_align_end;
  always @(*) begin
    gm_align_slot0 = {GM_SLOT_W{1'b0}};
    gm_align_slot1 = {GM_SLOT_W{1'b0}};
    gm_align_end   = gm_align_lim;
    if (gm_align_bypass) begin
      gm_align_slot0 = {1'b1, GM_TYPE_COND, gm_align_first};
      if (gm_align_any2) begin
        gm_align_slot1 = {1'b1, gm_align_type2, gm_align_second};
        gm_align_end   = gm_align_second;
      end
    end else if (gm_align_any) begin
      gm_align_slot1 = {1'b1, gm_align_type1, gm_align_first};
      gm_align_end   = gm_align_first;
    end
  end

  assign gm_align_dinfo = {gm_align_sin, gm_align_end, gm_align_slot1, gm_align_slot0};
  assign gm_align_endv  = gm_align_endv_d;
  assign gm_align_e32   = gm_align_e32_d;

  // prediction check up to the predicted exit
  wire [GM_SLOT_W-1:0] gm_align_pslot0 = gm_align_pdinfo[GM_DI_SLOT0_LSB+:GM_SLOT_W];
  wire [GM_SLOT_W-1:0] gm_align_pslot1 = gm_align_pdinfo[GM_DI_SLOT1_LSB+:GM_SLOT_W];
  wire [GM_HW_OFF_W-1:0] gm_align_pend = gm_align_pdinfo[GM_DI_END_LSB+:GM_HW_OFF_W];
  wire gm_align_s0_same = (gm_align_pslot0[GM_SLOT_VALID_BIT] == gm_align_slot0[GM_SLOT_VALID_BIT])
      & (!gm_align_pslot0[GM_SLOT_VALID_BIT] | (gm_align_pslot0 == gm_align_slot0));
  wire gm_align_s1_same = (gm_align_pslot1[GM_SLOT_VALID_BIT] == gm_align_slot1[GM_SLOT_VALID_BIT])
      & (!gm_align_pslot1[GM_SLOT_VALID_BIT] | (gm_align_pslot1 == gm_align_slot1));

  // a jump or call with no target from the BTB falls through in the selection, and only a
  // misfetch gives it the predecoded target
  wire [GM_TYPE_W-1:0] gm_align_st1 = gm_align_slot1[GM_SLOT_TYPE_LSB+:GM_TYPE_W];
  wire gm_align_uncond1 = gm_align_slot1[GM_SLOT_VALID_BIT] &
      ((gm_align_st1 == GM_TYPE_JUMP) | (gm_align_st1 == GM_TYPE_CALL));

  reg gm_align_match_d;
  always @(*) begin
    case (gm_align_pexit)
      GM_EXIT_SLOT0: gm_align_match_d = gm_align_s0_same & gm_align_pslot0[GM_SLOT_VALID_BIT];
      GM_EXIT_SLOT1:
      gm_align_match_d = gm_align_s0_same & gm_align_s1_same & gm_align_pslot1[GM_SLOT_VALID_BIT];
      default:
      gm_align_match_d = gm_align_s0_same & gm_align_s1_same & (gm_align_pend == gm_align_end) &
          !gm_align_uncond1;
    endcase
  end

  assign gm_align_match = gm_align_match_d;

  // direct targets of the predecoded slots
  wire [GM_HW_OFF_W-1:0] gm_align_off0 = gm_align_slot0[GM_SLOT_OFF_LSB+:GM_HW_OFF_W];
  wire [GM_HW_OFF_W-1:0] gm_align_off1 = gm_align_slot1[GM_SLOT_OFF_LSB+:GM_HW_OFF_W];
  wire [GM_TYPE_W-1:0] gm_align_t1 = gm_align_slot1[GM_SLOT_TYPE_LSB+:GM_TYPE_W];
  wire gm_align_direct0 = gm_align_slot0[GM_SLOT_VALID_BIT];
  wire gm_align_direct1 = gm_align_slot1[GM_SLOT_VALID_BIT] &
      ((gm_align_t1 == GM_TYPE_COND) | (gm_align_t1 == GM_TYPE_JUMP) |
       (gm_align_t1 == GM_TYPE_CALL));
  wire [GM_VA_W-1:0] gm_align_ipc0 = gm_align_pc +
      {{(GM_VA_W - GM_HW_OFF_W - 1) {1'b0}}, gm_align_off0, 1'b0} -
      (gm_align_e32_d[gm_align_off0] ? 56'd2 : 56'd0);
  wire [GM_VA_W-1:0] gm_align_ipc1 = gm_align_pc +
      {{(GM_VA_W - GM_HW_OFF_W - 1) {1'b0}}, gm_align_off1, 1'b0} -
      (gm_align_e32_d[gm_align_off1] ? 56'd2 : 56'd0);
  wire [GM_VA_W-1:0] gm_align_sum0;
  wire [GM_VA_W-1:0] gm_align_sum1;

  gm_align_target u_target0 (
      .gm_align_word  (gm_align_words[{gm_align_off0, 5'd0}+:32]),
      .gm_align_pc    (gm_align_ipc0),
      .gm_align_target(gm_align_sum0)
  );

  gm_align_target u_target1 (
      .gm_align_word  (gm_align_words[{gm_align_off1, 5'd0}+:32]),
      .gm_align_pc    (gm_align_ipc1),
      .gm_align_target(gm_align_sum1)
  );

  wire gm_align_unused = &{1'b0, gm_align_pdinfo[GM_DI_STRADDLE_BIT]};

  assign gm_align_target0 = gm_align_direct0 ? gm_align_sum0 : {GM_VA_W{1'b0}};
  assign gm_align_target1 = gm_align_direct1 ? gm_align_sum1 : {GM_VA_W{1'b0}};

endmodule
