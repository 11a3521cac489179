module gm_ghm_sva (
    input logic clk,
    input logic rst_n,
    input logic gm_iag_adv_p0,
    input logic gm_iag_valid_p0,
    input logic gm_iag_entry_p0,
    input logic [6:0] gm_iag_ftq_idx_p0,
    input logic gm_iag_rdr_valid,
    input logic [1:0] gm_iag_rdr_kind,
    input logic [6:0] gm_iag_rdr_ftq_idx,
    input logic [1:0] gm_iag_hist_cnt_p0,
    input logic [1:0] gm_iag_rdr_hist_cnt,
    input logic gm_ghm_clear,
    input logic [63:0] gm_ghm_obs_hist,
    input logic [31:0] gm_ghm_obs_count,
    input logic gm_ghm_trn_drop
);

  parameter int FTQ_ENTRIES = 32;

  localparam logic [1:0] RDR_REFETCH = 2'd2;

  logic repair_in;
  assign repair_in = gm_iag_rdr_valid && (gm_iag_rdr_kind != RDR_REFETCH);

  // redirect and advance protocol
  a_hist_cnt_range :
  assert property (@(posedge clk) disable iff (!rst_n) gm_iag_adv_p0 |-> gm_iag_hist_cnt_p0 <= 2'd2);

  a_rdr_cnt_range :
  assert property (@(posedge clk) disable iff (!rst_n) repair_in |-> gm_iag_rdr_hist_cnt <= 2'd2);

  a_adv_valid :
  assert property (@(posedge clk) disable iff (!rst_n) gm_iag_adv_p0 |-> gm_iag_valid_p0);

  // a corrected block that entered final selection at the arbitration edge advances in the
  // repair cycle, and its bits go in on top of the repaired history
  c_adv_in_repair :
  cover property (@(posedge clk) disable iff (!rst_n) repair_in && gm_iag_adv_p0);

  a_no_adv_in_clear :
  assert property (@(posedge clk) disable iff (!rst_n) gm_ghm_clear |-> !gm_iag_adv_p0);

  // a repair names an entry whose checkpoint was taken since the last clear
  // The corrected block of an early restart advances in the repair cycle and takes its
  // checkpoint there, as every advance does. A block still in the register, a fault block
  // included, is restored from the live state and takes its checkpoint in the repair cycle.
  logic [63:0] written_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
    end else begin
      if (gm_ghm_clear) begin
        written_q <= '0;
      end else if (gm_iag_adv_p0 && gm_iag_valid_p0) begin
        written_q[gm_iag_ftq_idx_p0[5:0]] <= 1'b1;
      end else if (repair_in && gm_iag_entry_p0 && gm_iag_ftq_idx_p0 == gm_iag_rdr_ftq_idx) begin
        written_q[gm_iag_ftq_idx_p0[5:0]] <= 1'b1;
      end
    end
  end

  a_ckpt_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      repair_in && !gm_ghm_clear |-> written_q[gm_iag_rdr_ftq_idx[5:0]]
      || (gm_iag_entry_p0 && gm_iag_ftq_idx_p0 == gm_iag_rdr_ftq_idx));

  a_ftq_idx_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      repair_in |-> 32'(gm_iag_rdr_ftq_idx) < FTQ_ENTRIES);

  // observation points
  logic clear_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q <= 1'b0;
    end else begin
      clear_q <= gm_ghm_clear;
    end
  end

  a_clear_empties :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear_q |-> gm_ghm_obs_count == 32'd0 && gm_ghm_obs_hist == 64'd0);

  a_newest_bits_real :
  assert property (@(posedge clk) disable iff (!rst_n)
      gm_ghm_obs_count < 32'd64 |-> (gm_ghm_obs_hist >> gm_ghm_obs_count) == 64'd0);

  // count and newest bits move only by an advance, a repair or a clear
  logic step_q;
  logic [31:0] count_q;
  logic [63:0] hist_q;
  logic [31:0] expect_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q   <= 1'b1;
      count_q  <= '0;
      hist_q   <= '0;
      expect_q <= '0;
    end else begin
      step_q   <= repair_in || gm_ghm_clear || gm_ghm_obs_count[31];
      count_q  <= gm_ghm_obs_count;
      hist_q   <= gm_ghm_obs_hist;
      expect_q <= gm_ghm_obs_count + (gm_iag_adv_p0 ? 32'(gm_iag_hist_cnt_p0) : 32'd0);
    end
  end

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) !step_q |-> gm_ghm_obs_count == expect_q);

  a_hist_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      !step_q && gm_ghm_obs_count == count_q |-> gm_ghm_obs_hist == hist_q);

  a_drop_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(gm_ghm_trn_drop));

endmodule

