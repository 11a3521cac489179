module gm_ras (
    clk,
    rst_n,
    gm_iag_adv_p0,
    gm_iag_valid_p0,
    gm_iag_entry_p0,
    gm_iag_pc_p0,
    gm_iag_ftq_idx_p0,
    gm_iag_rdr_valid,
    gm_iag_rdr_kind,
    gm_iag_rdr_ftq_idx,
    gm_iag_rdr_slot,
    gm_iag_rdr_offset,
    gm_iag_rdr_cold,
    gm_iag_ras_op_p0,
    gm_iag_ras_push_pc_p0,
    gm_iag_rdr_ras_op,
    gm_iag_rdr_ras_push_pc,
    gm_iag_ras_early,
    gm_iag_ras_early_idx,
    gm_iag_ras_early_op,
    gm_iag_ras_early_push_pc,
    gm_cfg_enable,
    gm_cfg_flush,
    gm_ras_valid_p0,
    gm_ras_top_p0,
    gm_ras_rdr_valid
);

  `include "gm_defs.vh"

  parameter integer FTQ_ENTRIES = 32;
  parameter integer FTQ_IDX_W = 5;
  parameter integer RAS_ENTRIES = 32;

  localparam integer RAS_IDX_W = $clog2(RAS_ENTRIES);
  localparam integer RAS_CNT_W = $clog2(RAS_ENTRIES + 1);
  localparam integer RAS_CKPT_W = 2 * GM_VA_W + RAS_CNT_W + RAS_IDX_W;
  localparam integer RAS_OBS_W = 7;

  input clk;
  input rst_n;
  input gm_iag_adv_p0;
  input gm_iag_valid_p0;
  input gm_iag_entry_p0;
  input [GM_VA_W-1:0] gm_iag_pc_p0;
  input [FTQ_IDX_W-1:0] gm_iag_ftq_idx_p0;
  input gm_iag_rdr_valid;
  input [GM_RDR_W-1:0] gm_iag_rdr_kind;
  input [FTQ_IDX_W-1:0] gm_iag_rdr_ftq_idx;
  input gm_iag_rdr_slot;
  input [GM_HW_OFF_W-1:0] gm_iag_rdr_offset;
  input gm_iag_rdr_cold;
  input [GM_RAS_OP_W-1:0] gm_iag_ras_op_p0;
  input [GM_VA_W-1:0] gm_iag_ras_push_pc_p0;
  input [GM_RAS_OP_W-1:0] gm_iag_rdr_ras_op;
  input [GM_VA_W-1:0] gm_iag_rdr_ras_push_pc;
  input gm_iag_ras_early;
  input [FTQ_IDX_W-1:0] gm_iag_ras_early_idx;
  input [GM_RAS_OP_W-1:0] gm_iag_ras_early_op;
  input [GM_VA_W-1:0] gm_iag_ras_early_push_pc;
  input [GM_EN_W-1:0] gm_cfg_enable;
  input [GM_FL_W-1:0] gm_cfg_flush;
  output gm_ras_valid_p0;
  output [GM_VA_W-1:0] gm_ras_top_p0;
  output gm_ras_rdr_valid;

  // speculative state
  reg [RAS_IDX_W-1:0] gm_ras_ptr_q;
  reg [RAS_CNT_W-1:0] gm_ras_count_q;
  reg [GM_VA_W-1:0] gm_ras_top_q;
  reg gm_ras_filled_q;
  reg gm_ras_valid_q;

  wire [RAS_ENTRIES*GM_VA_W-1:0] gm_ras_stack;
  wire [FTQ_ENTRIES*RAS_CKPT_W-1:0] gm_ras_ckpt;

  wire gm_ras_enable;
  wire gm_ras_flush;
  wire gm_ras_restore;
  wire gm_ras_live;
  wire [RAS_CKPT_W-1:0] gm_ras_ckpt_rd;
  wire [RAS_CNT_W-1:0] gm_ras_rdr_count;
  wire [RAS_IDX_W-1:0] gm_ras_base_ptr;
  wire [RAS_CNT_W-1:0] gm_ras_base_count;
  wire [GM_VA_W-1:0] gm_ras_base_top;
  wire [RAS_IDX_W-1:0] gm_ras_base_top_idx;
  wire [RAS_IDX_W-1:0] gm_ras_base_below_idx;
  wire [GM_VA_W-1:0] gm_ras_base_below;
  wire [RAS_IDX_W-1:0] gm_ras_live_below_idx;
  wire [GM_VA_W-1:0] gm_ras_live_below;
  wire [GM_RAS_OP_W-1:0] gm_ras_op;
  wire [GM_VA_W-1:0] gm_ras_push_pc;

  reg [RAS_IDX_W-1:0] gm_ras_ptr_d;
  reg [RAS_CNT_W-1:0] gm_ras_count_d;
  reg [GM_VA_W-1:0] gm_ras_top_d;
  wire gm_ras_filled_d;
  reg gm_ras_op_we;

  wire [RAS_OBS_W-1:0] gm_ras_obs_ptr;
  wire [GM_VA_W-1:0] gm_ras_obs_top;
  reg [RAS_OBS_W-1:0] gm_ras_obs_fix_ptr;
  reg [GM_VA_W-1:0] gm_ras_obs_fix_top;
  wire gm_ras_unused;

  assign gm_ras_enable = gm_cfg_enable[GM_EN_RAS];
  assign gm_ras_flush  = gm_cfg_flush[GM_FL_RAS];
  // A restart whose corrected block enters final selection in the arbitration cycle restores the
  // stack in that cycle, so the block's successor sees the corrected top. The repair cycle then
  // leaves the stack alone.
  reg gm_ras_early_q;
  wire gm_ras_late;
  wire [FTQ_IDX_W-1:0] gm_ras_rd_idx;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_ras_early_q <= 1'b0;
    end else begin
      gm_ras_early_q <= gm_iag_ras_early;
    end
  end

  assign gm_ras_late = gm_iag_rdr_valid && (gm_iag_rdr_kind != GM_RDR_REFETCH) && !gm_ras_early_q;
  assign gm_ras_restore = gm_ras_late || gm_iag_ras_early;
  assign gm_ras_rd_idx = gm_iag_ras_early ? gm_iag_ras_early_idx : gm_iag_rdr_ftq_idx;

  // restore source
  // A block still in the final-selection register has saved no checkpoint yet, and the live state is
  // exactly its state before its own operation. That state is saved as its checkpoint in the same
  // cycle, because a later redirect may name the block again. A fault block is such a block too.
  assign gm_ras_live = !gm_iag_ras_early && gm_iag_entry_p0 &&
      (gm_iag_ftq_idx_p0 == gm_iag_rdr_ftq_idx);
  assign gm_ras_ckpt_rd = gm_ras_ckpt[gm_ras_rd_idx*RAS_CKPT_W+:RAS_CKPT_W];

  // the repeated selection of the repair cycle reads entry m's count on a port of its own, which
  // keeps the arbitration cycle's index off the repair path
  wire [RAS_CNT_W-1:0] gm_ras_m_count;

  assign gm_ras_m_count = (gm_iag_entry_p0 && (gm_iag_ftq_idx_p0 == gm_iag_rdr_ftq_idx)) ?
      gm_ras_count_q : gm_ras_ckpt[gm_iag_rdr_ftq_idx*RAS_CKPT_W+RAS_IDX_W+:RAS_CNT_W];
  assign gm_ras_rdr_count = gm_ras_live ? gm_ras_count_q : gm_ras_ckpt_rd[RAS_IDX_W+:RAS_CNT_W];

  assign gm_ras_base_ptr = (gm_ras_restore && !gm_ras_live) ?
      gm_ras_ckpt_rd[RAS_IDX_W-1:0] : gm_ras_ptr_q;
  assign gm_ras_base_count = gm_ras_restore ? gm_ras_rdr_count : gm_ras_count_q;
  assign gm_ras_base_top = (gm_ras_restore && !gm_ras_live) ?
      gm_ras_ckpt_rd[RAS_IDX_W+RAS_CNT_W+:GM_VA_W] : gm_ras_top_q;

  // The entry below the top is saved too, because a wrong path can pop the top and push over
  // it, and a corrected return pops back onto it.
  assign gm_ras_live_below_idx = gm_ras_ptr_q - {{(RAS_IDX_W - 2) {1'b0}}, 2'd2};
  assign gm_ras_live_below = gm_ras_stack[gm_ras_live_below_idx*GM_VA_W+:GM_VA_W];

  assign gm_ras_base_top_idx = gm_ras_base_ptr - 1'b1;
  assign gm_ras_base_below_idx = gm_ras_base_ptr - {{(RAS_IDX_W - 2) {1'b0}}, 2'd2};
  assign gm_ras_base_below = (gm_ras_restore && !gm_ras_live) ?
      gm_ras_ckpt_rd[RAS_IDX_W+RAS_CNT_W+GM_VA_W+:GM_VA_W] :
      gm_ras_stack[gm_ras_base_below_idx*GM_VA_W+:GM_VA_W];

  // operation of this edge
  assign gm_ras_op = !gm_ras_enable ? GM_RAS_NONE :
      gm_iag_ras_early ? gm_iag_ras_early_op : gm_ras_restore ? gm_iag_rdr_ras_op :
      gm_iag_adv_p0 ? gm_iag_ras_op_p0 : GM_RAS_NONE;
  assign gm_ras_push_pc = gm_iag_ras_early ? gm_iag_ras_early_push_pc :
      gm_ras_restore ? gm_iag_rdr_ras_push_pc : gm_iag_ras_push_pc_p0;

  always @(*) begin
    gm_ras_ptr_d   = gm_ras_base_ptr;
    gm_ras_count_d = gm_ras_base_count;
    gm_ras_top_d   = gm_ras_base_top;
    gm_ras_op_we   = 1'b0;
    case (gm_ras_op)
      GM_RAS_PUSH: begin
        gm_ras_ptr_d = gm_ras_base_ptr + 1'b1;
        if (gm_ras_base_count != RAS_ENTRIES[RAS_CNT_W-1:0]) begin
          gm_ras_count_d = gm_ras_base_count + 1'b1;
        end
        gm_ras_top_d = gm_ras_push_pc;
        gm_ras_op_we = 1'b1;
      end
      GM_RAS_POP: begin
        gm_ras_ptr_d = gm_ras_base_ptr - 1'b1;
        if (gm_ras_base_count != {RAS_CNT_W{1'b0}}) begin
          gm_ras_count_d = gm_ras_base_count - 1'b1;
        end
        gm_ras_top_d = gm_ras_base_below;
      end
      default: begin
      end
    endcase
  end

  // filled flag
  // The flag is not checkpointed, and only reset or a flush clears it. Once the count has reached
  // RAS_ENTRIES on any path every slot holds an address, so a return at count zero still has one.
  assign gm_ras_filled_d = gm_ras_filled_q || (gm_ras_count_d == RAS_ENTRIES[RAS_CNT_W-1:0]);

  // pointer, count, top
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_ras_ptr_q    <= {RAS_IDX_W{1'b0}};
      gm_ras_count_q  <= {RAS_CNT_W{1'b0}};
      gm_ras_top_q    <= {GM_VA_W{1'b0}};
      gm_ras_filled_q <= 1'b0;
      gm_ras_valid_q  <= 1'b0;
    end else if (gm_ras_flush) begin
      gm_ras_ptr_q    <= {RAS_IDX_W{1'b0}};
      gm_ras_count_q  <= {RAS_CNT_W{1'b0}};
      gm_ras_top_q    <= {GM_VA_W{1'b0}};
      gm_ras_filled_q <= 1'b0;
      gm_ras_valid_q  <= 1'b0;
    end else begin
      gm_ras_ptr_q    <= gm_ras_ptr_d;
      gm_ras_count_q  <= gm_ras_count_d;
      gm_ras_top_q    <= gm_ras_top_d;
      gm_ras_filled_q <= gm_ras_filled_d;
      gm_ras_valid_q  <= gm_ras_filled_d || (gm_ras_count_d != {RAS_CNT_W{1'b0}});
    end
  end

  // stack entries
  // A restore rewrites the restored top slot and the one below it, which repairs slots
  // overwritten on the wrong path. A flush clears every slot, because a filled stack predicts
  // from slots that no push has written since, and an old owner's addresses must not reach them.
  genvar gi;
  generate
    for (gi = 0; gi < RAS_ENTRIES; gi = gi + 1) begin : g_stack
      reg [GM_VA_W-1:0] value_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          value_q <= {GM_VA_W{1'b0}};
        end else if (gm_ras_flush) begin
          value_q <= {GM_VA_W{1'b0}};
        end else if (gm_ras_op_we && (gm_ras_base_ptr == gi)) begin
          value_q <= gm_ras_push_pc;
        end else if (gm_ras_restore && (gm_ras_base_top_idx == gi)) begin
          value_q <= gm_ras_base_top;
        end else if (gm_ras_restore && (gm_ras_base_below_idx == gi)) begin
          value_q <= gm_ras_base_below;
        end
      end

      assign gm_ras_stack[gi*GM_VA_W+:GM_VA_W] = value_q;
    end
  endgenerate

  // checkpoints per fetch target queue entry
  generate
    for (gi = 0; gi < FTQ_ENTRIES; gi = gi + 1) begin : g_ckpt
      reg [RAS_CKPT_W-1:0] state_q;

      always @(posedge clk) begin
        if ((gm_iag_adv_p0 || (gm_ras_restore && gm_ras_live)) && (gm_iag_ftq_idx_p0 == gi)) begin
          state_q <= {gm_ras_live_below, gm_ras_top_q, gm_ras_count_q, gm_ras_ptr_q};
        end
      end

      assign gm_ras_ckpt[gi*RAS_CKPT_W+:RAS_CKPT_W] = state_q;
    end
  endgenerate

  assign gm_ras_top_p0 = gm_ras_top_q;
  assign gm_ras_valid_p0 = gm_ras_valid_q && gm_ras_enable;

  // The repeated selection of a redirect predicts a return from the state before B(m), so it
  // takes the validity of the restored count here rather than that of the live top.
  assign gm_ras_rdr_valid = gm_ras_enable &&
      (gm_ras_filled_q || (gm_ras_m_count != {RAS_CNT_W{1'b0}}));

  // debug observation
  assign gm_ras_obs_ptr = {{(RAS_OBS_W - RAS_IDX_W) {1'b0}}, gm_ras_ptr_q};
  assign gm_ras_obs_top = gm_ras_top_p0;

  // stack as the last restore left it, for testbenches, because the corrected block's successor
  // can move the live stack in the cycle after an arbitration-cycle restore
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_ras_obs_fix_ptr <= {RAS_OBS_W{1'b0}};
      gm_ras_obs_fix_top <= {GM_VA_W{1'b0}};
    end else if (gm_ras_flush) begin
      gm_ras_obs_fix_ptr <= {RAS_OBS_W{1'b0}};
      gm_ras_obs_fix_top <= {GM_VA_W{1'b0}};
    end else if (gm_ras_restore) begin
      gm_ras_obs_fix_ptr <= {{(RAS_OBS_W - RAS_IDX_W) {1'b0}}, gm_ras_ptr_d};
      gm_ras_obs_fix_top <= gm_ras_top_d;
    end
  end

  assign gm_ras_unused = ^{
    gm_iag_valid_p0,
    gm_iag_pc_p0,
    gm_iag_rdr_slot,
    gm_iag_rdr_offset,
    gm_iag_rdr_cold,
    gm_cfg_enable,
    gm_cfg_flush,
    gm_ras_obs_ptr,
    gm_ras_obs_top,
    gm_ras_obs_fix_ptr,
    gm_ras_obs_fix_top
  };

endmodule
