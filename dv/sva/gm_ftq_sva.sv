module gm_ftq_sva #(
    parameter integer FTQ_ENTRIES = 32,
    parameter integer FTQ_IDX_W   = 5,
    parameter integer FTQ_DIST_W  = 6
) (
    input logic clk,
    input logic rst_n,
    input logic gm_iag_adv_p0,
    input logic gm_ftq_room_p0,
    input logic gm_iag_ftq_wr_p0,
    input logic gm_iag_valid_p0,
    input logic [FTQ_IDX_W-1:0] gm_iag_ftq_idx_p0,
    input logic [FTQ_IDX_W-1:0] gm_iag_ftq_wr_idx_p0,
    input logic gm_ftq_wr_fresh,
    input logic gm_iag_rdr_valid,
    input logic [1:0] gm_iag_rdr_kind,
    input logic [FTQ_IDX_W-1:0] gm_iag_rdr_ftq_idx,
    input logic [FTQ_IDX_W-1:0] gm_iag_rdr_fetch_idx,
    input logic [3:0] gm_iag_rdr_fetch_offset,
    input logic [3:0] gm_iag_epoch,
    input logic gm_ftq_fetch_valid_f0,
    input logic gm_icache_fetch_ready_f0,
    input logic [FTQ_IDX_W-1:0] gm_ftq_fetch_idx_f0,
    input logic [3:0] gm_ftq_fetch_offset_f0,
    input logic [3:0] gm_ftq_fetch_epoch_f0,
    input logic [55:0] gm_ftq_fetch_pc_f0,
    input logic gm_ftq_pf_valid,
    input logic [1:0] gm_ftq_cmt_valid_q,
    input logic [2*FTQ_IDX_W-1:0] gm_ftq_cmt_idx_q,
    input logic gm_ftq_ser_commit,
    input logic [FTQ_IDX_W-1:0] gm_cfg_ser_ftq_idx,
    input logic [FTQ_IDX_W-1:0] gm_ftq_head_q,
    input logic [FTQ_ENTRIES-1:0] gm_ftq_ent_valid,
    input logic [FTQ_ENTRIES-1:0] gm_ftq_ent_renew,
    input logic [FTQ_DIST_W-1:0] gm_ftq_fdist_q,
    input logic [FTQ_DIST_W-1:0] gm_ftq_pdist_q,
    input logic [FTQ_DIST_W-1:0] gm_ftq_used,
    input logic [FTQ_IDX_W-1:0] gm_ftq_pptr_q,
    input logic [2:0] gm_ftq_pf_lines_q,
    input logic gm_ftq_p_behind,
    input logic [1:0] gm_ftq_trn_valid
);

  localparam logic [1:0] RDR_REFETCH = 2'd2;

  logic fire;
  logic rdr_free;
  logic [FTQ_IDX_W-1:0] rdr_age;
  logic [FTQ_IDX_W-1:0] cmt_idx0;
  logic [FTQ_IDX_W-1:0] cmt_idx1;
  logic [1:0] lanes;

  logic [FTQ_ENTRIES-1:0] seen_epoch;
  logic [FTQ_ENTRIES-1:0] seen_ever;
  logic have_last;
  logic [FTQ_IDX_W-1:0] last_idx;
  logic first_pending;
  logic [FTQ_IDX_W-1:0] first_idx;
  logic [3:0] first_offset;

  // a redirect cycle may fetch the restart block of that redirect
  assign fire = gm_ftq_fetch_valid_f0 && gm_icache_fetch_ready_f0;
  assign rdr_free = gm_iag_rdr_valid && (gm_iag_rdr_kind != RDR_REFETCH);
  assign rdr_age = gm_iag_rdr_ftq_idx - gm_ftq_head_q;
  assign cmt_idx0 = gm_ftq_cmt_idx_q[0+:FTQ_IDX_W];
  assign cmt_idx1 = gm_ftq_cmt_idx_q[FTQ_IDX_W+:FTQ_IDX_W];
  assign lanes = 2'(gm_ftq_cmt_valid_q[0]) + 2'(gm_ftq_cmt_valid_q[1]);

  // sizes
  initial begin
    assert ((FTQ_ENTRIES & (FTQ_ENTRIES - 1)) == 0 && FTQ_ENTRIES >= 8 && FTQ_ENTRIES <= 64)
    else $error("FTQ_ENTRIES must be a power of two in 8..64");
    assert (FTQ_ENTRIES == (1 << FTQ_IDX_W))
    else $error("FTQ_IDX_W must be log2 FTQ_ENTRIES");
  end

  // fetch history of the current epoch
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_epoch <= '0;
      seen_ever <= '0;
      have_last <= 1'b0;
      last_idx <= '0;
      first_pending <= 1'b1;
      first_idx <= '0;
      first_offset <= '0;
    end else begin
      for (int i = 0; i < FTQ_ENTRIES; i++) begin
        // the restart block fetched in a redirect cycle belongs to the new epoch, so it is
        // marked after the redirect has freed the squashed entries
        if ((gm_ftq_cmt_valid_q[0] && cmt_idx0 == FTQ_IDX_W'(i))
            || (gm_ftq_cmt_valid_q[1] && cmt_idx1 == FTQ_IDX_W'(i))
            || (gm_ftq_ser_commit && gm_cfg_ser_ftq_idx == FTQ_IDX_W'(i))) begin
          seen_ever[i]  <= 1'b0;
          seen_epoch[i] <= 1'b0;
        end else if (fire && gm_ftq_fetch_idx_f0 == FTQ_IDX_W'(i)) begin
          seen_ever[i]  <= 1'b1;
          seen_epoch[i] <= 1'b1;
        end else if (rdr_free && (FTQ_IDX_W'(i) - gm_ftq_head_q) > rdr_age) begin
          seen_ever[i]  <= 1'b0;
          seen_epoch[i] <= 1'b0;
        end else if (gm_iag_rdr_valid) begin
          seen_epoch[i] <= 1'b0;
        end
      end
      if (fire) begin
        have_last <= 1'b1;
        last_idx <= gm_ftq_fetch_idx_f0;
        first_pending <= 1'b0;
      end else if (gm_iag_rdr_valid) begin
        have_last <= 1'b0;
        first_pending <= 1'b1;
        first_idx <= gm_iag_rdr_fetch_idx;
        first_offset <= gm_iag_rdr_fetch_offset;
      end
    end
  end

  // allocation honours the reserve
  a_adv_room :
  assert property (@(posedge clk) disable iff (!rst_n) gm_iag_adv_p0 |-> gm_ftq_room_p0);

  // a block that waits in the final-selection register rewrites its own entry in every cycle,
  // and a refetch leaves it there because it does not touch the prediction side
  logic held_q;
  logic [FTQ_IDX_W-1:0] held_idx_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 1'b0;
      held_idx_q <= '0;
    end else begin
      // the corrected block of an early restart writes its own entry in the repair cycle
      held_q <= gm_iag_valid_p0 && !gm_iag_adv_p0 && (!rdr_free ||
          (gm_iag_ftq_wr_p0 && (gm_iag_ftq_wr_idx_p0 == gm_iag_ftq_idx_p0)));
      held_idx_q <= gm_iag_ftq_idx_p0;
    end
  end

  wire rewrite_held = held_q && gm_iag_valid_p0 && (gm_iag_ftq_idx_p0 == held_idx_q)
      && (gm_iag_ftq_wr_idx_p0 == gm_iag_ftq_idx_p0);

  a_fresh_write_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      gm_iag_ftq_wr_p0 && gm_ftq_wr_fresh && !rewrite_held |-> !gm_ftq_ent_valid[gm_iag_ftq_wr_idx_p0] ||
      gm_ftq_ent_renew[gm_iag_ftq_wr_idx_p0]);

  a_used_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(gm_ftq_used) <= FTQ_ENTRIES);

  // fetch: once per epoch, in allocation order, from the redirect point
  a_fetch_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && !gm_iag_rdr_valid |-> !seen_epoch[gm_ftq_fetch_idx_f0]);

  a_fetch_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && have_last && !gm_iag_rdr_valid |-> gm_ftq_fetch_idx_f0 == FTQ_IDX_W'(last_idx + 1));

  a_fetch_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && first_pending && !gm_iag_rdr_valid |-> (gm_ftq_fetch_idx_f0 == first_idx)
      && (gm_ftq_fetch_offset_f0 == first_offset));
  a_fetch_first_fast :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && gm_iag_rdr_valid |-> (gm_ftq_fetch_idx_f0 == gm_iag_rdr_fetch_idx)
      && (gm_ftq_fetch_offset_f0 == gm_iag_rdr_fetch_offset));

  a_fetch_offset :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && !first_pending && !gm_iag_rdr_valid |-> gm_ftq_fetch_offset_f0 == 4'd0);

  a_fetch_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
      gm_ftq_fetch_valid_f0 |-> gm_ftq_fetch_epoch_f0 == gm_iag_epoch);

  a_fetch_allocated :
  assert property (@(posedge clk) disable iff (!rst_n)
      gm_ftq_fetch_valid_f0 && !gm_iag_rdr_valid |-> gm_ftq_fdist_q < gm_ftq_used);

  // in a redirect cycle the occupancy already excludes the squashed entries, so the fetch
  // distance is checked only outside it, and a squashed request may be withdrawn
  a_fetch_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      !gm_iag_rdr_valid |-> gm_ftq_fdist_q <= gm_ftq_used);

  a_fetch_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      gm_ftq_fetch_valid_f0 && !gm_icache_fetch_ready_f0 && !gm_iag_rdr_valid
      |=> gm_iag_rdr_valid || (gm_ftq_fetch_valid_f0 && $stable(
      gm_ftq_fetch_idx_f0
  ) && $stable(
      gm_ftq_fetch_pc_f0
  )));

  // commit: in order from the head, only written and fetched blocks
  a_commit_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      gm_ftq_cmt_valid_q[0] |-> cmt_idx0 == gm_ftq_head_q);

  a_commit_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
      gm_ftq_cmt_valid_q[1] |-> gm_ftq_cmt_valid_q[0] && (cmt_idx1 == FTQ_IDX_W'(gm_ftq_head_q + 1)));

  a_commit_valid0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      gm_ftq_cmt_valid_q[0] |-> gm_ftq_ent_valid[cmt_idx0] && seen_ever[cmt_idx0]);

  a_commit_valid1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      gm_ftq_cmt_valid_q[1] |-> gm_ftq_ent_valid[cmt_idx1] && seen_ever[cmt_idx1]);

  a_commit_serial :
  assert property (@(posedge clk) disable iff (!rst_n)
      gm_ftq_ser_commit |-> (gm_cfg_ser_ftq_idx == FTQ_IDX_W'(gm_ftq_head_q + lanes))
      && seen_ever[gm_cfg_ser_ftq_idx]);

  a_commit_fetched :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(lanes) <= 32'(gm_ftq_fdist_q));

  a_train :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 gm_ftq_trn_valid == $past(
      gm_ftq_cmt_valid_q
  ));

  // prefetch stays ahead of fetch and inside the allocated range
  a_pf_lines :
  assert property (@(posedge clk) disable iff (!rst_n) gm_ftq_pf_lines_q <= 3'd4);

  a_pf_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      gm_ftq_pf_valid |-> (gm_ftq_pdist_q > gm_ftq_fdist_q) && (gm_ftq_pdist_q < gm_ftq_used)
      && gm_ftq_ent_valid[gm_ftq_pptr_q] && (gm_ftq_pf_lines_q < 3'd4));

  a_pf_behind :
  assert property (@(posedge clk) disable iff (!rst_n) gm_ftq_p_behind |-> gm_ftq_pf_lines_q == 3'd0);

endmodule

`default_nettype none
bind gm_ftq gm_ftq_sva #(
    .FTQ_ENTRIES(FTQ_ENTRIES),
    .FTQ_IDX_W  (FTQ_IDX_W),
    .FTQ_DIST_W (FTQ_DIST_W)
) u_gm_ftq_sva (
    .clk(clk),
    .rst_n(rst_n),
    .gm_iag_adv_p0(gm_iag_adv_p0),
    .gm_ftq_room_p0(gm_ftq_room_p0),
    .gm_iag_ftq_wr_p0(gm_iag_ftq_wr_p0),
    .gm_iag_valid_p0(gm_iag_valid_p0),
    .gm_iag_ftq_idx_p0(gm_iag_ftq_idx_p0),
    .gm_iag_ftq_wr_idx_p0(gm_iag_ftq_wr_idx_p0),
    .gm_ftq_wr_fresh(gm_ftq_wr_fresh),
    .gm_iag_rdr_valid(gm_iag_rdr_valid),
    .gm_iag_rdr_kind(gm_iag_rdr_kind),
    .gm_iag_rdr_ftq_idx(gm_iag_rdr_ftq_idx),
    .gm_iag_rdr_fetch_idx(gm_iag_rdr_fetch_idx),
    .gm_iag_rdr_fetch_offset(gm_iag_rdr_fetch_offset),
    .gm_iag_epoch(gm_iag_epoch),
    .gm_ftq_fetch_valid_f0(gm_ftq_fetch_valid_f0),
    .gm_icache_fetch_ready_f0(gm_icache_fetch_ready_f0),
    .gm_ftq_fetch_idx_f0(gm_ftq_fetch_idx_f0),
    .gm_ftq_fetch_offset_f0(gm_ftq_fetch_offset_f0),
    .gm_ftq_fetch_epoch_f0(gm_ftq_fetch_epoch_f0),
    .gm_ftq_fetch_pc_f0(gm_ftq_fetch_pc_f0),
    .gm_ftq_pf_valid(gm_ftq_pf_valid),
    .gm_ftq_cmt_valid_q(gm_ftq_cmt_valid_q),
    .gm_ftq_cmt_idx_q(gm_ftq_cmt_idx_q),
    .gm_ftq_ser_commit(gm_ftq_ser_commit),
    .gm_cfg_ser_ftq_idx(gm_cfg_ser_ftq_idx),
    .gm_ftq_head_q(gm_ftq_head_q),
    .gm_ftq_ent_valid(gm_ftq_ent_valid),
    .gm_ftq_ent_renew(gm_ftq_ent_renew),
    .gm_ftq_fdist_q(gm_ftq_fdist_q),
    .gm_ftq_pdist_q(gm_ftq_pdist_q),
    .gm_ftq_used(gm_ftq_used),
    .gm_ftq_pptr_q(gm_ftq_pptr_q),
    .gm_ftq_pf_lines_q(gm_ftq_pf_lines_q),
    .gm_ftq_p_behind(gm_ftq_p_behind),
    .gm_ftq_trn_valid(gm_ftq_trn_valid)
);
`default_nettype wire
