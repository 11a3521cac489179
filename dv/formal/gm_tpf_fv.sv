module gm_tpf_fv (
    input logic clk,
    input logic rst_n,
    input logic tpf_en,
    input logic flush,
    input logic change,
    input logic new_part,
    input logic new_owner,
    input logic trig_valid,
    input logic [49:0] trig_line,
    input logic fill_valid,
    input logic [49:0] fill_line,
    input logic fill_owner,
    input logic fill_hinted,
    input logic fill_rec_en,
    input logic fill_l2miss,
    input logic hint_ready
);

  `include "gm_defs.vh"

  // eight records in two rows, two index sets
  localparam integer ROWS = 2;
  localparam integer RECORDS = 4 * ROWS;
  localparam integer POS_W = 3;
  localparam logic [GM_OWNER_W-1:0] OWNER_A = 6'h30;
  localparam logic [GM_OWNER_W-1:0] OWNER_B = 6'h05;

  // four lines: two sets and two tags
  localparam logic [49:0] LINE_BITS = 50'h101;

`ifdef FORMAL
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) assume (rst_n == started);
  always @(*) assume ((trig_line & ~LINE_BITS) == 50'd0);
  always @(*) assume ((fill_line & ~LINE_BITS) == 50'd0);
`endif

  // owner and partitioning change as the configuration block applies them
  logic part_q;
  logic owner_q;
  wire end_stream = change && ((new_part != part_q) || (new_owner != owner_q));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_q  <= 1'b1;
      owner_q <= 1'b0;
    end else if (change) begin
      part_q  <= new_part;
      owner_q <= new_owner;
    end
  end

  wire [GM_OWNER_W-1:0] owner = owner_q ? OWNER_B : OWNER_A;
  wire [GM_OWNER_W-1:0] fill_owner_id = fill_owner ? OWNER_B : OWNER_A;
  wire hint_valid;
  wire [GM_PA_W-1:0] hint_addr;

  gm_tpf #(
      .HIST_ROWS(ROWS),
      .IDX_SETS (2)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .gm_cfg_tpf_en(tpf_en),
      .gm_cfg_tpf_flush(flush),
      .gm_cfg_tpf_end(end_stream),
      .gm_cfg_part_en(part_q),
      .gm_cfg_owner(owner),
      .gm_icache_tpf_trig_valid(trig_valid),
      .gm_icache_tpf_trig_line(trig_line),
      .gm_tpf_trig_hit(),
      .gm_icache_tpf_fill_valid(fill_valid),
      .gm_icache_tpf_fill_line(fill_line),
      .gm_icache_tpf_fill_owner(fill_owner_id),
      .gm_icache_tpf_fill_hinted(fill_hinted),
      .gm_icache_tpf_fill_rec_en(fill_rec_en),
      .gm_icache_tpf_fill_l2miss(fill_l2miss),
      .gm_ifu_hint_valid(hint_valid),
      .gm_ifu_hint_ready(hint_ready),
      .gm_ifu_hint_addr(hint_addr),
      .gm_tpf_stat_hint(),
      .gm_tpf_stat_hinted_fill(),
      .gm_tpf_stat_drop()
  );

  // history positions: appended since the last flush, owner and line of the record
  logic [RECORDS-1:0] fresh_q;
  logic [GM_OWNER_W-1:0] rec_owner_q[RECORDS];
  logic [49:0] rec_line_q[RECORDS];
  logic fly_fresh_q;
  logic [GM_OWNER_W-1:0] fly_owner_q;
  logic [49:0] fly_line_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= '0;
      fly_fresh_q <= 1'b0;
      fly_owner_q <= '0;
      fly_line_q <= '0;
      for (int p = 0; p < RECORDS; p++) begin
        rec_owner_q[p] <= '0;
        rec_line_q[p]  <= '0;
      end
    end else begin
      if (flush) fresh_q <= '0;
      if (dut.gm_tpf_rq_pop) begin
        fresh_q[dut.gm_tpf_head] <= 1'b1;
        rec_owner_q[dut.gm_tpf_head] <= dut.gm_tpf_rq_head[50+:GM_OWNER_W];
        rec_line_q[dut.gm_tpf_head] <= dut.gm_tpf_rq_head[49:0];
      end
      // a record is read as it stands in the cycle of its read
      if (dut.gm_tpf_rd_req && dut.gm_tpf_rd_grant) begin
        fly_fresh_q <= fresh_q[dut.gm_tpf_rd_pos] && !flush;
        fly_owner_q <= rec_owner_q[dut.gm_tpf_rd_pos];
        fly_line_q  <= rec_line_q[dut.gm_tpf_rd_pos];
      end
    end
  end

  // hint queue slots: the record behind each hint, and the one hint a change may leave
  logic [3:0] slot_fresh_q;
  logic [3:0] slot_exempt_q;
  logic [GM_OWNER_W-1:0] slot_owner_q[4];
  logic [49:0] slot_line_q[4];
  wire [1:0] head_slot = dut.u_hint_queue.gm_fifo_rd_q;
  wire fire = hint_valid && hint_ready;
  wire cleared = dut.gm_tpf_clear;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_fresh_q  <= '0;
      slot_exempt_q <= '0;
      for (int s = 0; s < 4; s++) begin
        slot_owner_q[s] <= '0;
        slot_line_q[s]  <= '0;
      end
    end else begin
      if (flush) slot_fresh_q <= '0;
      if (cleared && hint_valid && !fire) slot_exempt_q[head_slot] <= 1'b1;
      if (dut.gm_tpf_push_valid) begin
        slot_fresh_q[dut.u_hint_queue.gm_fifo_wr_q] <= fly_fresh_q && !flush;
        slot_exempt_q[dut.u_hint_queue.gm_fifo_wr_q] <= 1'b0;
        slot_owner_q[dut.u_hint_queue.gm_fifo_wr_q] <= fly_owner_q;
        slot_line_q[dut.u_hint_queue.gm_fifo_wr_q] <= fly_line_q;
      end
    end
  end

  // a sent hint comes from a record appended since the last flush and, with partitioning on, of
  // the current owner, unless it was presented when the change was applied; its line is the line
  // that record holds
  wire flush_ok = slot_fresh_q[head_slot] || slot_exempt_q[head_slot];
  wire owner_ok = !part_q || (slot_owner_q[head_slot] == owner) || slot_exempt_q[head_slot];
  wire line_ok = hint_addr == {slot_line_q[head_slot], 6'd0};
  wire push_line_ok = !dut.gm_tpf_push_valid || (dut.gm_tpf_push_line == fly_line_q);

`ifdef FORMAL
  always @(*) begin
    if (rst_n) begin
      if (fire) begin
        a_flush_owner: assert (flush_ok && owner_ok && line_ok);
      end
      h_push_line: assert (push_line_ok);
    end
  end
`else
  a_flush_owner_sva :
  assert property (@(posedge clk) disable iff (!rst_n) fire |-> flush_ok && owner_ok && line_ok);
`endif

endmodule
