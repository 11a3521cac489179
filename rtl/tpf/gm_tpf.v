module gm_tpf (
    clk,
    rst_n,
    gm_cfg_tpf_en,
    gm_cfg_tpf_flush,
    gm_cfg_tpf_end,
    gm_cfg_part_en,
    gm_cfg_owner,
    gm_icache_tpf_trig_valid,
    gm_icache_tpf_trig_line,
    gm_tpf_trig_hit,
    gm_icache_tpf_fill_valid,
    gm_icache_tpf_fill_line,
    gm_icache_tpf_fill_owner,
    gm_icache_tpf_fill_hinted,
    gm_icache_tpf_fill_rec_en,
    gm_icache_tpf_fill_l2miss,
    gm_ifu_hint_valid,
    gm_ifu_hint_ready,
    gm_ifu_hint_addr,
    gm_tpf_stat_hint,
    gm_tpf_stat_hinted_fill,
    gm_tpf_stat_drop
);

  `include "gm_defs.vh"
  // the geometry is declared whole and each module uses a subset
  /* verilator lint_off UNUSEDPARAM */
  `include "gm_tpf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer HIST_ROWS = GM_TPF_HIST_ROWS;
  parameter integer IDX_SETS = GM_TPF_IDX_SETS;

  localparam integer POS_W = $clog2(HIST_ROWS * GM_TPF_REC_PER_ROW);
  localparam integer LINE_W = GM_TPF_LINE_W;
  localparam integer QUEUE = GM_TPF_QUEUE;
  localparam integer HINTQ = GM_TPF_HINTQ;
  localparam integer RQ_W = LINE_W + GM_OWNER_W;

  input clk;
  input rst_n;
  input gm_cfg_tpf_en;
  input gm_cfg_tpf_flush;
  input gm_cfg_tpf_end;
  input gm_cfg_part_en;
  input [GM_OWNER_W-1:0] gm_cfg_owner;
  input gm_icache_tpf_trig_valid;
  input [LINE_W-1:0] gm_icache_tpf_trig_line;
  output gm_tpf_trig_hit;
  input gm_icache_tpf_fill_valid;
  input [LINE_W-1:0] gm_icache_tpf_fill_line;
  input [GM_OWNER_W-1:0] gm_icache_tpf_fill_owner;
  input gm_icache_tpf_fill_hinted;
  input gm_icache_tpf_fill_rec_en;
  input gm_icache_tpf_fill_l2miss;
  output gm_ifu_hint_valid;
  input gm_ifu_hint_ready;
  output [GM_PA_W-1:0] gm_ifu_hint_addr;
  output gm_tpf_stat_hint;
  output gm_tpf_stat_hinted_fill;
  output gm_tpf_stat_drop;

  // a disabled prefetcher drops its work as a flush does, but keeps the index
  wire gm_tpf_kill = gm_cfg_tpf_flush || !gm_cfg_tpf_en;
  wire gm_tpf_clear = gm_tpf_kill || gm_cfg_tpf_end;

  // record queue
  reg [QUEUE*RQ_W-1:0] gm_tpf_rq_q;
  reg [1:0] gm_tpf_rq_rd_q;
  reg [1:0] gm_tpf_rq_wr_q;
  reg [2:0] gm_tpf_rq_count_q;
  wire gm_tpf_rq_push;
  wire gm_tpf_rq_pop;
  wire [RQ_W-1:0] gm_tpf_rq_head = gm_tpf_rq_q[gm_tpf_rq_rd_q*RQ_W+:RQ_W];

  assign gm_tpf_rq_push = gm_icache_tpf_fill_valid && gm_icache_tpf_fill_rec_en &&
      (gm_icache_tpf_fill_l2miss || gm_icache_tpf_fill_hinted) && !gm_tpf_kill;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_tpf_rq_rd_q <= 2'd0;
      gm_tpf_rq_wr_q <= 2'd0;
      gm_tpf_rq_count_q <= 3'd0;
    end else if (gm_tpf_kill) begin
      gm_tpf_rq_rd_q <= 2'd0;
      gm_tpf_rq_wr_q <= 2'd0;
      gm_tpf_rq_count_q <= 3'd0;
    end else begin
      if (gm_tpf_rq_push) begin
        gm_tpf_rq_wr_q <= gm_tpf_rq_wr_q + 2'd1;
      end
      if (gm_tpf_rq_pop) begin
        gm_tpf_rq_rd_q <= gm_tpf_rq_rd_q + 2'd1;
      end
      gm_tpf_rq_count_q <= gm_tpf_rq_count_q + {2'd0, gm_tpf_rq_push} - {2'd0, gm_tpf_rq_pop};
    end
  end

  always @(posedge clk) begin
    if (gm_tpf_rq_push) begin
      gm_tpf_rq_q[gm_tpf_rq_wr_q*RQ_W+:RQ_W] <= {gm_icache_tpf_fill_owner, gm_icache_tpf_fill_line};
    end
  end

  // trigger queue
  wire gm_tpf_trig_hit_int;
  reg [QUEUE*LINE_W-1:0] gm_tpf_tq_q;
  reg [1:0] gm_tpf_tq_rd_q;
  reg [1:0] gm_tpf_tq_wr_q;
  reg [2:0] gm_tpf_tq_count_q;
  wire gm_tpf_tq_pop;
  wire gm_tpf_tq_want = gm_icache_tpf_trig_valid && gm_cfg_tpf_en && !gm_tpf_trig_hit_int &&
      !gm_tpf_clear;
  wire gm_tpf_tq_push = gm_tpf_tq_want && (gm_tpf_tq_count_q != QUEUE[2:0]);
  wire gm_tpf_tq_drop = gm_tpf_tq_want && (gm_tpf_tq_count_q == QUEUE[2:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_tpf_tq_rd_q <= 2'd0;
      gm_tpf_tq_wr_q <= 2'd0;
      gm_tpf_tq_count_q <= 3'd0;
    end else if (gm_tpf_clear) begin
      gm_tpf_tq_rd_q <= 2'd0;
      gm_tpf_tq_wr_q <= 2'd0;
      gm_tpf_tq_count_q <= 3'd0;
    end else begin
      if (gm_tpf_tq_push) begin
        gm_tpf_tq_wr_q <= gm_tpf_tq_wr_q + 2'd1;
      end
      if (gm_tpf_tq_pop) begin
        gm_tpf_tq_rd_q <= gm_tpf_tq_rd_q + 2'd1;
      end
      gm_tpf_tq_count_q <= gm_tpf_tq_count_q + {2'd0, gm_tpf_tq_push} - {2'd0, gm_tpf_tq_pop};
    end
  end

  always @(posedge clk) begin
    if (gm_tpf_tq_push) begin
      gm_tpf_tq_q[gm_tpf_tq_wr_q*LINE_W+:LINE_W] <= gm_icache_tpf_trig_line;
    end
  end

  // history
  wire [POS_W-1:0] gm_tpf_head;
  wire gm_tpf_rd_req;
  wire [POS_W-1:0] gm_tpf_rd_pos;
  wire gm_tpf_rd_grant;
  wire [LINE_W-1:0] gm_tpf_rd_line;
  wire [GM_OWNER_W-1:0] gm_tpf_rd_owner;

  gm_tpf_hist #(
      .ROWS (HIST_ROWS),
      .POS_W(POS_W)
  ) u_hist (
      .clk(clk),
      .rst_n(rst_n),
      .gm_tpf_app_valid(gm_tpf_rq_pop),
      .gm_tpf_app_line(gm_tpf_rq_head[0+:LINE_W]),
      .gm_tpf_app_owner(gm_tpf_rq_head[LINE_W+:GM_OWNER_W]),
      .gm_tpf_head(gm_tpf_head),
      .gm_tpf_rd_req(gm_tpf_rd_req),
      .gm_tpf_rd_pos(gm_tpf_rd_pos),
      .gm_tpf_rd_grant(gm_tpf_rd_grant),
      .gm_tpf_rd_line(gm_tpf_rd_line),
      .gm_tpf_rd_owner(gm_tpf_rd_owner)
  );

  // index
  wire gm_tpf_lk_done;
  wire gm_tpf_lk_hit;
  wire [POS_W-1:0] gm_tpf_restart_pos;
  wire [LINE_W-1:0] gm_tpf_restart_line;

  gm_tpf_index #(
      .SETS (IDX_SETS),
      .POS_W(POS_W)
  ) u_index (
      .clk(clk),
      .rst_n(rst_n),
      .gm_tpf_flush(gm_cfg_tpf_flush),
      .gm_tpf_kill(gm_tpf_kill),
      .gm_tpf_part_en(gm_cfg_part_en),
      .gm_tpf_owner(gm_cfg_owner),
      .gm_tpf_upd_valid(gm_tpf_rq_count_q != 3'd0),
      .gm_tpf_upd_line(gm_tpf_rq_head[0+:LINE_W]),
      .gm_tpf_upd_owner(gm_tpf_rq_head[LINE_W+:GM_OWNER_W]),
      .gm_tpf_upd_pos(gm_tpf_head),
      .gm_tpf_upd_take(gm_tpf_rq_pop),
      .gm_tpf_lk_valid((gm_tpf_tq_count_q != 3'd0) && !gm_tpf_clear),
      .gm_tpf_lk_line(gm_tpf_tq_q[gm_tpf_tq_rd_q*LINE_W+:LINE_W]),
      .gm_tpf_lk_take(gm_tpf_tq_pop),
      .gm_tpf_lk_done(gm_tpf_lk_done),
      .gm_tpf_lk_hit(gm_tpf_lk_hit),
      .gm_tpf_lk_pos(gm_tpf_restart_pos),
      .gm_tpf_lk_line_out(gm_tpf_restart_line)
  );

  // lookups are not read in a cycle that clears the stream, so only the result cycle is gated
  wire gm_tpf_restart = gm_tpf_lk_hit && !gm_tpf_clear;

  // stream
  reg [2:0] gm_tpf_hq_count_q;
  wire gm_tpf_push_valid;
  wire [LINE_W-1:0] gm_tpf_push_line;
  wire gm_tpf_check_fail;

  gm_tpf_stream #(
      .POS_W(POS_W)
  ) u_stream (
      .clk(clk),
      .rst_n(rst_n),
      .gm_tpf_clear(gm_tpf_clear),
      .gm_tpf_part_en(gm_cfg_part_en),
      .gm_tpf_owner(gm_cfg_owner),
      .gm_tpf_trig_valid(gm_icache_tpf_trig_valid),
      .gm_tpf_trig_line(gm_icache_tpf_trig_line),
      .gm_tpf_trig_hit(gm_tpf_trig_hit_int),
      .gm_tpf_restart(gm_tpf_restart),
      .gm_tpf_restart_pos(gm_tpf_restart_pos),
      .gm_tpf_restart_line(gm_tpf_restart_line),
      .gm_tpf_head(gm_tpf_head),
      .gm_tpf_rd_req(gm_tpf_rd_req),
      .gm_tpf_rd_pos(gm_tpf_rd_pos),
      .gm_tpf_rd_grant(gm_tpf_rd_grant),
      .gm_tpf_rd_line(gm_tpf_rd_line),
      .gm_tpf_rd_owner(gm_tpf_rd_owner),
      .gm_tpf_push_valid(gm_tpf_push_valid),
      .gm_tpf_push_line(gm_tpf_push_line),
      .gm_tpf_hq_room(3'd4 - gm_tpf_hq_count_q),
      .gm_tpf_check_fail(gm_tpf_check_fail)
  );

  assign gm_tpf_trig_hit = gm_tpf_trig_hit_int;

  // hint queue; its oldest line is on the port
  reg [HINTQ*LINE_W-1:0] gm_tpf_hq_q;
  reg [1:0] gm_tpf_hq_rd_q;
  reg [1:0] gm_tpf_hq_wr_q;
  wire gm_tpf_hint_fire = gm_ifu_hint_valid && gm_ifu_hint_ready;

  // a clear keeps only the presented hint, and only when it is not sent in that cycle
  wire [2:0] gm_tpf_hq_kept = ((gm_tpf_hq_count_q != 3'd0) && !gm_tpf_hint_fire) ? 3'd1 : 3'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_tpf_hq_rd_q <= 2'd0;
      gm_tpf_hq_wr_q <= 2'd0;
      gm_tpf_hq_count_q <= 3'd0;
    end else if (gm_tpf_clear) begin
      gm_tpf_hq_rd_q <= gm_tpf_hq_rd_q + {1'b0, gm_tpf_hint_fire};
      gm_tpf_hq_wr_q <= gm_tpf_hq_rd_q + {1'b0, gm_tpf_hint_fire} + gm_tpf_hq_kept[1:0];
      gm_tpf_hq_count_q <= gm_tpf_hq_kept;
    end else begin
      if (gm_tpf_push_valid) begin
        gm_tpf_hq_wr_q <= gm_tpf_hq_wr_q + 2'd1;
      end
      if (gm_tpf_hint_fire) begin
        gm_tpf_hq_rd_q <= gm_tpf_hq_rd_q + 2'd1;
      end
      gm_tpf_hq_count_q <= gm_tpf_hq_count_q + {2'd0, gm_tpf_push_valid} - {2'd0, gm_tpf_hint_fire};
    end
  end

  always @(posedge clk) begin
    if (gm_tpf_push_valid) begin
      gm_tpf_hq_q[gm_tpf_hq_wr_q*LINE_W+:LINE_W] <= gm_tpf_push_line;
    end
  end

  assign gm_ifu_hint_valid = gm_tpf_hq_count_q != 3'd0;
  assign gm_ifu_hint_addr = {gm_tpf_hq_q[gm_tpf_hq_rd_q*LINE_W+:LINE_W], 6'd0};

  // status events
  assign gm_tpf_stat_hint = gm_tpf_hint_fire;
  assign gm_tpf_stat_hinted_fill = gm_tpf_rq_push && gm_icache_tpf_fill_hinted;
  assign gm_tpf_stat_drop = gm_tpf_tq_drop;

  wire gm_tpf_unused = &{1'b0, gm_tpf_lk_done, gm_tpf_check_fail};

endmodule