module gm_ghm_hist_sva (
    input logic clk,
    input logic rst_n,
    input logic [9:0] gm_ghm_head_q,
    input logic [31:0] gm_ghm_count_q,
    input logic gm_ghm_repair,
    input logic gm_ghm_adv,
    input logic [1:0] gm_ghm_ins_cnt
);

  a_head_tracks_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      !gm_ghm_count_q[31] |-> gm_ghm_head_q == gm_ghm_count_q[9:0]);

  // a repair and an advance in one cycle insert in two steps
  c_repair_and_advance :
  cover property (@(posedge clk) disable iff (!rst_n) gm_ghm_repair && gm_ghm_adv);

  a_advance_two_bits :
  assert property (@(posedge clk) disable iff (!rst_n) gm_ghm_adv |-> gm_ghm_ins_cnt <= 2'd2);

endmodule

module gm_ghm_trnq_sva (
    input logic clk,
    input logic rst_n,
    input logic [1:0] gm_ftq_trn_valid,
    input logic [10:0] gm_cfg_flush,
    input logic gm_ghm_policy_change_t,
    input logic [4:0] gm_ghm_trn_valid_t,
    input logic [4:0] gm_ghm_trn_ready_t,
    input logic [4:0] gm_ghm_discard_t,
    input logic gm_ghm_accept0_t,
    input logic gm_ghm_accept1_t,
    input logic [1:0] gm_ghm_drops_t,
    input logic [4:0] gm_ghm_head_t_q,
    input logic [4:0] gm_ghm_tail_t_q,
    input logic [24:0] gm_ghm_read_t_q,
    input logic gm_ghm_trn_urgent
);

  localparam int DEPTH = 16;
  localparam int TABLES = 5;
  localparam int TABLE_LP = 4;
  localparam int FL_LP = 9;

  logic [4:0] used;
  assign used = gm_ghm_tail_t_q - gm_ghm_head_t_q;

  // queue bounds
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) used <= 5'(DEPTH));

  a_urgent :
  assert property (@(posedge clk) disable iff (!rst_n) used > 5'(DEPTH / 2) |-> gm_ghm_trn_urgent);
  a_urgent_needs_records :
  assert property (@(posedge clk) disable iff (!rst_n) gm_ghm_trn_urgent |-> used != 5'd0);

  a_drop_only_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      gm_ghm_drops_t != 2'd0 |->
      used == 5'(DEPTH) || (used == 5'(DEPTH - 1) && gm_ftq_trn_valid == 2'b11));

  a_accept_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      gm_ftq_trn_valid == 2'b11 && gm_ghm_accept1_t |-> gm_ghm_accept0_t);

  // sequence number of every queued record
  logic [31:0] seq_q[DEPTH];
  logic [31:0] next_seq_q;
  logic [31:0] last_q[TABLES];
  logic [TABLES-1:0] any_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_seq_q <= 32'd1;
      any_q <= '0;
    end else begin
      if (gm_ghm_accept0_t) begin
        seq_q[gm_ghm_tail_t_q[3:0]] <= next_seq_q;
      end
      if (gm_ghm_accept1_t) begin
        seq_q[gm_ghm_tail_t_q[3:0]+4'(gm_ghm_accept0_t)] <= next_seq_q + 32'(gm_ghm_accept0_t);
      end
      next_seq_q <= next_seq_q + 32'(gm_ghm_accept0_t) + 32'(gm_ghm_accept1_t);
      for (int t = 0; t < TABLES; t++) begin
        if (gm_ghm_trn_valid_t[t] && gm_ghm_trn_ready_t[t]) begin
          last_q[t] <= seq_q[gm_ghm_read_t_q[t*5+:4]];
          any_q[t]  <= 1'b1;
        end
      end
    end
  end

  // per-table pointers and handshakes
  for (genvar t = 0; t < TABLES; t++) begin : g_table
    logic [4:0] read;
    logic take;
    logic take_q;
    logic discard_q;
    logic [4:0] read_q;
    logic [4:0] tail_next;

    assign read = gm_ghm_read_t_q[t*5+:5];
    assign take = gm_ghm_trn_valid_t[t] && gm_ghm_trn_ready_t[t];
    assign tail_next = gm_ghm_tail_t_q + 5'(gm_ghm_accept0_t) + 5'(gm_ghm_accept1_t);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        take_q <= 1'b0;
        discard_q <= 1'b0;
        read_q <= '0;
      end else begin
        take_q <= take;
        discard_q <= gm_ghm_discard_t[t];
        read_q <= gm_ghm_discard_t[t] ? tail_next : read;
      end
    end

    a_read_in_window :
    assert property (@(posedge clk) disable iff (!rst_n) 5'(read - gm_ghm_head_t_q) <= used);

    a_valid_when_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        gm_ghm_trn_valid_t[t] |-> read != gm_ghm_tail_t_q);

    a_progress :
    assert property (@(posedge clk) disable iff (!rst_n)
        read != gm_ghm_tail_t_q && !gm_ghm_discard_t[t] |-> gm_ghm_trn_valid_t[t]);

    a_discard_hides :
    assert property (@(posedge clk) disable iff (!rst_n)
        gm_ghm_discard_t[t] |-> !gm_ghm_trn_valid_t[t]);

    // one step per hand-over, none without, and a flush skips to the tail
    a_read_step :
    assert property (@(posedge clk) disable iff (!rst_n)
        read == 5'(read_q + ((take_q && !discard_q) ? 5'd1 : 5'd0)));

    // strictly rising sequence numbers: nothing handed twice, nothing out of order
    a_order_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        take && any_q[t] |-> seq_q[read[3:0]] > last_q[t]);

    a_valid_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(gm_ghm_trn_valid_t[t]));
  end

  // the loop predictor discards in the cycle of its flush or a policy change and in the next
  a_lp_flush_discards :
  assert property (@(posedge clk) disable iff (!rst_n)
      gm_cfg_flush[FL_LP] || gm_ghm_policy_change_t |-> gm_ghm_discard_t[TABLE_LP]);

  a_lp_flush_discards_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      gm_cfg_flush[FL_LP] || gm_ghm_policy_change_t |=> gm_ghm_discard_t[TABLE_LP]);

  a_lp_discard_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      gm_ghm_discard_t[TABLE_LP] |->
      gm_cfg_flush[FL_LP] || gm_ghm_policy_change_t ||
      $past(gm_cfg_flush[FL_LP] || gm_ghm_policy_change_t));

