module gm_icache_fv (
    input logic clk,
    input logic rst_n,
    input logic fetch_valid,
    input logic [55:0] fetch_pc,
    input logic [2:0] fetch_idx,
    input logic [3:0] fetch_offset,
    input logic [3:0] fetch_epoch,
    input logic fetch_fault,
    input logic pf_valid,
    input logic [55:0] pf_pc,
    input logic rdr_valid,
    input logic [1:0] rdr_kind,
    input logic [3:0] epoch,
    input logic tlb_hit,
    input logic tlb_miss,
    input logic [43:0] tlb_ppn,
    input logic [1:0] tlb_exc,
    input logic pf_tlb_hit,
    input logic [43:0] pf_tlb_ppn,
    input logic [6:0] enable,
    input logic pf_en,
    input logic fencei,
    input logic [1:0] priv,
    input logic align_ready,
    input logic ar_ready,
    input logic r_valid,
    input logic [1:0] r_id,
    input logic [255:0] r_data,
    input logic [1:0] r_resp
);

  `include "gm_defs.vh"

  localparam integer MSHRS = 4;
  localparam integer WAY_W = 1;
  localparam integer PLINE_W = GM_PA_W - 6;
  localparam integer LIMIT = 4;

`ifdef FORMAL
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) assume (rst_n == started);

  // two sets are enough for two misses to meet
  always @(*) assume ((fetch_pc[13:7] == '0) && (pf_pc[13:7] == '0));
  always @(*) assume (!(tlb_hit && tlb_miss));

`ifdef GM_FV_NO_HIT_INFLIGHT
  // pages whose address bits 13:12 translate unchanged, so both paths index one set; the
  // prefetch answer belongs to the address of the cycle before
  logic [1:0] pf_pc_bits_q;
  always @(posedge clk) pf_pc_bits_q <= pf_pc[13:12];
  always @(*) assume ((tlb_ppn[1:0] == fetch_pc[13:12]) && (pf_tlb_ppn[1:0] == pf_pc_bits_q));
`endif

