module gm_ftq_fv (
    input logic clk,
    input logic rst_n,
    input logic block_req,
    input logic adv_req,
    input logic rdr_req,
    input logic [1:0] rdr_pick,
    input logic serial_req,
    input logic [2:0] rdr_m,
    input logic rdr_rest,
    input logic fast_req,
    input logic [3:0] rdr_offset,
    input logic fetch_ready,
    input logic [1:0] cmt_req,
    input logic [55:0] block_pc,
    input logic [2047:0] block_rec,
    input logic pf_ready,
    input logic [2:0] rd_idx,
    input logic [2:0] al_rd_idx,
    input logic pd_valid,
    input logic [2:0] pd_idx,
    input logic [20:0] pd_dinfo,
    input logic [55:0] pd_target0,
    input logic [55:0] pd_target1,
    input logic pd_straddle_valid,
    input logic [15:0] pd_straddle_hw,
    input logic [1:0] res_valid,
    input logic [5:0] res_idx,
    input logic [7:0] res_offset,
    input logic [1:0] res_slot,
    input logic [3:0] res_kind,
    input logic [1:0] res_taken,
    input logic [127:0] res_target
);

  `include "gm_defs.vh"

  localparam integer N = 8;
  localparam integer W = 3;

`ifdef GM_FV_ROOM
`define GM_FV_OCCUPANCY
`endif
`ifdef GM_FV_FETCH_ALLOCATED
`define GM_FV_OCCUPANCY
`endif



  // reset in the first cycle only
`ifdef FORMAL
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) assume (rst_n == started);
`endif

  // prediction side: one block register and the next index to allocate
  logic iag_valid_q;
  logic [W-1:0] iag_idx_q;
  logic [GM_EPOCH_W-1:0] epoch_q;
  logic [W-1:0] alloc_idx;
  logic adv;
  logic room;
  logic [W-1:0] head;

  // reference state
  logic [N-1:0] ref_alloc_q;
  logic [N-1:0] ref_written_q;
  logic [N-1:0] ref_fetched_q;
  logic [N-1:0] seen_epoch_q;
  logic [W-1:0] ref_head_q;
  logic [1:0] cmt_q;
  logic [W-1:0] expect_idx_q;
  logic [3:0] expect_offset_q;
  logic first_q;

  // redirect of a fetched entry that the back end has not committed, or a mispredict that ends
  // the youngest block committed in the same cycle
  logic [W-1:0] port_head;
  logic serial;
  logic meet;
  logic [W-1:0] m;
  logic [W-1:0] m_age;
  logic [W-1:0] m_next;
  logic rdr_valid;
  logic [1:0] rdr_kind;
  logic rdr_free;
  logic [W-1:0] rdr_fetch_idx;
  logic [3:0] rdr_fetch_offset;
  logic x_free;
  logic [W:0] pending;

  assign port_head = ref_head_q + W'(cmt_q[0]) + W'(cmt_q[1]);
  assign m_age = m - port_head;
  assign m_next = m + 1'b1;
  assign pending = (W + 1)'($countones(ref_alloc_q)) - (W + 1)'(cmt_q[0]) - (W + 1)'(cmt_q[1]);
  // a serializing commit names the oldest uncommitted block once it has left the register
  assign serial = serial_req && ref_fetched_q[port_head] && (pending != '0) &&
      !(iag_valid_q && (iag_idx_q == port_head));
  assign m = serial ? port_head : rdr_m;
  assign rdr_kind = serial ? GM_RDR_SERIAL : (rdr_pick == 2'd0) ? GM_RDR_REFETCH :
      (rdr_pick == 2'd1) ? GM_RDR_MISFETCH : GM_RDR_MISPRED;
  assign meet = rdr_req && !serial && rdr_pick[1] && !rdr_rest && (cmt_q != 2'b00) &&
      (rdr_m == W'(port_head - 1'b1)) && ref_fetched_q[rdr_m];
  assign rdr_valid = serial || meet || (rdr_req && ref_fetched_q[rdr_m] && ((W + 1)'(m_age) < pending));
  assign rdr_free = rdr_valid && (rdr_kind != GM_RDR_REFETCH);
  assign rdr_fetch_idx = ((rdr_kind == GM_RDR_REFETCH) || (rdr_rest && !serial)) ? m : m_next;
  assign rdr_fetch_offset = ((rdr_kind == GM_RDR_REFETCH) || (rdr_rest && !serial)) ? rdr_offset : 4'd0;
  assign x_free = m_next != head;

  assign adv = adv_req && iag_valid_q && room && !rdr_valid;
  assign alloc_idx = rdr_free ? (x_free ? W'(m + 2'd2) : m_next) :
      iag_valid_q ? W'(iag_idx_q + 1'b1) : iag_idx_q;

  logic wr;
  logic [W-1:0] wr_idx;
  assign wr = rdr_free || iag_valid_q;
  assign wr_idx = rdr_free ? m : iag_idx_q;

  // back end commits fetched blocks that have left the final-selection register, in order, and
  // never a block younger than a redirect
  logic [1:0] cmt_valid;
  logic [W-1:0] cmt_idx0;
  logic [W-1:0] cmt_idx1;
  logic [W:0] rdr_limit;

  assign cmt_idx0 = port_head;
  assign cmt_idx1 = port_head + 1'b1;
  assign rdr_limit = (serial || meet) ? (W + 1)'(0) : rdr_valid ? (W + 1)'(m_age) + 1'b1 : pending;
  assign cmt_valid[0] = cmt_req[0] && ref_fetched_q[cmt_idx0] && ((W + 1)'(0) < rdr_limit) &&
      !(iag_valid_q && (iag_idx_q == cmt_idx0));
  assign cmt_valid[1] = cmt_req[1] && cmt_valid[0] && ref_fetched_q[cmt_idx1] &&
      ((W + 1)'(1) < rdr_limit) && !(iag_valid_q && (iag_idx_q == cmt_idx1));

  // in a redirect cycle the cache takes only the restart block, which is offered when its entry
  // is the named one or is free, and never for a misfetch
  logic fast_valid;
  assign fast_valid = rdr_valid && fast_req && (rdr_kind != GM_RDR_MISFETCH) &&
      ((rdr_fetch_idx == m) || x_free);

  logic fetch_valid;
  logic [W-1:0] fetch_idx;
  logic [3:0] fetch_offset;
  logic [GM_EPOCH_W-1:0] fetch_epoch;
  logic ready;
  logic fire;
  assign ready = fetch_ready;
  assign fire = fetch_valid && ready;

  logic [GM_FR_W-1:0] rec;
  always @(*) begin
    rec = block_rec[GM_FR_W-1:0];
    rec[GM_FR_PC_LSB+:GM_VA_W] = block_pc;
  end

  gm_ftq #(
      .FTQ_ENTRIES(N),
      .FTQ_IDX_W  (W)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .gm_iag_adv_p0(adv),
      .gm_iag_valid_p0(iag_valid_q),
      .gm_iag_pc_p0(block_pc),
      .gm_iag_ftq_idx_p0(iag_idx_q),
      .gm_iag_rdr_valid(rdr_valid),
      .gm_iag_rdr_kind(rdr_kind),
      .gm_iag_rdr_ftq_idx(m),
      .gm_iag_rdr_slot(1'b0),
      .gm_iag_rdr_offset(rdr_offset),
      .gm_iag_rdr_cold(1'b0),
      .gm_iag_ftq_wr_p0(wr),
      .gm_iag_ftq_wr_idx_p0(wr_idx),
      .gm_iag_ftq_rec_p0(rec),
      .gm_iag_alloc_idx(alloc_idx),
      .gm_iag_rdr_fetch_idx(rdr_fetch_idx),
      .gm_iag_rdr_fetch_offset(rdr_fetch_offset),
      .gm_iag_epoch(epoch_q),
      .gm_iag_fast_valid(fast_valid),
      .gm_iag_fast_pc(block_pc),
      .gm_iag_sq_valid(1'b0),
      .gm_iag_sq_kind(GM_RDR_SERIAL),
      .gm_iag_sq_ftq_idx({W{1'b0}}),
      .gm_ftq_room_p0(room),
      .gm_ftq_head_idx(head),
      .gm_iag_ftq_rd_idx(rd_idx),
      .gm_ftq_rd_rec(),
      .gm_ftq_rd_fix_dinfo(),
      .gm_ftq_rd_fix_target0(),
      .gm_ftq_rd_fix_target1(),
      .gm_ftq_rd_fix_dir_valid(),
      .gm_ftq_rd_res_taken(),
      .gm_ftq_rd_res_valid(),
      .gm_ftq_fetch_valid_f0(fetch_valid),
      .gm_ftq_fetch_pc_f0(),
      .gm_ftq_fetch_idx_f0(fetch_idx),
      .gm_ftq_fetch_offset_f0(fetch_offset),
      .gm_ftq_fetch_epoch_f0(fetch_epoch),
      .gm_ftq_fetch_fault_f0(),
      .gm_icache_fetch_ready_f0(ready),
      .gm_ftq_pf_valid(),
      .gm_ftq_pf_pc(),
      .gm_icache_pf_ready(pf_ready),
      .gm_align_ftq_rd_idx(al_rd_idx),
      .gm_ftq_al_rec(),
      .gm_ftq_al_straddle_valid(),
      .gm_ftq_al_straddle_hw(),
      .gm_ftq_al_settled(),
      .gm_align_pd_valid(pd_valid),
      .gm_align_pd_idx(pd_idx),
      .gm_align_pd_dinfo(pd_dinfo),
      .gm_align_pd_target0(pd_target0),
      .gm_align_pd_target1(pd_target1),
      .gm_align_pd_straddle_valid(pd_straddle_valid),
      .gm_align_pd_straddle_hw(pd_straddle_hw),
      .gm_ifu_res_valid(res_valid),
      .gm_ifu_res_ftq_idx(res_idx),
      .gm_ifu_res_offset(res_offset),
      .gm_ifu_res_slot(res_slot),
      .gm_ifu_res_kind(res_kind),
      .gm_ifu_res_taken(res_taken),
      .gm_ifu_res_target(res_target),
      .gm_ftq_res_pc(),
      .gm_ifu_cmt_valid(cmt_valid),
      .gm_ifu_cmt_ftq_idx({cmt_idx1, cmt_idx0}),
      .gm_ifu_cmt_count(10'd0),
      .gm_cfg_ser_req(serial),
      .gm_cfg_ser_ftq_idx(m),
      .gm_iag_ser_accept(serial),
      .gm_ftq_trn_valid(),
      .gm_ftq_trn_rec()
  );

  // releases seen by the reference: flopped commits and squashes younger than a redirect
  logic [N-1:0] freed;
  logic [N-1:0] squash;
  logic [N-1:0] younger;
  always @(*) begin
    for (int i = 0; i < N; i++) begin
      younger[i] = W'(W'(i) - ref_head_q) > W'(m - ref_head_q);
      squash[i] = rdr_free && younger[i];
      freed[i] = (cmt_q[0] && (W'(i) == ref_head_q)) ||
          (cmt_q[1] && (W'(i) == W'(ref_head_q + 1'b1))) || squash[i] || (serial && (W'(i) == m));
    end
  end

  // prediction side and reference update
  logic iag_valid_next;
  logic [W-1:0] iag_idx_next;
  always @(*) begin
    iag_valid_next = iag_valid_q;
    iag_idx_next = iag_idx_q;
    if (rdr_free) begin
      iag_valid_next = x_free;
      iag_idx_next = m_next;
    end else if (adv) begin
      iag_idx_next = iag_idx_q + 1'b1;
    end else if (!iag_valid_q && block_req && !ref_alloc_q[iag_idx_q]) begin
      iag_valid_next = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iag_valid_q <= 1'b0;
      iag_idx_q <= '0;
      epoch_q <= '0;
      ref_alloc_q <= '0;
      ref_written_q <= '0;
      ref_fetched_q <= '0;
      seen_epoch_q <= '0;
      ref_head_q <= '0;
      cmt_q <= '0;
      expect_idx_q <= '0;
      expect_offset_q <= '0;
      first_q <= 1'b1;
    end else begin
      iag_valid_q <= iag_valid_next;
      iag_idx_q <= iag_idx_next;
      if (rdr_valid) begin
        epoch_q <= epoch_q + 1'b1;
      end
      cmt_q <= cmt_valid;
      ref_head_q <= ref_head_q + W'(cmt_q[0]) + W'(cmt_q[1]) + W'(serial);
      for (int i = 0; i < N; i++) begin
        ref_alloc_q[i] <= (ref_alloc_q[i] && !freed[i]) || (iag_valid_next && (iag_idx_next == W'(i)));
        if (freed[i]) begin
          ref_written_q[i] <= 1'b0;
        end else if (wr && (wr_idx == W'(i))) begin
          ref_written_q[i] <= 1'b1;
        end
        // the restart block fetched in a redirect cycle enters the entry that redirect frees
        if (freed[i] && !squash[i]) begin
          ref_fetched_q[i] <= 1'b0;
        end else if (fire && (fetch_idx == W'(i))) begin
          ref_fetched_q[i] <= 1'b1;
        end else if (squash[i] || (rdr_valid && (younger[i] || ((W'(i) == m) && (rdr_fetch_idx == m))))) begin
          ref_fetched_q[i] <= 1'b0;
        end
        // the entry fetched in a redirect cycle is behind the fetch point, so it is not marked
        if (rdr_valid || freed[i]) begin
          seen_epoch_q[i] <= 1'b0;
        end else if (fire && (fetch_idx == W'(i))) begin
          seen_epoch_q[i] <= 1'b1;
        end
      end
      if (rdr_valid) begin
        expect_idx_q <= rdr_fetch_idx + W'(fire);
        expect_offset_q <= fire ? 4'd0 : rdr_fetch_offset;
        first_q <= !fire;
      end else if (fire) begin
        expect_idx_q <= expect_idx_q + 1'b1;
        expect_offset_q <= 4'd0;
        first_q <= 1'b0;
      end
    end
  end

  // entry valid bits fall only where the reference releases an entry
  logic [N-1:0] valid_prev_q;
  logic [N-1:0] freed_prev_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_prev_q <= '0;
      freed_prev_q <= '0;
    end else begin
      valid_prev_q <= dut.gm_ftq_ent_valid;
      freed_prev_q <= freed;
    end
  end

  logic [W:0] free_entries;
  assign free_entries = (W + 1)'(N) - (W + 1)'($countones(ref_alloc_q));

  // allocated entries form one run from the head
  logic [W:0] alloc_count;
  logic [N-1:0] alloc_range;
  assign alloc_count = (W + 1)'($countones(ref_alloc_q));
  always @(*) begin
    for (int i = 0; i < N; i++) begin
      alloc_range[i] = ref_alloc_q[i] == ((W + 1)'(W'(W'(i) - ref_head_q)) < alloc_count);
    end
  end

  // distance of the fetch point from the head, one full turn after a redirect that found no
  // free entry while its own entry stays in use
  logic [W-1:0] head_after;
  logic [W:0] fetch_dist_q;
  assign head_after = port_head + W'(serial);
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_dist_q <= '0;
    end else if (rdr_valid) begin
      fetch_dist_q <= {rdr_free && !serial && !meet && (rdr_fetch_idx != m) && (rdr_fetch_idx == head_after),
                       W'(rdr_fetch_idx - head_after)} + (W + 1)'(fire);
    end else begin
      fetch_dist_q <= fetch_dist_q + (W + 1)'(fire) - (W + 1)'(cmt_q[0]) - (W + 1)'(cmt_q[1]);
    end
  end

  // the block at the fetch point is offered whenever it is allocated and written
  logic live_due;
  assign live_due = !rdr_valid && (fetch_dist_q < alloc_count) &&
      (ref_written_q[expect_idx_q] || (iag_valid_q && (iag_idx_q == expect_idx_q)));

  logic in_block;
  assign in_block = iag_valid_q && (iag_idx_q == fetch_idx);

`ifdef FORMAL
  always @(*) begin
    if (rst_n) begin
      // fetch order within an epoch
      a_fetch_order: assert (!fire || (rdr_valid ? ((fetch_idx == rdr_fetch_idx) &&
                                                    (fetch_offset == rdr_fetch_offset)) :
                                                   ((fetch_idx == expect_idx_q) &&
                                                    (fetch_offset == expect_offset_q))));
      a_fetch_once: assert (!fire || rdr_valid || !seen_epoch_q[fetch_idx]);
      a_fetch_allocated: assert (!fetch_valid || (rdr_valid ? fast_valid :
                                 (ref_alloc_q[fetch_idx] && (ref_written_q[fetch_idx] || in_block))));
      a_fetch_epoch: assert (!fetch_valid || (fetch_epoch == epoch_q));
      a_fetch_live: assert (!live_due || fetch_valid);

      // commit and freed
      a_head: assert (head == ref_head_q);
      a_release: assert ((valid_prev_q & ~dut.gm_ftq_ent_valid & ~freed_prev_q) == '0);
      a_valid_written: assert (dut.gm_ftq_ent_valid == ref_written_q);

      // the block a redirect creates is counted from the redirect cycle on

      a_room: assert (rdr_valid || (room == (free_entries >= (W + 1)'(2))));

      // helpers
      // each check keeps only the invariants its induction needs, because a helper that is not
      // inductive on its own fails the whole job
`ifdef GM_FV_FETCH_ORDER
      h_fetch_pointer: assert ((dut.gm_ftq_fptr_q == expect_idx_q) && (dut.gm_ftq_foff_q == expect_offset_q));
`elsif GM_FV_FETCH_ONCE
      h_fetched: assert (dut.gm_ftq_ent_fetched == seen_epoch_q);
`elsif GM_FV_FETCH_EPOCH
`elsif GM_FV_FETCH_LIVE
`elsif GM_FV_OCCUPANCY
      h_fetch_distance: assert (dut.gm_ftq_fdist_q[W-1:0] == W'(expect_idx_q - ref_head_q));
      h_fetch_pointer: assert ((dut.gm_ftq_fptr_q == expect_idx_q) && (dut.gm_ftq_foff_q == expect_offset_q));
      h_fetched: assert (dut.gm_ftq_ent_fetched == seen_epoch_q);
      h_commit_port: assert ((dut.gm_ftq_cmt_valid_q == cmt_q) && (dut.gm_ftq_head_q == ref_head_q) &&
                             (!cmt_q[0] || (dut.gm_ftq_cmt_idx_q[W-1:0] == ref_head_q)) &&
                             (!cmt_q[1] || (dut.gm_ftq_cmt_idx_q[2*W-1:W] == W'(ref_head_q + 1'b1))));
      h_valid: assert (dut.gm_ftq_ent_valid == ref_written_q);
      h_alloc_range: assert (&alloc_range);
      h_block_last: assert (iag_valid_q ? (iag_idx_q == W'(ref_head_q + alloc_count - 1'b1)) :
                                          (iag_idx_q == W'(ref_head_q + alloc_count)));
      h_unwritten: assert ((ref_alloc_q & ~ref_written_q & ~(iag_valid_q ? (N'(1) << iag_idx_q) : '0)) == '0);
      h_written_alloc: assert ((ref_written_q & ~ref_alloc_q) == '0);
      // the restart block can be fetched before its record is written from the register
      h_fetched_written: assert ((ref_fetched_q & ~ref_written_q &
                                  ~(iag_valid_q ? (N'(1) << iag_idx_q) : '0)) == '0);
      h_pending: assert ((W + 1)'(cmt_q[0]) + (W + 1)'(cmt_q[1]) <= alloc_count);
`else
      h_commit_port: assert ((dut.gm_ftq_cmt_valid_q == cmt_q) && (dut.gm_ftq_head_q == ref_head_q) &&
                             (!cmt_q[0] || (dut.gm_ftq_cmt_idx_q[W-1:0] == ref_head_q)) &&
                             (!cmt_q[1] || (dut.gm_ftq_cmt_idx_q[2*W-1:W] == W'(ref_head_q + 1'b1))));
`endif
    end
  end
`else
  a_fetch_order_sva : assert property (@(posedge clk) disable iff (!rst_n)
      fire |-> (rdr_valid ? ((fetch_idx == rdr_fetch_idx) && (fetch_offset == rdr_fetch_offset)) :
                            ((fetch_idx == expect_idx_q) && (fetch_offset == expect_offset_q))));
  a_fetch_once_sva : assert property (@(posedge clk) disable iff (!rst_n)
      fire && !rdr_valid |-> !seen_epoch_q[fetch_idx]);
  a_fetch_allocated_sva : assert property (@(posedge clk) disable iff (!rst_n)
      fetch_valid |-> (rdr_valid ? fast_valid :
                       (ref_alloc_q[fetch_idx] && (ref_written_q[fetch_idx] || in_block))));
  a_fetch_live_sva : assert property (@(posedge clk) disable iff (!rst_n) live_due |-> fetch_valid);
  a_fetch_epoch_sva : assert property (@(posedge clk) disable iff (!rst_n)
      fetch_valid |-> fetch_epoch == epoch_q);
  a_head_sva : assert property (@(posedge clk) disable iff (!rst_n) head == ref_head_q);
  a_release_sva : assert property (@(posedge clk) disable iff (!rst_n)
      ##1 ($past(dut.gm_ftq_ent_valid) & ~dut.gm_ftq_ent_valid & ~$past(freed)) == '0);
  a_valid_written_sva : assert property (@(posedge clk) disable iff (!rst_n)
      dut.gm_ftq_ent_valid == ref_written_q);
  a_room_sva : assert property (@(posedge clk) disable iff (!rst_n)
      !rdr_valid |-> room == (free_entries >= (W + 1)'(2)));
`endif

endmodule