endmodule

`default_nettype none
bind gm_ghm gm_ghm_sva #(
    .FTQ_ENTRIES(FTQ_ENTRIES)
) u_gm_ghm_sva (
    .clk(clk),
    .rst_n(rst_n),
    .gm_iag_adv_p0(gm_iag_adv_p0),
    .gm_iag_valid_p0(gm_iag_valid_p0),
    .gm_iag_entry_p0(gm_iag_entry_p0),
    .gm_iag_ftq_idx_p0(7'(gm_iag_ftq_idx_p0)),
    .gm_iag_rdr_valid(gm_iag_rdr_valid),
    .gm_iag_rdr_kind(gm_iag_rdr_kind),
    .gm_iag_rdr_ftq_idx(7'(gm_iag_rdr_ftq_idx)),
    .gm_iag_hist_cnt_p0(gm_iag_hist_cnt_p0),
    .gm_iag_rdr_hist_cnt(gm_iag_rdr_hist_cnt),
    .gm_ghm_clear(gm_cfg_flush[8]),
    .gm_ghm_obs_hist(gm_ghm_obs_hist),
    .gm_ghm_obs_count(gm_ghm_obs_count),
    .gm_ghm_trn_drop(gm_ghm_trn_drop)
);

bind gm_ghm_hist gm_ghm_hist_sva u_gm_ghm_hist_sva (
    .clk(clk),
    .rst_n(rst_n),
    .gm_ghm_head_q(gm_ghm_head_q),
    .gm_ghm_count_q(gm_ghm_count_q),
    .gm_ghm_repair(gm_ghm_repair),
    .gm_ghm_adv(gm_ghm_adv),
    .gm_ghm_ins_cnt(gm_ghm_adv ? gm_iag_hist_cnt_p0 : 2'd0)
);

bind gm_ghm_trnq gm_ghm_trnq_sva u_gm_ghm_trnq_sva (
    .clk(clk),
    .rst_n(rst_n),
    .gm_ftq_trn_valid(gm_ftq_trn_valid),
    .gm_cfg_flush(gm_cfg_flush),
    .gm_ghm_policy_change_t(gm_ghm_policy_change_t),
    .gm_ghm_trn_valid_t(gm_ghm_trn_valid_t),
    .gm_ghm_trn_ready_t(gm_ghm_trn_ready_t),
    .gm_ghm_discard_t(gm_ghm_discard_t),
    .gm_ghm_accept0_t(gm_ghm_accept0_t),
    .gm_ghm_accept1_t(gm_ghm_accept1_t),
    .gm_ghm_drops_t(gm_ghm_drops_t),
    .gm_ghm_head_t_q(gm_ghm_head_t_q),
    .gm_ghm_tail_t_q(gm_ghm_tail_t_q),
    .gm_ghm_read_t_q(gm_ghm_read_t_q),
    .gm_ghm_trn_urgent(gm_ghm_trn_urgent)
);
`default_nettype wire
