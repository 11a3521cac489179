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
  wire gm_tpf_rq_push;
  wire gm_tpf_rq_pop;
  wire [RQ_W-1:0] gm_tpf_rq_head;
  wire gm_tpf_rq_full;
  wire gm_tpf_rq_empty;
  wire [2:0] gm_tpf_rq_count;

  assign gm_tpf_rq_push = gm_icache_tpf_fill_valid && gm_icache_tpf_fill_rec_en &&
      (gm_icache_tpf_fill_l2miss || gm_icache_tpf_fill_hinted) && !gm_tpf_kill;

  gm_fifo #(
      .DEPTH(QUEUE),
      .WIDTH(RQ_W)
  ) u_record_queue (
      .clk(clk),
      .rst_n(rst_n),
      .gm_fifo_clear(gm_tpf_kill),
      .gm_fifo_push(gm_tpf_rq_push),
      .gm_fifo_push_data({gm_icache_tpf_fill_owner, gm_icache_tpf_fill_line}),
      .gm_fifo_pop(gm_tpf_rq_pop),
      .gm_fifo_head(gm_tpf_rq_head),
      .gm_fifo_full(gm_tpf_rq_full),
      .gm_fifo_empty(gm_tpf_rq_empty),
      .gm_fifo_count(gm_tpf_rq_count)
  );

  // trigger queue
  wire gm_tpf_trig_hit_int;
  wire gm_tpf_tq_pop;
  wire [LINE_W-1:0] gm_tpf_tq_head;
  wire gm_tpf_tq_full;
  wire gm_tpf_tq_empty;
  wire [2:0] gm_tpf_tq_count;
  wire gm_tpf_tq_want = gm_icache_tpf_trig_valid && gm_cfg_tpf_en && !gm_tpf_trig_hit_int &&
      !gm_tpf_clear;
  wire gm_tpf_tq_push = gm_tpf_tq_want && !gm_tpf_tq_full;
  wire gm_tpf_tq_drop = gm_tpf_tq_want && gm_tpf_tq_full;

  gm_fifo #(
      .DEPTH(QUEUE),
      .WIDTH(LINE_W)
  ) u_trigger_queue (
      .clk(clk),
      .rst_n(rst_n),
      .gm_fifo_clear(gm_tpf_clear),
      .gm_fifo_push(gm_tpf_tq_push),
      .gm_fifo_push_data(gm_icache_tpf_trig_line),
      .gm_fifo_pop(gm_tpf_tq_pop),
      .gm_fifo_head(gm_tpf_tq_head),
      .gm_fifo_full(gm_tpf_tq_full),
      .gm_fifo_empty(gm_tpf_tq_empty),
      .gm_fifo_count(gm_tpf_tq_count)
  );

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
      .gm_tpf_upd_valid(!gm_tpf_rq_empty),
      .gm_tpf_upd_line(gm_tpf_rq_head[0+:LINE_W]),
      .gm_tpf_upd_owner(gm_tpf_rq_head[LINE_W+:GM_OWNER_W]),
      .gm_tpf_upd_pos(gm_tpf_head),
      .gm_tpf_upd_take(gm_tpf_rq_pop),
      .gm_tpf_lk_valid(!gm_tpf_tq_empty && !gm_tpf_clear),
      .gm_tpf_lk_line(gm_tpf_tq_head),
      .gm_tpf_lk_take(gm_tpf_tq_pop),
      .gm_tpf_lk_done(gm_tpf_lk_done),
      .gm_tpf_lk_hit(gm_tpf_lk_hit),
      .gm_tpf_lk_pos(gm_tpf_restart_pos),
      .gm_tpf_lk_line_out(gm_tpf_restart_line)
  );

  // lookups are not read in a cycle that clears the stream, so only the result cycle is gated
  wire gm_tpf_restart = gm_tpf_lk_hit && !gm_tpf_clear;

  // stream
  wire [2:0] gm_tpf_hq_count;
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
      .gm_tpf_hq_room(3'd4 - gm_tpf_hq_count),
      .gm_tpf_check_fail(gm_tpf_check_fail)
  );

  assign gm_tpf_trig_hit = gm_tpf_trig_hit_int;

  // hint queue; its oldest line is on the port, and a clear keeps it unless it is sent
  wire gm_tpf_hint_fire = gm_ifu_hint_valid && gm_ifu_hint_ready;
  wire [LINE_W-1:0] gm_tpf_hq_head;
  wire gm_tpf_hq_full;
  wire gm_tpf_hq_empty;

  gm_fifo #(
      .DEPTH(HINTQ),
      .WIDTH(LINE_W),
      .CLEAR_KEEPS_HEAD(1)
  ) u_hint_queue (
      .clk(clk),
      .rst_n(rst_n),
      .gm_fifo_clear(gm_tpf_clear),
      .gm_fifo_push(gm_tpf_push_valid),
      .gm_fifo_push_data(gm_tpf_push_line),
      .gm_fifo_pop(gm_tpf_hint_fire),
      .gm_fifo_head(gm_tpf_hq_head),
      .gm_fifo_full(gm_tpf_hq_full),
      .gm_fifo_empty(gm_tpf_hq_empty),
      .gm_fifo_count(gm_tpf_hq_count)
  );

  assign gm_ifu_hint_valid = !gm_tpf_hq_empty;
  assign gm_ifu_hint_addr = {gm_tpf_hq_head, 6'd0};

  // status events
  assign gm_tpf_stat_hint = gm_tpf_hint_fire;
  assign gm_tpf_stat_hinted_fill = gm_tpf_rq_push && gm_icache_tpf_fill_hinted;
  assign gm_tpf_stat_drop = gm_tpf_tq_drop;

  wire gm_tpf_unused = &{
    1'b0, gm_tpf_lk_done, gm_tpf_check_fail, gm_tpf_rq_full, gm_tpf_rq_count, gm_tpf_tq_count,
    gm_tpf_hq_full
  };

endmodule
