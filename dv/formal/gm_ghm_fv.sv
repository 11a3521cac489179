module gm_ghm_fv (
    input logic clk,
    input logic rst_n,
    input logic [1:0] trn_valid,
    input logic [2047:0] trn_payload,
    input logic [10:0] flush,
    input logic policy,
    input logic [4:0] ready
);

  `include "gm_defs.vh"

  localparam integer TABLES = 5;
  localparam integer DEPTH = 16;
  localparam integer SEQ_W = 5;

`ifdef FORMAL
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) assume (rst_n == started);
`endif

  // reference queue: accepted records are numbered in commit order, and each table counts the
  // records accepted since its last flush
  logic [SEQ_W-1:0] tail_q;
  logic [SEQ_W-1:0] expect_q[TABLES];
  logic [SEQ_W-1:0] since_q[TABLES];
  logic [SEQ_W-1:0] used;
  logic policy_q;
  logic [15:0] owed_q;
  logic pulse_q;

  always @(*) begin
    used = '0;
    for (int t = 0; t < TABLES; t++) begin
      if (SEQ_W'(tail_q - expect_q[t]) > used) begin
        used = SEQ_W'(tail_q - expect_q[t]);
      end
    end
  end

  logic accept0;
  logic accept1;
  logic [1:0] drops;
  logic [SEQ_W-1:0] stamp0;
  logic [SEQ_W-1:0] stamp1;
  logic [SEQ_W-1:0] tail_next;

  assign accept0 = trn_valid[0] && (used < SEQ_W'(DEPTH));
  assign accept1 = trn_valid[1] && (used + SEQ_W'(trn_valid[0]) < SEQ_W'(DEPTH));
  assign drops = 2'(trn_valid[0] && !accept0) + 2'(trn_valid[1] && !accept1);
  assign tail_next = tail_q + SEQ_W'(accept0) + SEQ_W'(accept1);

  // a dropped record carries a number outside the window, so storing it would show
  assign stamp0 = accept0 ? tail_q : SEQ_W'(tail_q + DEPTH);
  assign stamp1 = accept1 ? SEQ_W'(tail_q + accept0) : SEQ_W'(tail_q + DEPTH + 1);

  logic [2*GM_TR_W-1:0] trn_rec;
  always @(*) begin
    trn_rec = {trn_payload[2*GM_TR_W-1:GM_TR_W], trn_payload[GM_TR_W-1:0]};
    trn_rec[SEQ_W-1:0] = stamp0;
    trn_rec[GM_TR_W+:SEQ_W] = stamp1;
  end

  // records that reach the queue in the cycle after a flush were committed with its serializing
  // commit, so they are discarded too
  logic [TABLES-1:0] flushed;
  logic [TABLES-1:0] flushed_q;
  logic [TABLES-1:0] discard;
  logic policy_change;
  assign policy_change = policy != policy_q;
  assign flushed[0] = flush[GM_FL_BIM] || flush[GM_FL_TAGE] || policy_change;
  assign flushed[1] = flush[GM_FL_BTB] || policy_change;
  assign flushed[2] = flush[GM_FL_IJP];
  assign flushed[3] = flush[GM_FL_DIP] || policy_change;
  assign flushed[4] = flush[GM_FL_LP] || policy_change;
  assign discard = flushed | flushed_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) flushed_q <= '0;
    else flushed_q <= flushed;
  end

  logic [TABLES-1:0] valid;
  logic [TABLES*GM_TR_W-1:0] rec;
  logic drop;

  gm_ghm_trnq dut (
      .clk(clk),
      .rst_n(rst_n),
      .gm_ftq_trn_valid(trn_valid),
      .gm_ftq_trn_rec(trn_rec),
      .gm_cfg_flush(flush),
      .gm_cfg_policy(policy),
      .gm_ghm_trn_valid_t(valid),
      .gm_ghm_trn_rec_t(rec),
      .gm_ghm_trn_ready_t(ready),
      .gm_ghm_trn_urgent(),
      .gm_ghm_trn_drop(drop)
  );

  logic [TABLES-1:0] take;
  logic [SEQ_W-1:0] seen[TABLES];
  always @(*) begin
    for (int t = 0; t < TABLES; t++) begin
      take[t] = valid[t] && ready[t];
      seen[t] = rec[t*GM_TR_W+:SEQ_W];
    end
  end

  logic [16:0] owed;
  assign owed = 17'(owed_q) + 17'(drops);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q <= '0;
      policy_q <= GM_POLICY_BYPASS1;
      owed_q <= '0;
      pulse_q <= 1'b0;
      for (int t = 0; t < TABLES; t++) begin
        expect_q[t] <= '0;
        since_q[t] <= '0;
      end
    end else begin
      tail_q <= tail_next;
      policy_q <= policy;
      pulse_q <= owed != '0;
      owed_q <= (owed == '0) ? '0 : (owed[16] ? 16'hffff : owed[15:0] - 1'b1);
      for (int t = 0; t < TABLES; t++) begin
        if (discard[t]) begin
          expect_q[t] <= tail_next;
          since_q[t] <= '0;
        end else begin
          if (take[t]) begin
            expect_q[t] <= expect_q[t] + 1'b1;
          end
          since_q[t] <= (since_q[t] + SEQ_W'(accept0) + SEQ_W'(accept1) > SEQ_W'(DEPTH)) ? SEQ_W'(DEPTH) :
              since_q[t] + SEQ_W'(accept0) + SEQ_W'(accept1);
        end
      end
    end
  end

  logic [TABLES-1:0] in_order;
  logic [TABLES-1:0] offered;
  logic [TABLES-1:0] after_flush;
  always @(*) begin
    for (int t = 0; t < TABLES; t++) begin
      in_order[t] = !take[t] || (seen[t] == expect_q[t]);
      offered[t] = valid[t] == ((expect_q[t] != tail_q) && !discard[t]);
      after_flush[t] = !take[t] || ((seen[t] != tail_q) && (SEQ_W'(tail_q - seen[t]) <= since_q[t]));
    end
  end

  // queued records keep their numbers
  logic [TABLES*SEQ_W-1:0] expect_all;
  logic [TABLES-1:0] behind;
  always @(*) begin
    for (int t = 0; t < TABLES; t++) begin
      expect_all[t*SEQ_W+:SEQ_W] = expect_q[t];
      behind[t] = SEQ_W'(tail_q - expect_q[t]) <= since_q[t];
    end
  end

  logic [DEPTH-1:0] stored;
  always @(*) begin
    for (int k = 0; k < DEPTH; k++) begin
      stored[k] = (SEQ_W'(4'(k - (tail_q - used))) >= used) ||
          (dut.gm_ghm_entries_t[k][SEQ_W-1:0] == SEQ_W'(tail_q - used + 4'(k - (tail_q - used))));
    end
  end

`ifdef FORMAL
  always @(*) begin
    if (rst_n) begin
      a_order: assert (&in_order);
      a_offer: assert (&offered);
      a_flush: assert (&after_flush);
      a_drop: assert (drop == pulse_q);
      h_window: assert (used <= SEQ_W'(DEPTH));
      h_tail: assert (dut.gm_ghm_tail_t_q == tail_q);
      h_read: assert (dut.gm_ghm_read_t_q == expect_all);
      h_head: assert (dut.gm_ghm_head_t_q == SEQ_W'(tail_q - used));
      h_debt: assert ((dut.gm_ghm_debt_t_q == owed_q) && (dut.gm_ghm_drop_t_q == pulse_q));
      h_policy: assert (dut.gm_ghm_policy_t_q == policy_q);
      h_flushed: assert (dut.gm_ghm_flush_t_q == flushed_q);
      h_stamps: assert (&stored);
      h_since: assert (&behind);
    end
  end
`else
  a_order_sva : assert property (@(posedge clk) disable iff (!rst_n) &in_order);
  a_offer_sva : assert property (@(posedge clk) disable iff (!rst_n) &offered);
  a_flush_sva : assert property (@(posedge clk) disable iff (!rst_n) &after_flush);
  a_drop_sva : assert property (@(posedge clk) disable iff (!rst_n) drop == pulse_q);
`endif

endmodule
