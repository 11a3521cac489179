module gm_ijp (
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
    gm_ghm_path,
    gm_ijp_valid_p0,
    gm_ijp_target_p0,
    gm_ijp_stall_p0,
    gm_ijp_meta_p0,
    gm_ijp_snap_p0,
    gm_iag_ahead_p0,
    gm_iag_ahead_ijp,
    gm_iag_restore_p0,
    gm_iag_restore_ijp,
    gm_ghm_trn_ijp_valid,
    gm_ghm_trn_ijp_rec,
    gm_ghm_trn_urgent,
    gm_ijp_trn_ready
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
  input [GM_PATH_W-1:0] gm_ghm_path;
  output gm_ijp_valid_p0;
  output [GM_VA_W-1:0] gm_ijp_target_p0;
  output gm_ijp_stall_p0;
  output [GM_IJP_META_W-1:0] gm_ijp_meta_p0;
  output [GM_IJP_SNAP_W-1:0] gm_ijp_snap_p0;
  input gm_iag_ahead_p0;
  input [GM_IJP_AHEAD_W-1:0] gm_iag_ahead_ijp;
  input gm_iag_restore_p0;
  input [GM_IJP_SNAP_W-1:0] gm_iag_restore_ijp;
  input gm_ghm_trn_ijp_valid;
  input [GM_TR_W-1:0] gm_ghm_trn_ijp_rec;
  input gm_ghm_trn_urgent;
  output gm_ijp_trn_ready;

  localparam integer ROWS = 256;
  localparam integer RAM_W = GM_IJP_COLS * GM_IJP_ENT_W;
  localparam integer ROW_W = GM_IJP_ROW_W;
  localparam integer TAG_W = GM_IJP_TAG_W;
  localparam integer TGT_W = GM_IJP_TGT_W;
  localparam integer WAY_W = GM_IJP_WAY_W;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_READ = 2'd1;
  localparam [1:0] ST_CAPTURE = 2'd2;
  localparam [1:0] ST_WRITE = 2'd3;

  integer col;

  // configuration
  wire gm_ijp_en;
  wire gm_ijp_cold;
  wire gm_ijp_flush;

  assign gm_ijp_en = gm_cfg_enable[GM_EN_IJP];
  assign gm_ijp_cold = gm_iag_rdr_valid && gm_iag_rdr_cold && (gm_iag_rdr_kind == GM_RDR_SERIAL);
  assign gm_ijp_flush = gm_cfg_flush[GM_FL_IJP];

  // index and tag from B(k-3) and path history
  wire [GM_IJP_S2_W-1:0] gm_ijp_s2_next;

  assign gm_ijp_s2_next = {
    gm_iag_pc_p0[6:1] ^ gm_iag_pc_p0[24:19] ^ gm_ghm_path[15:10],
    gm_iag_pc_p0[8:1] ^ gm_iag_pc_p0[16:9] ^ gm_ghm_path[7:0] ^ gm_ghm_path[15:8]
  };

  // stage registers and valids {s0, s1, s2}
  reg [GM_IJP_S2_W-1:0] gm_ijp_s2_q;
  reg [GM_IJP_S1_W-1:0] gm_ijp_s1_q;
  reg [GM_IJP_S0_W-1:0] gm_ijp_s0_q;
  reg [2:0] gm_ijp_valid_q;
  reg gm_ijp_cold_q;
  wire [GM_IJP_S1_W-1:0] gm_ijp_s1_next;
  wire [GM_IJP_S0_W-1:0] gm_ijp_s0_next;
  wire [2:0] gm_ijp_restore_valid;
  wire gm_ijp_ahead_valid;
  wire [GM_IJP_S2_W-1:0] gm_ijp_ahead_s2;
  wire [2:0] gm_ijp_valid_e;
  wire [GM_IJP_S1_W-1:0] gm_ijp_s1_e;
  wire [GM_IJP_S0_W-1:0] gm_ijp_s0_e;

  // ignore a restore right after a cold restart, because it would bring back the old mode's targets
  assign gm_ijp_restore_valid = gm_ijp_cold_q ? 3'b000 : gm_iag_restore_ijp[GM_IJP_SNAP_V_LSB+:3];
  assign gm_ijp_ahead_valid = !gm_ijp_cold_q && gm_iag_ahead_ijp[GM_IJP_S2_W];
  assign gm_ijp_ahead_s2 = gm_iag_ahead_ijp[0+:GM_IJP_S2_W];

  // the read stage of the snapshot comes back through the per-entry copy instead
  wire gm_ijp_unused;

  assign gm_ijp_unused = ^{gm_ijp_restore_valid[0], gm_iag_restore_ijp[GM_IJP_SNAP_S2_LSB+:GM_IJP_S2_W]};
  assign gm_ijp_snap_p0 = {gm_ijp_valid_q, gm_ijp_s0_q, gm_ijp_s1_q, gm_ijp_s2_q};

  // the read stage of entry m is loaded in the arbitration cycle, and the later stages of row m
  // are used straight from the checkpoint output in the restart cycle
  assign gm_ijp_valid_e = gm_iag_restore_p0 ? {gm_ijp_restore_valid[2:1], gm_ijp_valid_q[0]} :
      gm_ijp_valid_q;
  assign gm_ijp_s1_e = gm_iag_restore_p0 ? gm_iag_restore_ijp[GM_IJP_SNAP_S1_LSB+:GM_IJP_S1_W] :
      gm_ijp_s1_q;
  assign gm_ijp_s0_e = gm_iag_restore_p0 ? gm_iag_restore_ijp[GM_IJP_SNAP_S0_LSB+:GM_IJP_S0_W] :
      gm_ijp_s0_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_ijp_valid_q <= 3'b000;
      gm_ijp_cold_q <= 1'b0;
      gm_ijp_s2_q <= {GM_IJP_S2_W{1'b0}};
      gm_ijp_s1_q <= {GM_IJP_S1_W{1'b0}};
      gm_ijp_s0_q <= {GM_IJP_S0_W{1'b0}};
    end else begin
      gm_ijp_cold_q <= gm_ijp_cold;
      if (gm_ijp_cold) begin
        gm_ijp_valid_q <= 3'b000;
      end else if (gm_iag_adv_p0) begin
        gm_ijp_valid_q <= {
          gm_ijp_valid_e[1:0], gm_iag_ahead_p0 ? gm_ijp_ahead_valid : gm_iag_valid_p0
        };
      end else begin
        gm_ijp_valid_q <= {
          gm_ijp_valid_e[2:1], gm_iag_ahead_p0 ? gm_ijp_ahead_valid : gm_ijp_valid_e[0]
        };
      end
      // A catch-up advance can meet the arbitration cycle of an older redirect, whose read stage
      // then wins. The later stages are loaded from the checkpoint in the next cycle anyway.
      if (gm_iag_adv_p0) begin
        gm_ijp_s2_q <= gm_iag_ahead_p0 ? gm_ijp_ahead_s2 : gm_ijp_s2_next;
        gm_ijp_s1_q <= gm_ijp_s1_next;
        gm_ijp_s0_q <= gm_ijp_s0_next;
      end else begin
        if (gm_iag_ahead_p0) begin
          gm_ijp_s2_q <= gm_ijp_ahead_s2;
        end
        if (gm_iag_restore_p0) begin
          gm_ijp_s1_q <= gm_ijp_s1_e;
          gm_ijp_s0_q <= gm_ijp_s0_e;
        end
      end
    end
  end

  // prediction port use
  wire gm_ijp_pred_read;
  wire [ROW_W-1:0] gm_ijp_pred_row;

  assign gm_ijp_pred_read = gm_ijp_en && (gm_iag_ahead_p0 ? gm_ijp_ahead_valid :
                                          (gm_iag_adv_p0 || gm_ijp_valid_q[0]));
  assign gm_ijp_pred_row = gm_iag_ahead_p0 ? gm_ijp_ahead_s2[ROW_W-1:0] :
                           gm_iag_adv_p0 ? gm_ijp_s2_next[ROW_W-1:0] : gm_ijp_s2_q[ROW_W-1:0];

  // training record
  localparam integer SLOTS_W = 2 * GM_SLOT_W;
  localparam integer KEEP_W = GM_IJP_META_W + TGT_W + 1 + GM_EXIT_W + SLOTS_W + 1 + GM_OWNER_W;

  reg gm_ijp_rec_valid_q;
  reg [KEEP_W-1:0] gm_ijp_rec_q;
  wire gm_ijp_dispatch;

  assign gm_ijp_trn_ready = rst_n && (!gm_ijp_rec_valid_q || gm_ijp_dispatch);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_ijp_rec_valid_q <= 1'b0;
      gm_ijp_rec_q <= {KEEP_W{1'b0}};
    end else if (gm_ijp_flush) begin
      gm_ijp_rec_valid_q <= 1'b0;
    end else if (gm_ijp_trn_ready) begin
      gm_ijp_rec_valid_q <= gm_ghm_trn_ijp_valid;
      if (gm_ghm_trn_ijp_valid) begin
        gm_ijp_rec_q <= {
          gm_ghm_trn_ijp_rec[GM_TR_IJPM_LSB+:GM_IJP_META_W],
          gm_ghm_trn_ijp_rec[GM_TR_NEXT_LSB+1+:TGT_W],
          gm_ghm_trn_ijp_rec[GM_TR_MISP_BIT],
          gm_ghm_trn_ijp_rec[GM_TR_REXIT_LSB+:GM_EXIT_W],
          gm_ghm_trn_ijp_rec[GM_TR_PDI_LSB+:SLOTS_W],
          gm_ghm_trn_ijp_rec[GM_TR_PDIV_BIT],
          gm_ghm_trn_ijp_rec[GM_TR_OWNER_LSB+:GM_OWNER_W]
        };
      end
    end
  end

  wire [GM_OWNER_W-1:0] gm_ijp_owner_t;
  wire gm_ijp_pdiv_t;
  wire [SLOTS_W-1:0] gm_ijp_pdi_t;
  wire [GM_EXIT_W-1:0] gm_ijp_exit_t;
  wire gm_ijp_misp_t;
  wire [TGT_W-1:0] gm_ijp_next_t;
  wire [GM_IJP_META_W-1:0] gm_ijp_meta_t;
  wire [GM_SLOT_W-1:0] gm_ijp_slot_t;
  wire [GM_TYPE_W-1:0] gm_ijp_type_t;
  wire gm_ijp_indirect_t;
  wire gm_ijp_settled_t;
  wire gm_ijp_need_t;

  assign gm_ijp_owner_t = gm_ijp_rec_q[0+:GM_OWNER_W];
  assign gm_ijp_pdiv_t = gm_ijp_rec_q[GM_OWNER_W];
  assign gm_ijp_pdi_t = gm_ijp_rec_q[GM_OWNER_W+1+:SLOTS_W];
  assign gm_ijp_exit_t = gm_ijp_rec_q[GM_OWNER_W+1+SLOTS_W+:GM_EXIT_W];
  assign gm_ijp_misp_t = gm_ijp_rec_q[GM_OWNER_W+1+SLOTS_W+GM_EXIT_W];
  assign gm_ijp_next_t = gm_ijp_rec_q[GM_OWNER_W+2+SLOTS_W+GM_EXIT_W+:TGT_W];
  assign gm_ijp_meta_t = gm_ijp_rec_q[GM_OWNER_W+2+SLOTS_W+GM_EXIT_W+TGT_W+:GM_IJP_META_W];
  assign gm_ijp_slot_t = (gm_ijp_exit_t == GM_EXIT_SLOT0) ? gm_ijp_pdi_t[GM_DI_SLOT0_LSB+:GM_SLOT_W] :
                         gm_ijp_pdi_t[GM_DI_SLOT1_LSB+:GM_SLOT_W];
  assign gm_ijp_type_t = gm_ijp_slot_t[GM_SLOT_TYPE_LSB+:GM_TYPE_W];
  assign gm_ijp_indirect_t = gm_ijp_meta_t[GM_IJP_META_VALID_BIT] && gm_ijp_pdiv_t &&
      (gm_ijp_exit_t == GM_EXIT_SLOT0 || gm_ijp_exit_t == GM_EXIT_SLOT1) &&
      gm_ijp_slot_t[GM_SLOT_VALID_BIT] &&
      (gm_ijp_type_t == GM_TYPE_IJMP || gm_ijp_type_t == GM_TYPE_ICALL);

  // a confident hit that was not mispredicted changes nothing
  assign gm_ijp_settled_t = gm_ijp_meta_t[GM_IJP_META_HIT_BIT] && !gm_ijp_misp_t &&
      (gm_ijp_meta_t[GM_IJP_META_CONF_LSB+:2] == 2'd3);
  assign gm_ijp_need_t = gm_ijp_en && gm_ijp_indirect_t && !gm_ijp_settled_t;

  // training engine
  reg [1:0] gm_ijp_state_q;
  reg [1:0] gm_ijp_state_next;
  reg [ROW_W-1:0] gm_ijp_op_row_q;
  reg [1:0] gm_ijp_op_col_q;
  reg [TAG_W-1:0] gm_ijp_op_tag_q;
  reg [TGT_W-1:0] gm_ijp_op_tgt_q;
  reg [GM_OWNER_W-1:0] gm_ijp_op_owner_q;
  reg [RAM_W-1:0] gm_ijp_buf_q;
  reg [ROW_W-1:0] gm_ijp_buf_row_q;
  reg gm_ijp_buf_valid_q;
  reg [ROWS-1:0] gm_ijp_row_valid_q;
  reg [GM_OWNER_W-1:0] gm_ijp_row_owner_q[0:ROWS-1];
  reg gm_ijp_steal_q;
  reg gm_ijp_miss_q;
  reg [RAM_W-1:0] gm_ijp_merged;
  wire [RAM_W-1:0] gm_ijp_rdata;
  wire [ROW_W-1:0] gm_ijp_new_row;
  wire gm_ijp_new_reset;
  wire gm_ijp_op_valid;
  wire gm_ijp_trn_port;
  wire gm_ijp_writing;
  wire gm_ijp_grant;
  wire gm_ijp_trn_go;
  wire gm_ijp_wait;
  wire gm_ijp_wait_expired;

  // An operation past its wait limit does not steal in the four cycles after a repair, where the
  // corrected block's successors are selected.
  reg [2:0] gm_ijp_quiet_q;
  wire gm_ijp_quiet;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_ijp_quiet_q <= 3'd0;
    end else if (gm_iag_rdr_valid) begin
      gm_ijp_quiet_q <= 3'd4;
    end else if (gm_ijp_quiet_q != 3'd0) begin
      gm_ijp_quiet_q <= gm_ijp_quiet_q - 1'b1;
    end
  end

  assign gm_ijp_quiet = gm_iag_rdr_valid || (gm_ijp_quiet_q != 3'd0);

  assign gm_ijp_new_row = gm_ijp_meta_t[GM_IJP_META_ROW_LSB+:ROW_W];
  assign gm_ijp_new_reset = !gm_ijp_row_valid_q[gm_ijp_new_row] ||
      (gm_cfg_part_en && gm_ijp_row_owner_q[gm_ijp_new_row] != gm_ijp_owner_t);
  assign gm_ijp_dispatch = gm_ijp_rec_valid_q && !gm_ijp_flush &&
                           (!gm_ijp_need_t || gm_ijp_state_q == ST_IDLE);
  assign gm_ijp_op_valid = gm_ijp_dispatch && gm_ijp_need_t;
  assign gm_ijp_writing = (gm_ijp_state_q == ST_CAPTURE) || (gm_ijp_state_q == ST_WRITE);
  assign gm_ijp_trn_port = (gm_ijp_state_q == ST_READ) || gm_ijp_writing;
  assign gm_ijp_grant = !gm_ijp_pred_read ||
      (gm_ijp_steal_q && !gm_iag_restore_p0 && !gm_iag_ahead_p0);
  assign gm_ijp_trn_go = gm_ijp_trn_port && gm_ijp_grant && !gm_ijp_flush;

  always @(*) begin
    gm_ijp_state_next = gm_ijp_state_q;
    case (gm_ijp_state_q)
      ST_IDLE: begin
        if (gm_ijp_op_valid) begin
          if (gm_ijp_new_reset || (gm_ijp_buf_valid_q && gm_ijp_buf_row_q == gm_ijp_new_row)) begin
            gm_ijp_state_next = ST_WRITE;
          end else begin
            gm_ijp_state_next = ST_READ;
          end
        end
      end
      ST_READ: if (gm_ijp_grant) gm_ijp_state_next = ST_CAPTURE;
      ST_CAPTURE: gm_ijp_state_next = gm_ijp_grant ? ST_IDLE : ST_WRITE;
      default: if (gm_ijp_grant) gm_ijp_state_next = ST_IDLE;
    endcase
    if (gm_ijp_flush) begin
      gm_ijp_state_next = ST_IDLE;
    end
  end

  assign gm_ijp_wait = gm_ijp_trn_port && !gm_ijp_grant && !gm_ijp_flush;
  assign gm_ijp_stall_p0 = gm_ijp_steal_q || gm_ijp_miss_q;

  // The held record is no longer in the training queue, so its age never makes the queue urgent,
  // and a hot row read every cycle would keep it waiting. It steals after its own wait limit.
  gm_wait_timer #(
      .LIMIT(GM_IJP_WAIT_LIMIT)
  ) u_wait_timer (
      .clk            (clk),
      .rst_n          (rst_n),
      .gm_wait        (gm_ijp_wait),
      .gm_wait_expired(gm_ijp_wait_expired)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_ijp_state_q <= ST_IDLE;
      gm_ijp_op_row_q <= {ROW_W{1'b0}};
      gm_ijp_op_col_q <= 2'd0;
      gm_ijp_op_tag_q <= {TAG_W{1'b0}};
      gm_ijp_op_tgt_q <= {TGT_W{1'b0}};
      gm_ijp_op_owner_q <= {GM_OWNER_W{1'b0}};
      gm_ijp_buf_row_q <= {ROW_W{1'b0}};
      gm_ijp_buf_valid_q <= 1'b0;
      gm_ijp_row_valid_q <= {ROWS{1'b0}};
      gm_ijp_steal_q <= 1'b0;
      gm_ijp_miss_q <= 1'b0;
    end else begin
      gm_ijp_state_q <= gm_ijp_state_next;
      gm_ijp_steal_q <= gm_ijp_wait && !gm_iag_ahead_p0 &&
          (gm_ghm_trn_urgent || (gm_ijp_wait_expired && !gm_ijp_quiet));
      gm_ijp_miss_q <= gm_ijp_trn_go && gm_ijp_pred_read;
      if (gm_ijp_flush) begin
        gm_ijp_buf_valid_q <= 1'b0;
        gm_ijp_row_valid_q <= {ROWS{1'b0}};
      end else begin
        if (gm_ijp_op_valid) begin
          gm_ijp_op_row_q   <= gm_ijp_new_row;
          gm_ijp_op_col_q   <= gm_ijp_meta_t[GM_IJP_META_COL_LSB+:2];
          gm_ijp_op_tag_q   <= gm_ijp_meta_t[GM_IJP_META_TAG_LSB+:TAG_W];
          gm_ijp_op_tgt_q   <= gm_ijp_next_t;
          gm_ijp_op_owner_q <= gm_ijp_owner_t;
          if (gm_ijp_new_reset) begin
            gm_ijp_buf_row_q   <= gm_ijp_new_row;
            gm_ijp_buf_valid_q <= 1'b1;
          end
        end
        if (gm_ijp_state_q == ST_CAPTURE) begin
          gm_ijp_buf_row_q   <= gm_ijp_op_row_q;
          gm_ijp_buf_valid_q <= 1'b1;
        end
        if (gm_ijp_writing && gm_ijp_grant) begin
          gm_ijp_row_valid_q[gm_ijp_op_row_q] <= 1'b1;
        end
      end
    end
  end

  // row owner and row buffer hold data only
  always @(posedge clk) begin
    if (gm_ijp_trn_go && gm_ijp_writing) begin
      gm_ijp_row_owner_q[gm_ijp_op_row_q] <= gm_ijp_op_owner_q;
    end
    if (gm_ijp_op_valid && gm_ijp_new_reset) begin
      gm_ijp_buf_q <= {RAM_W{1'b0}};
    end else if (gm_ijp_writing && gm_ijp_grant) begin
      gm_ijp_buf_q <= gm_ijp_merged;
    end else if (gm_ijp_state_q == ST_CAPTURE) begin
      gm_ijp_buf_q <= gm_ijp_rdata;
    end
  end

  // merge straight from the macro in the cycle its data returns, to save a cycle per update
  wire [RAM_W-1:0] gm_ijp_base;
  reg [GM_IJP_ENT_W-1:0] gm_ijp_ent;
  reg [1:0] gm_ijp_conf;
  reg gm_ijp_mine;

  assign gm_ijp_base = (gm_ijp_state_q == ST_CAPTURE) ? gm_ijp_rdata : gm_ijp_buf_q;

  // confirm, weaken, or replace a weak entry
  always @(*) begin
    gm_ijp_merged = gm_ijp_base;
    for (col = 0; col < GM_IJP_COLS; col = col + 1) begin
      gm_ijp_ent  = gm_ijp_base[col*GM_IJP_ENT_W+:GM_IJP_ENT_W];
      gm_ijp_conf = gm_ijp_ent[GM_IJP_ENT_CONF_LSB+:2];
      gm_ijp_mine = gm_ijp_ent[GM_IJP_ENT_VALID_BIT];
      if (col[1:0] == gm_ijp_op_col_q) begin
        if (gm_ijp_mine && gm_ijp_ent[GM_IJP_ENT_TAG_LSB+:TAG_W] == gm_ijp_op_tag_q &&
            gm_ijp_ent[GM_IJP_ENT_TGT_LSB+:TGT_W] == gm_ijp_op_tgt_q) begin
          if (gm_ijp_conf != 2'd3) gm_ijp_ent[GM_IJP_ENT_CONF_LSB+:2] = gm_ijp_conf + 2'd1;
        end else if (gm_ijp_mine && gm_ijp_conf != 2'd0) begin
          gm_ijp_ent[GM_IJP_ENT_CONF_LSB+:2] = gm_ijp_conf - 2'd1;
        end else begin
          gm_ijp_ent[GM_IJP_ENT_TGT_LSB+:TGT_W] = gm_ijp_op_tgt_q;
          gm_ijp_ent[GM_IJP_ENT_TAG_LSB+:TAG_W] = gm_ijp_op_tag_q;
          gm_ijp_ent[GM_IJP_ENT_CONF_LSB+:2] = 2'd1;
          gm_ijp_ent[GM_IJP_ENT_VALID_BIT] = 1'b1;
        end
        gm_ijp_merged[col*GM_IJP_ENT_W+:GM_IJP_ENT_W] = gm_ijp_ent;
      end
    end
  end

  gm_ram_sp #(
      .DEPTH(ROWS),
      .WIDTH(RAM_W)
  ) u_ram (
      .clk  (clk),
      .ce   (gm_ijp_trn_go || gm_ijp_pred_read),
      .we   (gm_ijp_trn_go && gm_ijp_writing),
      .addr (gm_ijp_trn_go ? gm_ijp_op_row_q : gm_ijp_pred_row),
      .wdata(gm_ijp_merged),
      .rdata(gm_ijp_rdata)
  );

  // k-2: column half by B(k-2), tag compare
  wire [ROW_W-1:0] gm_ijp_row_p2;
  wire [TAG_W-1:0] gm_ijp_tag_p2;
  wire gm_ijp_half_p2;
  wire gm_ijp_rv_p2;
  wire gm_ijp_row_ok_p2;
  reg [2*WAY_W-1:0] gm_ijp_ways_p2;
  reg [GM_IJP_ENT_W-1:0] gm_ijp_ent_p2;
  integer way;

  assign gm_ijp_row_p2 = gm_ijp_s2_q[0+:ROW_W];
  assign gm_ijp_tag_p2 = gm_ijp_s2_q[ROW_W+:TAG_W];
  assign gm_ijp_half_p2 = gm_iag_pc_p0[GM_IJP_FLY2];
  assign gm_ijp_rv_p2 = gm_ijp_row_valid_q[gm_ijp_row_p2];
  assign gm_ijp_row_ok_p2 = gm_ijp_en && gm_ijp_rv_p2 &&
      (!gm_cfg_part_en || gm_ijp_row_owner_q[gm_ijp_row_p2] == gm_cfg_owner);

  always @(*) begin
    for (way = 0; way < 2; way = way + 1) begin
      gm_ijp_ent_p2 = gm_ijp_rdata[(gm_ijp_half_p2*2+way)*GM_IJP_ENT_W+:GM_IJP_ENT_W];
      gm_ijp_ways_p2[way*WAY_W+:WAY_W] = {
        gm_ijp_ent_p2[GM_IJP_ENT_TGT_LSB+:TGT_W],
        gm_ijp_ent_p2[GM_IJP_ENT_CONF_LSB+:2],
        gm_ijp_row_ok_p2 && gm_ijp_ent_p2[GM_IJP_ENT_VALID_BIT] &&
            (gm_ijp_ent_p2[GM_IJP_ENT_TAG_LSB+:TAG_W] == gm_ijp_tag_p2)
      };
    end
  end

  assign gm_ijp_s1_next = {gm_ijp_ways_p2, gm_ijp_half_p2, gm_ijp_s2_q};

  // k-1: column by B(k-1)
  wire gm_ijp_b1_p1;
  wire [WAY_W-1:0] gm_ijp_way_p1;

  assign gm_ijp_b1_p1 = gm_iag_pc_p0[GM_IJP_FLY1];
  assign gm_ijp_way_p1 = gm_ijp_b1_p1 ? gm_ijp_s1_e[GM_IJP_S2_W+1+WAY_W+:WAY_W] :
                         gm_ijp_s1_e[GM_IJP_S2_W+1+:WAY_W];
  assign gm_ijp_s0_next = {
    gm_ijp_way_p1, gm_ijp_s1_e[GM_IJP_S2_W], gm_ijp_b1_p1, gm_ijp_s1_e[0+:GM_IJP_S2_W]
  };

  // cycle k
  wire gm_ijp_hit_p0;
  wire [1:0] gm_ijp_conf_p0;

  assign gm_ijp_hit_p0 = gm_ijp_valid_e[2] && gm_ijp_s0_e[GM_IJP_S2_W+2];
  assign gm_ijp_conf_p0 = gm_ijp_s0_e[GM_IJP_S2_W+3+:2];
  assign gm_ijp_valid_p0 = gm_ijp_hit_p0;
  assign gm_ijp_target_p0 = {gm_ijp_s0_e[GM_IJP_S2_W+5+:TGT_W], 1'b0};
  assign gm_ijp_meta_p0 = gm_ijp_valid_e[2] ? {
    gm_ijp_s0_e[ROW_W+:TAG_W],
    gm_ijp_s0_e[GM_IJP_S2_W+1],
    gm_ijp_s0_e[GM_IJP_S2_W],
    gm_ijp_s0_e[0+:ROW_W],
    gm_ijp_conf_p0,
    gm_ijp_hit_p0,
    1'b1
  } : {GM_IJP_META_W{1'b0}};

endmodule
