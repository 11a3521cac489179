module gm_dip (
    clk,
    rst_n,
    gm_iag_adv_p0,
    gm_iag_valid_p0,
    gm_iag_pc_p0,
    gm_iag_rdr_valid,
    gm_iag_rdr_kind,
    gm_iag_rdr_cold,
    gm_cfg_enable,
    gm_cfg_flush,
    gm_cfg_part_en,
    gm_cfg_owner,
    gm_ras_top_p0,
    gm_dip_ret_valid_p0,
    gm_dip_ret_dinfo_p0,
    gm_dip_two_valid_p0,
    gm_dip_two_dinfo_p0,
    gm_dip_stall_p0,
    gm_dip_meta_p0,
    gm_dip_snap_p0,
    gm_iag_ahead_p0,
    gm_iag_ahead_dip,
    gm_iag_restore_p0,
    gm_iag_restore_dip,
    gm_iag_restart_pc,
    gm_iag_ret_early,
    gm_iag_ret_early_pc,
    gm_iag_rdr_early,
    gm_ghm_trn_dip_valid,
    gm_ghm_trn_dip_rec,
    gm_ghm_trn_urgent,
    gm_dip_trn_ready
);

  `include "gm_defs.vh"

  parameter integer FTQ_ENTRIES = 32;
  parameter integer FTQ_IDX_W = 5;

  input clk;
  input rst_n;
  input gm_iag_adv_p0;
  input gm_iag_valid_p0;
  input [GM_VA_W-1:0] gm_iag_pc_p0;
  input gm_iag_rdr_valid;
  input [GM_RDR_W-1:0] gm_iag_rdr_kind;
  input gm_iag_rdr_cold;
  input [GM_EN_W-1:0] gm_cfg_enable;
  input [GM_FL_W-1:0] gm_cfg_flush;
  input gm_cfg_part_en;
  input [GM_OWNER_W-1:0] gm_cfg_owner;
  input [GM_VA_W-1:0] gm_ras_top_p0;
  output gm_dip_ret_valid_p0;
  output [GM_DINFO_W-1:0] gm_dip_ret_dinfo_p0;
  output gm_dip_two_valid_p0;
  output [GM_DINFO_W-1:0] gm_dip_two_dinfo_p0;
  output gm_dip_stall_p0;
  output [GM_DIP_META_W-1:0] gm_dip_meta_p0;
  output [GM_DIP_SNAP_W-1:0] gm_dip_snap_p0;
  input gm_iag_ahead_p0;
  input [GM_DIP_AHEAD_W-1:0] gm_iag_ahead_dip;
  input gm_iag_restore_p0;
  input [GM_DIP_SNAP_W-1:0] gm_iag_restore_dip;
  input [GM_VA_W-1:0] gm_iag_restart_pc;
  input gm_iag_ret_early;
  input [GM_VA_W-1:0] gm_iag_ret_early_pc;
  input gm_iag_rdr_early;
  input gm_ghm_trn_dip_valid;
  input [GM_TR_W-1:0] gm_ghm_trn_dip_rec;
  input gm_ghm_trn_urgent;
  output gm_dip_trn_ready;

  localparam integer IW = GM_DIP_TWO_IDX_W;
  localparam integer TW = GM_DIP_TWO_TAG_W;
  localparam integer T_W = GM_DIP_T_W;
  localparam integer ROWS = GM_DIP_TWO_ROWS;

  // two-ahead training states
  localparam [1:0] PEND_IDLE = 2'd0;
  localparam [1:0] PEND_READ = 2'd1;
  localparam [1:0] PEND_MERGE = 2'd2;
  localparam [1:0] PEND_WRITE = 2'd3;

  // control
  wire gm_dip_en;
  wire gm_dip_flush;
  wire gm_dip_cold;
  wire gm_dip_restore;
  wire gm_dip_adv;
  reg  gm_dip_cold_q;

  assign gm_dip_en = gm_cfg_enable[GM_EN_DIP];
  assign gm_dip_flush = gm_cfg_flush[GM_FL_DIP];
  // a flush also empties the stages, whose entries passed the row-valid check before it
  assign gm_dip_cold = (gm_iag_rdr_valid && gm_iag_rdr_cold && (gm_iag_rdr_kind != GM_RDR_REFETCH)) ||
      gm_dip_flush;
  assign gm_dip_adv = gm_iag_adv_p0 && gm_iag_valid_p0;

  // a restore right after a cold restart would bring back state read under the old mode
  assign gm_dip_restore = gm_iag_restore_p0 && !gm_dip_cold_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_dip_cold_q <= 1'b0;
    end else begin
      gm_dip_cold_q <= gm_dip_cold;
    end
  end

  // two-ahead index from the block in the register
  wire [IW-1:0] gm_dip_idx_p2;
  wire [TW-1:0] gm_dip_tag_p1;

  assign gm_dip_idx_p2 = gm_iag_pc_p0[1+:IW] ^ gm_iag_pc_p0[GM_DIP_TWO_IDX_HI_LSB+:IW] ^
      gm_iag_pc_p0[GM_DIP_TWO_IDX_TOP_LSB+:IW];

  // the whole intermediate block is compared, not just one of its bits
  assign gm_dip_tag_p1 = gm_iag_pc_p0[0+:TW] ^
      {{(TW - GM_VA_W + GM_DIP_TWO_TAG_HI_LSB) {1'b0}}, gm_iag_pc_p0[GM_VA_W-1:GM_DIP_TWO_TAG_HI_LSB]};

  // pipeline registers
  reg [IW-1:0] gm_dip_rd_idx_p1_q;
  reg gm_dip_rd_vld_p1_q;
  reg gm_dip_rd_ok_p1_q;
  reg gm_dip_cap_vld_p1_q;
  reg gm_dip_cap_hit_p1_q;
  reg [GM_DINFO_W-1:0] gm_dip_cap_dinfo_p1_q;
  reg gm_dip_out_hit_p0_q;
  reg gm_dip_out_look_p0_q;
  reg [IW-1:0] gm_dip_out_idx_p0_q;
  reg [GM_DINFO_W-1:0] gm_dip_out_dinfo_p0_q;
  reg [ROWS-1:0] gm_dip_rowv_q;

  // read stage kept for entry m, and the output stage of row m in the restart cycle
  wire [IW-1:0] gm_dip_ahead_idx;
  wire gm_dip_ahead_vld;
  wire gm_dip_out_hit_e;
  wire gm_dip_out_look_e;
  wire [IW-1:0] gm_dip_out_idx_e;
  wire [GM_DINFO_W-1:0] gm_dip_out_dinfo_e;

  assign gm_dip_ahead_idx = gm_iag_ahead_dip[0+:IW];
  assign gm_dip_ahead_vld = gm_iag_ahead_dip[IW];
  assign gm_dip_out_hit_e = gm_dip_restore ? gm_iag_restore_dip[GM_DIP_S_OUT_HIT_BIT] :
      gm_dip_out_hit_p0_q;
  assign gm_dip_out_look_e = gm_dip_restore ? gm_iag_restore_dip[GM_DIP_S_OUT_LOOK_BIT] :
      gm_dip_out_look_p0_q;
  assign gm_dip_out_idx_e = gm_dip_restore ? gm_iag_restore_dip[GM_DIP_S_OUT_IDX_LSB+:IW] :
      gm_dip_out_idx_p0_q;
  assign gm_dip_out_dinfo_e = gm_dip_restore ?
      gm_iag_restore_dip[GM_DIP_S_OUT_DINFO_LSB+:GM_DINFO_W] : gm_dip_out_dinfo_p0_q;

  // row out and tag compare with the block one ahead
  wire [GM_DIP_TWO_BITS-1:0] gm_dip_rdata;
  wire [T_W-1:0] gm_dip_e_p1;
  wire gm_dip_e_hit_p1;
  wire gm_dip_hit_p1;
  wire [GM_DINFO_W-1:0] gm_dip_dinfo_p1;

  assign gm_dip_e_p1 = gm_iag_pc_p0[GM_DIP_FLIGHT_BIT] ? gm_dip_rdata[T_W+:T_W] : gm_dip_rdata[0+:T_W];
  assign gm_dip_e_hit_p1 = gm_dip_e_p1[GM_DIP_T_VALID_BIT] && gm_dip_rowv_q[gm_dip_rd_idx_p1_q] &&
      (gm_dip_e_p1[GM_DIP_T_TAG_LSB+:TW] == gm_dip_tag_p1) &&
      (!gm_cfg_part_en || (gm_dip_e_p1[GM_DIP_T_OWNER_LSB+:GM_OWNER_W] == gm_cfg_owner));
  assign gm_dip_hit_p1 = gm_dip_rd_ok_p1_q ? gm_dip_e_hit_p1 : gm_dip_cap_hit_p1_q;
  assign gm_dip_dinfo_p1 = gm_dip_rd_ok_p1_q ? gm_dip_e_p1[GM_DIP_T_DINFO_LSB+:GM_DINFO_W] :
      gm_dip_cap_dinfo_p1_q;

  // port use: the prediction read, unless a training write takes the cycle
  wire gm_dip_pred_read;
  wire [IW-1:0] gm_dip_pred_idx;
  wire gm_dip_next_vld;
  wire gm_dip_wr_go;
  wire gm_dip_steal;
  wire gm_dip_rd_go;
  reg [1:0] gm_dip_pend_t_q;
  reg [IW-1:0] gm_dip_pend_idx_t_q;
  reg gm_dip_pend_col_t_q;
  reg [T_W-1:0] gm_dip_pend_e_t_q;
  reg [GM_DIP_TWO_BITS-1:0] gm_dip_pend_row_t_q;

  assign gm_dip_next_vld = gm_dip_en && !gm_dip_cold &&
      (gm_iag_ahead_p0 ? gm_dip_ahead_vld : (gm_dip_adv || gm_dip_rd_vld_p1_q));
  assign gm_dip_pred_idx = gm_iag_ahead_p0 ? gm_dip_ahead_idx :
      gm_dip_adv ? gm_dip_idx_p2 : gm_dip_rd_idx_p1_q;

  // A held stage keeps its result, so the read is made again only when it was lost. The row read
  // in the arbitration cycle returns while the register still holds the squashed block, unless
  // the corrected block entered it at that edge, so the repair cycle then reads it again for the
  // tag compare with the corrected block.
  wire gm_dip_reread;

  assign gm_dip_reread = gm_dip_restore && !gm_iag_rdr_early;
  assign gm_dip_pred_read = gm_dip_next_vld && (gm_iag_ahead_p0 || gm_dip_adv || gm_dip_reread ||
      (!gm_dip_rd_ok_p1_q && !gm_dip_cap_vld_p1_q));
  assign gm_dip_steal = gm_ghm_trn_urgent && !gm_dip_restore && !gm_iag_ahead_p0;
  assign gm_dip_rd_go = (gm_dip_pend_t_q == PEND_READ) && (!gm_dip_pred_read || gm_dip_steal);
  assign gm_dip_wr_go = (gm_dip_pend_t_q == PEND_WRITE) && (!gm_dip_pred_read || gm_dip_steal);

  gm_ram_sp #(
      .DEPTH(ROWS),
      .WIDTH(GM_DIP_TWO_BITS)
  ) u_two (
      .clk  (clk),
      .ce   (gm_dip_pred_read || gm_dip_rd_go || gm_dip_wr_go),
      .we   (gm_dip_wr_go),
      .addr ((gm_dip_rd_go || gm_dip_wr_go) ? gm_dip_pend_idx_t_q : gm_dip_pred_idx),
      .wdata(gm_dip_pend_row_t_q),
      .rdata(gm_dip_rdata)
  );

  // stage control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_dip_rd_idx_p1_q <= {IW{1'b0}};
      gm_dip_rd_vld_p1_q <= 1'b0;
      gm_dip_rd_ok_p1_q <= 1'b0;
      gm_dip_cap_vld_p1_q <= 1'b0;
      gm_dip_out_hit_p0_q <= 1'b0;
      gm_dip_out_look_p0_q <= 1'b0;
    end else begin
      gm_dip_rd_idx_p1_q <= gm_dip_pred_idx;
      gm_dip_rd_vld_p1_q <= gm_dip_next_vld;
      gm_dip_rd_ok_p1_q  <= gm_dip_pred_read && !gm_dip_rd_go && !gm_dip_wr_go;
      if (gm_dip_cold) begin
        gm_dip_cap_vld_p1_q  <= 1'b0;
        gm_dip_out_hit_p0_q  <= 1'b0;
        gm_dip_out_look_p0_q <= 1'b0;
      end else if (gm_dip_adv) begin
        gm_dip_cap_vld_p1_q  <= 1'b0;
        gm_dip_out_hit_p0_q  <= gm_dip_rd_vld_p1_q && gm_dip_en && gm_dip_hit_p1;
        gm_dip_out_look_p0_q <= gm_dip_rd_vld_p1_q && gm_dip_en;
      end else begin
        gm_dip_out_hit_p0_q  <= gm_dip_out_hit_e;
        gm_dip_out_look_p0_q <= gm_dip_out_look_e;
        if (gm_iag_ahead_p0 || gm_dip_reread) begin
          gm_dip_cap_vld_p1_q <= 1'b0;
        end else if (gm_dip_rd_ok_p1_q && gm_dip_rd_vld_p1_q) begin
          gm_dip_cap_vld_p1_q <= 1'b1;
        end
      end
    end
  end

  // stage data, qualified by the flops above
  always @(posedge clk) begin
    if (!gm_dip_adv && gm_dip_rd_ok_p1_q) begin
      gm_dip_cap_hit_p1_q   <= gm_dip_e_hit_p1;
      gm_dip_cap_dinfo_p1_q <= gm_dip_e_p1[GM_DIP_T_DINFO_LSB+:GM_DINFO_W];
    end
    if (gm_dip_adv) begin
      gm_dip_out_idx_p0_q   <= gm_dip_rd_idx_p1_q;
      gm_dip_out_dinfo_p0_q <= gm_dip_dinfo_p1;
    end else if (gm_dip_restore) begin
      gm_dip_out_idx_p0_q   <= gm_dip_out_idx_e;
      gm_dip_out_dinfo_p0_q <= gm_dip_out_dinfo_e;
    end
  end

  // outputs
  assign gm_dip_two_valid_p0 = gm_dip_out_hit_e && gm_dip_en;
  assign gm_dip_two_dinfo_p0 = gm_dip_out_dinfo_e;
  assign gm_dip_stall_p0 = gm_dip_rd_vld_p1_q && !gm_dip_rd_ok_p1_q && !gm_dip_cap_vld_p1_q;
  assign gm_dip_meta_p0 = {
    {(GM_DIP_META_W - GM_DIP_M_HIT_BIT - 1) {1'b0}},
    gm_dip_two_valid_p0,
    gm_dip_out_look_e && gm_dip_en,
    gm_dip_out_idx_e
  };
  assign gm_dip_snap_p0 = {
    gm_dip_rd_vld_p1_q,
    gm_dip_rd_idx_p1_q,
    gm_dip_out_idx_p0_q,
    gm_dip_out_look_p0_q,
    gm_dip_out_hit_p0_q,
    gm_dip_out_dinfo_p0_q
  };

  // training record
  wire [GM_VA_W-1:0] gm_dip_c_pc;
  wire [GM_DINFO_W-1:0] gm_dip_c_pdi;
  wire gm_dip_c_pdiv;
  wire [GM_DINFO_W-1:0] gm_dip_c_dinfo;
  wire [GM_DSRC_W-1:0] gm_dip_c_dsrc;
  wire [GM_OWNER_W-1:0] gm_dip_c_owner;
  wire [GM_REACH_W-1:0] gm_dip_c_reach;
  wire gm_dip_p_valid;
  wire [GM_VA_W-1:0] gm_dip_p_pc;
  wire [GM_EXIT_W-1:0] gm_dip_p_exit;
  wire [1:0] gm_dip_p_hit;
  wire [GM_DIP_META_W-1:0] gm_dip_c_meta;

  assign gm_dip_c_pc = gm_ghm_trn_dip_rec[GM_TR_PC_LSB+:GM_VA_W];
  assign gm_dip_c_pdi = gm_ghm_trn_dip_rec[GM_TR_PDI_LSB+:GM_DINFO_W];
  assign gm_dip_c_pdiv = gm_ghm_trn_dip_rec[GM_TR_PDIV_BIT];
  assign gm_dip_c_dinfo = gm_ghm_trn_dip_rec[GM_TR_DINFO_LSB+:GM_DINFO_W];
  assign gm_dip_c_dsrc = gm_ghm_trn_dip_rec[GM_TR_DSRC_LSB+:GM_DSRC_W];
  assign gm_dip_c_owner = gm_ghm_trn_dip_rec[GM_TR_OWNER_LSB+:GM_OWNER_W];
  assign gm_dip_c_reach = gm_ghm_trn_dip_rec[GM_TR_REACH_LSB+:GM_REACH_W];
  assign gm_dip_p_valid = gm_ghm_trn_dip_rec[GM_TR_PREVV_BIT];
  assign gm_dip_p_pc = gm_ghm_trn_dip_rec[GM_TR_PREV_PC_LSB+:GM_VA_W];
  assign gm_dip_p_exit = gm_ghm_trn_dip_rec[GM_TR_PREV_EXIT_LSB+:GM_EXIT_W];
  assign gm_dip_p_hit = gm_ghm_trn_dip_rec[GM_TR_PREV_HIT_LSB+:2];
  assign gm_dip_c_meta = gm_ghm_trn_dip_rec[GM_TR_DIPM_LSB+:GM_DIP_META_W];

  // a record waits while the two-ahead update of the previous one is in progress
  wire gm_dip_accept;
  wire gm_dip_two_want;
  wire gm_dip_two_same;
  wire [TW-1:0] gm_dip_p_tag;

  assign gm_dip_trn_ready = !gm_dip_en || (gm_dip_pend_t_q == PEND_IDLE);
  assign gm_dip_accept = gm_ghm_trn_dip_valid && gm_dip_trn_ready && gm_dip_en && !gm_dip_flush;
  assign gm_dip_two_same = gm_dip_c_meta[GM_DIP_M_HIT_BIT] && (gm_dip_c_dsrc == GM_DSRC_TWO) &&
      (gm_dip_c_dinfo == gm_dip_c_pdi);
  assign gm_dip_two_want = gm_dip_c_pdiv && (gm_dip_c_reach == GM_REACH_FALL) && gm_dip_p_valid &&
      (gm_dip_p_exit == GM_EXIT_FALL) && (gm_dip_p_hit == 2'b00) &&
      gm_dip_c_meta[GM_DIP_M_LOOK_BIT] && !gm_dip_two_same;
  assign gm_dip_p_tag = gm_dip_p_pc[0+:TW] ^
      {{(TW - GM_VA_W + GM_DIP_TWO_TAG_HI_LSB) {1'b0}}, gm_dip_p_pc[GM_VA_W-1:GM_DIP_TWO_TAG_HI_LSB]};

  // merge into the row read back, whose other entry is invalid if the row was never written
  wire [T_W-1:0] gm_dip_vmask;
  wire [GM_DIP_TWO_BITS-1:0] gm_dip_rowm;
  reg [GM_DIP_TWO_BITS-1:0] gm_dip_merged;

  assign gm_dip_vmask = {1'b1, {(T_W - 1) {1'b0}}};
  assign gm_dip_rowm = gm_dip_rowv_q[gm_dip_pend_idx_t_q] ? gm_dip_rdata :
      (gm_dip_rdata & ~{GM_DIP_TWO_COLS{gm_dip_vmask}});

  always @* begin
    gm_dip_merged = gm_dip_rowm;
    if (gm_dip_pend_col_t_q) begin
      gm_dip_merged[T_W+:T_W] = gm_dip_pend_e_t_q;
    end else begin
      gm_dip_merged[0+:T_W] = gm_dip_pend_e_t_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_dip_pend_t_q <= PEND_IDLE;
    end else if (gm_dip_flush || !gm_dip_en) begin
      gm_dip_pend_t_q <= PEND_IDLE;
    end else begin
      case (gm_dip_pend_t_q)
        PEND_IDLE: begin
          if (gm_dip_accept && gm_dip_two_want) begin
            gm_dip_pend_t_q <= PEND_READ;
          end
        end
        PEND_READ: begin
          if (gm_dip_rd_go) begin
            gm_dip_pend_t_q <= PEND_MERGE;
          end
        end
        PEND_MERGE: begin
          gm_dip_pend_t_q <= (gm_dip_merged == gm_dip_rowm) ? PEND_IDLE : PEND_WRITE;
        end
        default: begin
          if (gm_dip_wr_go) begin
            gm_dip_pend_t_q <= PEND_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (gm_dip_accept && gm_dip_two_want) begin
      gm_dip_pend_idx_t_q <= gm_dip_c_meta[GM_DIP_M_IDX_LSB+:IW];
      gm_dip_pend_col_t_q <= gm_dip_p_pc[GM_DIP_FLIGHT_BIT];
      gm_dip_pend_e_t_q   <= {1'b1, gm_dip_c_owner, gm_dip_p_tag, gm_dip_c_pdi};
    end
    if (gm_dip_pend_t_q == PEND_MERGE) begin
      gm_dip_pend_row_t_q <= gm_dip_merged;
    end
  end

  // row-valid flops
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_dip_rowv_q <= {ROWS{1'b0}};
    end else if (gm_dip_flush) begin
      gm_dip_rowv_q <= {ROWS{1'b0}};
    end else if (gm_dip_wr_go) begin
      gm_dip_rowv_q[gm_dip_pend_idx_t_q] <= 1'b1;
    end
  end

  // return-decode table
  gm_dip_ret u_ret (
      .clk                  (clk),
      .rst_n                (rst_n),
      .gm_dip_en            (gm_dip_en),
      .gm_dip_flush         (gm_dip_flush),
      .gm_dip_cold          (gm_dip_cold),
      .gm_dip_restore       (gm_dip_restore),
      .gm_dip_adv           (gm_dip_adv),
      .gm_cfg_part_en       (gm_cfg_part_en),
      .gm_cfg_owner         (gm_cfg_owner),
      .gm_iag_restart_pc    (gm_iag_restart_pc),
      .gm_iag_ret_early     (gm_iag_ret_early),
      .gm_iag_ret_early_pc  (gm_iag_ret_early_pc),
      .gm_iag_rdr_early     (gm_iag_rdr_early),
      .gm_ras_top_p0        (gm_ras_top_p0),
      .gm_dip_ret_valid_p0  (gm_dip_ret_valid_p0),
      .gm_dip_ret_dinfo_p0  (gm_dip_ret_dinfo_p0),
      .gm_dip_ret_wr_t      (gm_dip_accept && gm_dip_c_pdiv && (gm_dip_c_reach == GM_REACH_RET)),
      .gm_dip_ret_wr_pc_t   (gm_dip_c_pc),
      .gm_dip_ret_wr_owner_t(gm_dip_c_owner),
      .gm_dip_ret_wr_dinfo_t(gm_dip_c_pdi)
  );

endmodule