`ifdef GM_FV_RETIRE
  always @(*) assume (align_ready);
`endif
`endif

  // read slave: two beats per accepted address, in any order across ids
  logic ar_valid;
  logic [1:0] ar_id;
  logic [55:0] ar_addr;
  logic [7:0] ar_len;
  logic [2:0] ar_size;
  logic [1:0] ar_burst;
  logic [2:0] ar_prot;
  logic [3:0] ar_cache;
  logic r_ready;
  logic [MSHRS-1:0] issued_q;
  logic [MSHRS-1:0] second_q;
  logic r_fire;
  logic r_last;

  assign r_fire = r_valid && issued_q[r_id];
  assign r_last = second_q[r_id];

  gm_icache #(
      .FTQ_ENTRIES(8),
      .FTQ_IDX_W  (3),
      .IC_WAYS    (2)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .gm_ftq_fetch_valid_f0(fetch_valid),
      .gm_ftq_fetch_pc_f0(fetch_pc),
      .gm_ftq_fetch_idx_f0(fetch_idx),
      .gm_ftq_fetch_offset_f0(fetch_offset),
      .gm_ftq_fetch_epoch_f0(fetch_epoch),
      .gm_ftq_fetch_fault_f0(fetch_fault),
      .gm_icache_fetch_ready_f0(),
      .gm_icache_fetch_fire_f0(),
      .gm_icache_fetch_pc_f0(),
      .gm_ftq_pf_valid(pf_valid),
      .gm_ftq_pf_pc(pf_pc),
      .gm_icache_pf_ready(),
      .gm_iag_rdr_valid(rdr_valid),
      .gm_iag_rdr_kind(rdr_kind),
      .gm_iag_epoch(epoch),
      .gm_icache_tlb_req_f0(),
      .gm_icache_tlb_va_f0(),
      .gm_itlb_hit_f0(tlb_hit),
      .gm_itlb_miss_f0(tlb_miss),
      .gm_itlb_ppn_f0(tlb_ppn),
      .gm_itlb_exc_f0(tlb_exc),
      .gm_icache_pf_tlb_req(),
      .gm_icache_pf_tlb_va(),
      .gm_itlb_pf_hit(pf_tlb_hit),
      .gm_itlb_pf_ppn(pf_tlb_ppn),
      .gm_cfg_enable(enable),
      .gm_cfg_pf_en(pf_en),
      .gm_cfg_fencei(fencei),
      .gm_cfg_priv(priv),
      .gm_icache_valid_f1(),
      .gm_icache_data_f1(),
      .gm_icache_pc_f1(),
      .gm_icache_ftq_idx_f1(),
      .gm_icache_offset_f1(),
      .gm_icache_epoch_f1(),
      .gm_icache_exc_f1(),
      .gm_align_ready_f1(align_ready),
      .gm_ifu_ar_valid(ar_valid),
      .gm_ifu_ar_ready(ar_ready),
      .gm_ifu_ar_id(ar_id),
      .gm_ifu_ar_addr(ar_addr),
      .gm_ifu_ar_len(ar_len),
      .gm_ifu_ar_size(ar_size),
      .gm_ifu_ar_burst(ar_burst),
      .gm_ifu_ar_prot(ar_prot),
      .gm_ifu_ar_cache(ar_cache),
      .gm_ifu_r_valid(r_fire),
      .gm_ifu_r_ready(r_ready),
      .gm_ifu_r_id(r_id),
      .gm_ifu_r_data(r_data),
      .gm_ifu_r_resp(r_resp),
      .gm_ifu_r_last(r_last)
  );

  logic held_q;
  logic [1:0] held_id_q;
  logic [55:0] held_addr_q;
  logic [2:0] held_prot_q;
  logic [3:0] held_cache_q;
  logic [7:0] held_len_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= '0;
      second_q <= '0;
      held_q <= 1'b0;
      held_id_q <= '0;
      held_addr_q <= '0;
      held_prot_q <= '0;
      held_cache_q <= '0;
      held_len_q <= '0;
    end else begin
      for (int i = 0; i < MSHRS; i++) begin
        if (ar_valid && ar_ready && (ar_id == 2'(i))) begin
          issued_q[i] <= 1'b1;
          second_q[i] <= 1'b0;
        end else if (r_fire && (r_id == 2'(i))) begin
          issued_q[i] <= !second_q[i];
          second_q[i] <= !second_q[i];
        end
      end
      held_q <= ar_valid && !ar_ready;
      held_id_q <= ar_id;
      held_addr_q <= ar_addr;
      held_prot_q <= ar_prot;
      held_cache_q <= ar_cache;
      held_len_q <= ar_len;
    end
  end

  // miss registers as seen inside the cache
  logic [MSHRS-1:0] valid;
  logic [MSHRS-1:0] install;
  logic [MSHRS-1:0] done;
  logic [MSHRS-1:0] pending;
  logic [7:0] set[MSHRS];
  logic [WAY_W-1:0] way[MSHRS];
  logic [PLINE_W-1:0] pline[MSHRS];

  always @(*) begin
    valid = dut.gm_icache_mshr_valid;
    install = dut.gm_icache_mshr_install;
    done = dut.gm_icache_mshr_done;
    pending = dut.u_mshr.gm_icache_mshr_pending_q;
    for (int m = 0; m < MSHRS; m++) begin
      set[m] = dut.gm_icache_mshr_set[m*8+:8];
      way[m] = dut.gm_icache_mshr_way[m*WAY_W+:WAY_W];
      pline[m] = dut.gm_icache_mshr_pline[m*PLINE_W+:PLINE_W];
    end
  end

  logic slot_clash;
  logic line_clash;
  logic line_clash_any;
  always @(*) begin
    slot_clash = 1'b0;
    line_clash = 1'b0;
    line_clash_any = 1'b0;
    for (int a = 0; a < MSHRS; a++) begin
      for (int b = a + 1; b < MSHRS; b++) begin
        if (valid[a] && valid[b] && install[a] && install[b] && (set[a] == set[b]) && (way[a] == way[b])) begin
          slot_clash = 1'b1;
        end
        if (valid[a] && valid[b] && install[a] && install[b] && (pline[a] == pline[b])) begin
          line_clash = 1'b1;
        end
        if (valid[a] && valid[b] && (pline[a] == pline[b])) begin
          line_clash_any = 1'b1;
        end
      end
    end
  end

  // a hit delivered from a way that a miss still fills, or for a line still in flight
  logic hit_filling;
  logic hit_inflight;
  always @(*) begin
    hit_filling = 1'b0;
    hit_inflight = 1'b0;
    for (int m = 0; m < MSHRS; m++) begin
      for (int w = 0; w < 2; w++) begin
        if (dut.gm_icache_deliver_hit && dut.gm_icache_way_hit_f1[w] && valid[m] && install[m] && !done[m] &&
            dut.u_mshr.gm_icache_mshr_beat_q[m] && (set[m] == dut.gm_icache_set_f1) && (way[m] == WAY_W'(w))) begin
          hit_filling = 1'b1;
        end
      end
      if (dut.gm_icache_deliver_hit && valid[m] && install[m] && !done[m] && (pline[m] == dut.gm_icache_pline_f1_q)) begin
        hit_inflight = 1'b1;
      end
    end
  end

  // cycles each finished miss has waited to retire
  logic [2:0] age_q[MSHRS];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int m = 0; m < MSHRS; m++) begin
        age_q[m] <= '0;
      end
    end else begin
      for (int m = 0; m < MSHRS; m++) begin
        age_q[m] <= (valid[m] && done[m] && (age_q[m] != 3'd7)) ? age_q[m] + 1'b1 : '0;
      end
    end
  end

  logic retire_late;
  always @(*) begin
    retire_late = 1'b0;
    for (int m = 0; m < MSHRS; m++) begin
      if (age_q[m] > 3'(LIMIT)) begin
        retire_late = 1'b1;
      end
    end
  end

  // set that the fetch side indexes for the probed prefetch address
  logic [7:0] pf_set_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_set_q <= '0;
    end else if (dut.gm_icache_pf_probe) begin
      pf_set_q <= pf_pc[13:6];
    end
  end

  logic pf_misplaced;
  assign pf_misplaced = dut.gm_icache_alloc_pf && (dut.gm_icache_alloc_set != pf_set_q);

  logic ar_moved;
  assign ar_moved = held_q && !(ar_valid && (ar_id == held_id_q) && (ar_addr == held_addr_q) &&
      (ar_prot == held_prot_q) && (ar_cache == held_cache_q) && (ar_len == held_len_q));

`ifdef FORMAL
  always @(*) begin
    a_rready: assert (r_ready == rst_n);
    if (rst_n) begin
      a_slot_unique: assert (!slot_clash);
      a_line_unique: assert (!line_clash);
      a_line_unique_any: assert (!line_clash_any);
      a_ar_stable: assert (!ar_moved);
      a_no_hit_filling: assert (!hit_filling);
      a_no_hit_inflight: assert (!hit_inflight);
      a_id_free: assert (!(ar_valid && ar_ready && issued_q[ar_id]));
      a_retire: assert (!retire_late);
      a_pf_index: assert (!pf_misplaced);
    end
  end
