module gm_align_ibuf (
    clk,
    rst_n,
    gm_align_flush,
    gm_align_load,
    gm_align_ready,
    gm_align_data,
    gm_align_fhw,
    gm_align_e32,
    gm_align_mask,
    gm_align_count,
    gm_align_slot0_valid,
    gm_align_slot0_off,
    gm_align_slot1_valid,
    gm_align_slot1_off,
    gm_align_exit_valid,
    gm_align_exit_off,
    gm_align_start_pc,
    gm_align_next_pc,
    gm_align_idx,
    gm_align_exc,
    gm_align_cause,
    gm_align_tval,
    gm_align_pc_raw,
    gm_align_tval_raw,
    gm_align_next_raw,
    gm_align_next_end,
    gm_cfg_mode,
    gm_ifu_dec_valid,
    gm_ifu_dec_ready,
    gm_ifu_dec_pc,
    gm_ifu_dec_instr,
    gm_ifu_dec_rvc,
    gm_ifu_dec_ftq_idx,
    gm_ifu_dec_offset,
    gm_ifu_dec_slot_valid,
    gm_ifu_dec_slot,
    gm_ifu_dec_pred_taken,
    gm_ifu_dec_pred_target,
    gm_ifu_dec_exc,
    gm_ifu_dec_exc_cause,
    gm_ifu_dec_exc_tval
);

  `include "gm_defs.vh"

  parameter integer FTQ_IDX_W = 5;

  input clk;
  input rst_n;
  input gm_align_flush;
  input gm_align_load;
  output gm_align_ready;
  input [255:0] gm_align_data;
  input [15:0] gm_align_fhw;
  input [GM_BLK_HW-1:0] gm_align_e32;
  input [GM_BLK_HW-1:0] gm_align_mask;
  input [4:0] gm_align_count;
  input gm_align_slot0_valid;
  input [GM_HW_OFF_W-1:0] gm_align_slot0_off;
  input gm_align_slot1_valid;
  input [GM_HW_OFF_W-1:0] gm_align_slot1_off;
  input gm_align_exit_valid;
  input [GM_HW_OFF_W-1:0] gm_align_exit_off;
  input [GM_VA_W-1:0] gm_align_start_pc;
  input [GM_VA_W-1:0] gm_align_next_pc;
  input [FTQ_IDX_W-1:0] gm_align_idx;
  input gm_align_exc;
  input [3:0] gm_align_cause;
  input [GM_XLEN-1:0] gm_align_tval;
  input gm_align_pc_raw;
  input gm_align_tval_raw;
  input gm_align_next_raw;
  input gm_align_next_end;
  input [GM_MODE_W-1:0] gm_cfg_mode;
  output [7:0] gm_ifu_dec_valid;
  input gm_ifu_dec_ready;
  output [8*GM_XLEN-1:0] gm_ifu_dec_pc;
  output [8*32-1:0] gm_ifu_dec_instr;
  output [7:0] gm_ifu_dec_rvc;
  output [8*FTQ_IDX_W-1:0] gm_ifu_dec_ftq_idx;
  output [8*GM_HW_OFF_W-1:0] gm_ifu_dec_offset;
  output [7:0] gm_ifu_dec_slot_valid;
  output [7:0] gm_ifu_dec_slot;
  output [7:0] gm_ifu_dec_pred_taken;
  output [8*GM_XLEN-1:0] gm_ifu_dec_pred_target;
  output [7:0] gm_ifu_dec_exc;
  output [3:0] gm_ifu_dec_exc_cause;
  output [GM_XLEN-1:0] gm_ifu_dec_exc_tval;

  localparam integer DEPTH = 32;
  localparam integer PTR_W = 5;
  localparam integer BLOCKS = 8;
  localparam integer BLK_W = 3;
  localparam integer LANES = 8;

  // instruction entry
  localparam integer E_WORD = 0;
  localparam integer E_RVC = 32;
  localparam integer E_OFF = 33;
  localparam integer E_SLOTV = 37;
  localparam integer E_SLOT = 38;
  localparam integer E_TAKEN = 39;
  localparam integer E_EXC = 40;
  localparam integer E_BLK = 41;
  localparam integer E_LAST = 44;
  localparam integer E_W = 45;

  // block entry
  localparam integer B_START = 0;
  localparam integer B_NEXT = B_START + GM_VA_W;
  localparam integer B_IDX = B_NEXT + GM_VA_W;
  localparam integer B_CAUSE = B_IDX + FTQ_IDX_W;
  localparam integer B_TVAL = B_CAUSE + 4;
  localparam integer B_RAW = B_TVAL + GM_XLEN;
  localparam integer B_TVAL_RAW = B_RAW + 1;
  localparam integer B_NEXT_RAW = B_TVAL_RAW + 1;
  localparam integer B_NEXT_END = B_NEXT_RAW + 1;
  localparam integer B_W = B_NEXT_END + 1;

  // staged block
  reg gm_align_s3_valid_q;
  reg [255:0] gm_align_s3_data_q;
  reg [15:0] gm_align_s3_fhw_q;
  reg [GM_BLK_HW-1:0] gm_align_s3_e32_q;
  reg [GM_BLK_HW-1:0] gm_align_s3_mask_q;
  reg [4:0] gm_align_s3_count_q;
  reg gm_align_s3_s0v_q;
  reg [GM_HW_OFF_W-1:0] gm_align_s3_s0off_q;
  reg gm_align_s3_s1v_q;
  reg [GM_HW_OFF_W-1:0] gm_align_s3_s1off_q;
  reg gm_align_s3_exv_q;
  reg [GM_HW_OFF_W-1:0] gm_align_s3_exoff_q;
  reg gm_align_s3_exc_q;
  reg [B_W-1:0] gm_align_s3_block_q;

  // buffer state
  reg [E_W-1:0] gm_align_buf_q[0:DEPTH-1];
  reg [B_W-1:0] gm_align_blk_q[0:BLOCKS-1];
  reg [PTR_W-1:0] gm_align_head_q;
  reg [PTR_W-1:0] gm_align_tail_q;
  reg [PTR_W:0] gm_align_count_q;
  reg [BLK_W-1:0] gm_align_bhead_q;
  reg [BLK_W-1:0] gm_align_btail_q;
  reg [BLK_W:0] gm_align_bcount_q;

  // move the staged block into the buffer
  wire [PTR_W:0] gm_align_free = DEPTH[PTR_W:0] - gm_align_count_q;
  wire gm_align_go = gm_align_s3_valid_q & ({1'b0, gm_align_s3_count_q} <= gm_align_free) &
      (gm_align_bcount_q != BLOCKS[BLK_W:0]);
  assign gm_align_ready = !gm_align_s3_valid_q | gm_align_go;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_align_s3_valid_q <= 1'b0;
    end else if (gm_align_flush) begin
      gm_align_s3_valid_q <= 1'b0;
    end else if (gm_align_load & gm_align_ready) begin
      gm_align_s3_valid_q <= 1'b1;
    end else if (gm_align_go) begin
      gm_align_s3_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (gm_align_load & gm_align_ready) begin
      gm_align_s3_data_q <= gm_align_data;
      gm_align_s3_fhw_q <= gm_align_fhw;
      gm_align_s3_e32_q <= gm_align_e32;
      gm_align_s3_mask_q <= gm_align_mask;
      gm_align_s3_count_q <= gm_align_count;
      gm_align_s3_s0v_q <= gm_align_slot0_valid;
      gm_align_s3_s0off_q <= gm_align_slot0_off;
      gm_align_s3_s1v_q <= gm_align_slot1_valid;
      gm_align_s3_s1off_q <= gm_align_slot1_off;
      gm_align_s3_exv_q <= gm_align_exit_valid;
      gm_align_s3_exoff_q <= gm_align_exit_off;
      gm_align_s3_exc_q <= gm_align_exc;
      gm_align_s3_block_q <= {
        gm_align_next_end,
        gm_align_next_raw,
        gm_align_tval_raw,
        gm_align_pc_raw,
        gm_align_tval,
        gm_align_cause,
        gm_align_idx,
        gm_align_next_pc,
        gm_align_start_pc
      };
    end
  end

  // per-halfword entries of the staged block
  reg [GM_BLK_HW*E_W-1:0] gm_align_ents;
  reg [GM_BLK_HW*5-1:0] gm_align_rank;
  reg [4:0] gm_align_seen;
  reg [31:0] gm_align_word;
  integer e;
  always @(*) begin
    gm_align_seen = 5'd0;
    for (e = 0; e < GM_BLK_HW; e = e + 1) begin
      if (!gm_align_s3_e32_q[e]) begin
        gm_align_word = {16'd0, gm_align_s3_data_q[16*e+:16]};
      end else if (e == 0) begin
        gm_align_word = {gm_align_s3_data_q[15:0], gm_align_s3_fhw_q};
      end else begin
        gm_align_word = gm_align_s3_data_q[16*(e-1)+:32];
      end
      if (gm_align_s3_exc_q) gm_align_word = 32'd0;
      gm_align_ents[E_W*e+E_WORD+:32] = gm_align_word;
      gm_align_ents[E_W*e+E_RVC] = !gm_align_s3_e32_q[e];
      gm_align_ents[E_W*e+E_OFF+:GM_HW_OFF_W] = e[GM_HW_OFF_W-1:0];
      gm_align_ents[E_W*e+E_SLOTV] =
          (gm_align_s3_s0v_q & (gm_align_s3_s0off_q == e[GM_HW_OFF_W-1:0])) |
          (gm_align_s3_s1v_q & (gm_align_s3_s1off_q == e[GM_HW_OFF_W-1:0]));
      gm_align_ents[E_W*e+E_SLOT] = gm_align_s3_s1v_q & (gm_align_s3_s1off_q == e[GM_HW_OFF_W-1:0]);
      gm_align_ents[E_W*e+E_TAKEN] = gm_align_s3_exv_q &
          (gm_align_s3_exoff_q == e[GM_HW_OFF_W-1:0]);
      gm_align_ents[E_W*e+E_EXC] = gm_align_s3_exc_q;
      gm_align_ents[E_W*e+E_BLK+:BLK_W] = gm_align_btail_q;
      gm_align_ents[E_W*e+E_LAST] = gm_align_s3_count_q == gm_align_seen + 5'd1;
      gm_align_rank[5*e+:5] = gm_align_seen;
      gm_align_seen = gm_align_seen + {4'd0, gm_align_s3_mask_q[e]};
    end
  end

  // compact the delivered instructions by rank
  reg [GM_BLK_HW*E_W-1:0] gm_align_packed;
  integer r;
  integer h;
  always @(*) begin
    gm_align_packed = {GM_BLK_HW * E_W{1'b0}};
    for (r = 0; r < GM_BLK_HW; r = r + 1) begin
      for (h = 0; h < GM_BLK_HW; h = h + 1) begin
        if (gm_align_s3_mask_q[h] && gm_align_rank[5*h+:5] == r[4:0]) begin
          gm_align_packed[E_W*r+:E_W] = gm_align_packed[E_W*r+:E_W] | gm_align_ents[E_W*h+:E_W];
        end
      end
    end
  end

  // buffer writes
  reg [DEPTH-1:0] gm_align_wen;
  reg [DEPTH*E_W-1:0] gm_align_wdata;
  reg [PTR_W-1:0] gm_align_slot_rank;
  integer slot;
  integer rank;
  integer entry;
  always @(*) begin
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      gm_align_slot_rank = slot[PTR_W-1:0] - gm_align_tail_q;
      gm_align_wen[slot] = gm_align_go & ({1'b0, gm_align_slot_rank} < {1'b0, gm_align_s3_count_q});
      gm_align_wdata[E_W*slot+:E_W] = {E_W{1'b0}};
      for (rank = 0; rank < GM_BLK_HW; rank = rank + 1) begin
        if (gm_align_slot_rank[3:0] == rank[3:0])
          gm_align_wdata[E_W*slot+:E_W] = gm_align_packed[E_W*rank+:E_W];
      end
    end
  end

  always @(posedge clk) begin
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      if (gm_align_wen[entry]) gm_align_buf_q[entry] <= gm_align_wdata[E_W*entry+:E_W];
    end
    if (gm_align_go) gm_align_blk_q[gm_align_btail_q] <= gm_align_s3_block_q;
  end

  // decode lanes
  reg [7:0] gm_align_lane_valid;
  reg [LANES*E_W-1:0] gm_align_lane;
  reg [LANES*B_W-1:0] gm_align_lane_blk;
  integer lane;
  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      gm_align_lane_valid[lane] = gm_align_count_q > lane[PTR_W:0];
      gm_align_lane[E_W*lane+:E_W] = gm_align_buf_q[gm_align_head_q+lane[PTR_W-1:0]];
      gm_align_lane_blk[B_W*lane+:B_W] = gm_align_blk_q[gm_align_lane[E_W*lane+E_BLK+:BLK_W]];
    end
  end

  // the port lanes are registered and refilled whenever decode takes them or none is valid
  reg [7:0] gm_align_dec_valid_q;
  wire gm_align_refill = !(|gm_align_dec_valid_q) | gm_ifu_dec_ready;
  wire [LANES-1:0] gm_align_lane_take = gm_align_refill ? gm_align_lane_valid : {LANES{1'b0}};

  // retire whole blocks as their last instruction leaves
  reg [PTR_W:0] gm_align_taken;
  reg [BLK_W:0] gm_align_blocks_done;
  integer retire_lane;
  always @(*) begin
    gm_align_taken = {(PTR_W + 1) {1'b0}};
    gm_align_blocks_done = {(BLK_W + 1) {1'b0}};
    for (retire_lane = 0; retire_lane < LANES; retire_lane = retire_lane + 1) begin
      gm_align_taken = gm_align_taken + {{PTR_W{1'b0}}, gm_align_lane_take[retire_lane]};
      gm_align_blocks_done = gm_align_blocks_done +
          {{BLK_W{1'b0}}, gm_align_lane_take[retire_lane] & gm_align_lane[E_W*retire_lane+E_LAST]};
    end
  end

  wire [PTR_W:0] gm_align_added = gm_align_go ? {1'b0, gm_align_s3_count_q} : {(PTR_W + 1) {1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_align_head_q   <= {PTR_W{1'b0}};
      gm_align_tail_q   <= {PTR_W{1'b0}};
      gm_align_count_q  <= {(PTR_W + 1) {1'b0}};
      gm_align_bhead_q  <= {BLK_W{1'b0}};
      gm_align_btail_q  <= {BLK_W{1'b0}};
      gm_align_bcount_q <= {(BLK_W + 1) {1'b0}};
    end else if (gm_align_flush) begin
      gm_align_head_q   <= {PTR_W{1'b0}};
      gm_align_tail_q   <= {PTR_W{1'b0}};
      gm_align_count_q  <= {(PTR_W + 1) {1'b0}};
      gm_align_bhead_q  <= {BLK_W{1'b0}};
      gm_align_btail_q  <= {BLK_W{1'b0}};
      gm_align_bcount_q <= {(BLK_W + 1) {1'b0}};
    end else begin
      gm_align_head_q   <= gm_align_head_q + gm_align_taken[PTR_W-1:0];
      gm_align_tail_q   <= gm_align_tail_q + gm_align_added[PTR_W-1:0];
      gm_align_count_q  <= gm_align_count_q + gm_align_added - gm_align_taken;
      gm_align_bhead_q  <= gm_align_bhead_q + gm_align_blocks_done[BLK_W-1:0];
      gm_align_btail_q  <= gm_align_btail_q + {{(BLK_W - 1) {1'b0}}, gm_align_go};
      gm_align_bcount_q <= gm_align_bcount_q + {{BLK_W{1'b0}}, gm_align_go} - gm_align_blocks_done;
    end
  end

  // lane fields
  `include "gm_va_func.vh"

  reg [8*GM_XLEN-1:0] gm_align_out_pc;
  reg [8*GM_XLEN-1:0] gm_align_out_target;
  reg [8*32-1:0] gm_align_out_instr;
  reg [7:0] gm_align_out_rvc;
  reg [8*FTQ_IDX_W-1:0] gm_align_out_idx;
  reg [8*GM_HW_OFF_W-1:0] gm_align_out_off;
  reg [7:0] gm_align_out_slotv;
  reg [7:0] gm_align_out_slot;
  reg [7:0] gm_align_out_taken;
  reg [7:0] gm_align_out_exc;
  reg [3:0] gm_align_out_cause;
  reg [GM_XLEN-1:0] gm_align_out_tval;
  reg [E_W-1:0] gm_align_ent;
  reg [B_W-1:0] gm_align_blk;
  reg [GM_VA_W-1:0] gm_align_pc56;
  reg [GM_VA_W-1:0] gm_align_seq56;
  reg [GM_VA_W-7:0] gm_align_line;
  reg [6:0] gm_align_seq_low;
  reg gm_align_seq_end;
  integer out_lane;
  always @(*) begin
    gm_align_out_cause = 4'd0;
    gm_align_out_tval  = {GM_XLEN{1'b0}};
    for (out_lane = 0; out_lane < LANES; out_lane = out_lane + 1) begin
      gm_align_ent = gm_align_lane[E_W*out_lane+:E_W];
      gm_align_blk = gm_align_lane_blk[B_W*out_lane+:B_W];

      // lane address and the one after the instruction, by carry select on the line number
      gm_align_pc56 = halfword_address(
          gm_align_blk[B_START+:GM_VA_W], gm_align_ent[E_OFF+:GM_HW_OFF_W], !gm_align_ent[E_RVC]
      );
      gm_align_line = gm_align_blk[B_START+6+:GM_VA_W-6];
      gm_align_seq_low = {1'b0, gm_align_blk[B_START+:6]} +
          {2'b00, gm_align_ent[E_OFF+:GM_HW_OFF_W], 1'b0} + 7'd2;
      gm_align_seq56 = {
        gm_align_seq_low[6] ? gm_align_line + 1'b1 : gm_align_line, gm_align_seq_low[5:0]
      };
      // the carry out of the last line of Bare or machine mode goes to bit 56
      gm_align_seq_end = gm_align_seq_low[6] && (&gm_align_line) && (gm_cfg_mode == GM_MODE_BARE);
      gm_align_out_pc[GM_XLEN*out_lane+:GM_XLEN] = gm_align_blk[B_RAW] ?
          gm_align_blk[B_TVAL+:GM_XLEN] : extend(gm_align_pc56, gm_cfg_mode);
      gm_align_out_target[GM_XLEN*out_lane+:GM_XLEN] = !gm_align_ent[E_TAKEN] ?
          (gm_align_seq_end ? past_end(gm_align_seq56) : extend(gm_align_seq56, gm_cfg_mode)) :
          gm_align_blk[B_NEXT_RAW] ? gm_align_blk[B_TVAL+:GM_XLEN] :
          gm_align_blk[B_NEXT_END] ? past_end(gm_align_blk[B_NEXT+:GM_VA_W]) :
          extend(gm_align_blk[B_NEXT+:GM_VA_W], gm_cfg_mode);
      gm_align_out_instr[32*out_lane+:32] = gm_align_ent[E_WORD+:32];
      gm_align_out_rvc[out_lane] = gm_align_ent[E_RVC];
      gm_align_out_idx[FTQ_IDX_W*out_lane+:FTQ_IDX_W] = gm_align_blk[B_IDX+:FTQ_IDX_W];
      gm_align_out_off[GM_HW_OFF_W*out_lane+:GM_HW_OFF_W] = gm_align_ent[E_OFF+:GM_HW_OFF_W];
      gm_align_out_slotv[out_lane] = gm_align_lane_valid[out_lane] & gm_align_ent[E_SLOTV];
      gm_align_out_slot[out_lane] = gm_align_ent[E_SLOT];
      gm_align_out_taken[out_lane] = gm_align_lane_valid[out_lane] & gm_align_ent[E_TAKEN];
      gm_align_out_exc[out_lane] = gm_align_lane_valid[out_lane] & gm_align_ent[E_EXC];
      if (gm_align_out_exc[out_lane]) begin
        gm_align_out_cause = gm_align_blk[B_CAUSE+:4];
        gm_align_out_tval = gm_align_blk[B_TVAL_RAW] ? gm_align_blk[B_TVAL+:GM_XLEN] :
            extend(gm_align_blk[B_TVAL+:GM_VA_W], gm_cfg_mode);
      end
    end
  end

  reg [8*GM_XLEN-1:0] gm_align_dec_pc_q;
  reg [8*GM_XLEN-1:0] gm_align_dec_target_q;
  reg [8*32-1:0] gm_align_dec_instr_q;
  reg [7:0] gm_align_dec_rvc_q;
  reg [8*FTQ_IDX_W-1:0] gm_align_dec_idx_q;
  reg [8*GM_HW_OFF_W-1:0] gm_align_dec_off_q;
  reg [7:0] gm_align_dec_slotv_q;
  reg [7:0] gm_align_dec_slot_q;
  reg [7:0] gm_align_dec_taken_q;
  reg [7:0] gm_align_dec_exc_q;
  reg [3:0] gm_align_dec_cause_q;
  reg [GM_XLEN-1:0] gm_align_dec_tval_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_align_dec_valid_q <= 8'd0;
      gm_align_dec_exc_q   <= 8'd0;
    end else if (gm_align_flush) begin
      gm_align_dec_valid_q <= 8'd0;
      gm_align_dec_exc_q   <= 8'd0;
    end else if (gm_align_refill) begin
      gm_align_dec_valid_q <= gm_align_lane_valid;
      gm_align_dec_exc_q   <= gm_align_out_exc;
    end
  end

  always @(posedge clk) begin
    if (gm_align_refill) begin
      gm_align_dec_pc_q <= gm_align_out_pc;
      gm_align_dec_target_q <= gm_align_out_target;
      gm_align_dec_instr_q <= gm_align_out_instr;
      gm_align_dec_rvc_q <= gm_align_out_rvc;
      gm_align_dec_idx_q <= gm_align_out_idx;
      gm_align_dec_off_q <= gm_align_out_off;
      gm_align_dec_slotv_q <= gm_align_out_slotv;
      gm_align_dec_slot_q <= gm_align_out_slot;
      gm_align_dec_taken_q <= gm_align_out_taken;
      gm_align_dec_cause_q <= gm_align_out_cause;
      gm_align_dec_tval_q <= gm_align_out_tval;
    end
  end

  assign gm_ifu_dec_valid = gm_align_dec_valid_q;
  assign gm_ifu_dec_pc = gm_align_dec_pc_q;
  assign gm_ifu_dec_instr = gm_align_dec_instr_q;
  assign gm_ifu_dec_rvc = gm_align_dec_rvc_q;
  assign gm_ifu_dec_ftq_idx = gm_align_dec_idx_q;
  assign gm_ifu_dec_offset = gm_align_dec_off_q;
  assign gm_ifu_dec_slot_valid = gm_align_dec_slotv_q;
  assign gm_ifu_dec_slot = gm_align_dec_slot_q;
  assign gm_ifu_dec_pred_taken = gm_align_dec_taken_q;
  assign gm_ifu_dec_pred_target = gm_align_dec_target_q;
  assign gm_ifu_dec_exc = gm_align_dec_exc_q;
  assign gm_ifu_dec_exc_cause = gm_align_dec_cause_q;
  assign gm_ifu_dec_exc_tval = gm_align_dec_tval_q;

endmodule