`else
  a_rready_sva : assert property (@(posedge clk) r_ready == rst_n);
  a_slot_unique_sva : assert property (@(posedge clk) disable iff (!rst_n) !slot_clash);
  a_line_unique_sva : assert property (@(posedge clk) disable iff (!rst_n) !line_clash);
  a_line_unique_any_sva : assert property (@(posedge clk) disable iff (!rst_n) !line_clash_any);
  a_ar_stable_sva : assert property (@(posedge clk) disable iff (!rst_n)
      ar_valid && !ar_ready |=> ar_valid && $stable(ar_id) && $stable(ar_addr) && $stable(ar_prot) &&
      $stable(ar_cache) && $stable(ar_len));
  a_no_hit_filling_sva : assert property (@(posedge clk) disable iff (!rst_n) !hit_filling);
  a_no_hit_inflight_sva : assert property (@(posedge clk) disable iff (!rst_n) !hit_inflight);
  a_id_free_sva : assert property (@(posedge clk) disable iff (!rst_n) ar_valid && ar_ready |-> !issued_q[ar_id]);
  a_pf_index_sva : assert property (@(posedge clk) disable iff (!rst_n) !pf_misplaced);
  a_retire_sva : assert property (@(posedge clk) disable iff (!rst_n) align_ready |-> !retire_late);
`endif

endmodule
