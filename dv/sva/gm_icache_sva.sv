module gm_icache_sva #(
    parameter int IC_WAYS = 4,
    parameter int WAY_W = 2,
    parameter int MSHRS = 4,
    parameter int PLINE_W = 50
) (
    input logic clk,
    input logic rst_n,
    input logic gm_ftq_fetch_valid_f0,
    input logic gm_icache_fetch_ready_f0,
    input logic gm_icache_fetch_fire_f0,
    input logic gm_iag_rdr_valid,
    input logic gm_icache_valid_f1,
    input logic gm_align_ready_f1,
    input logic [255:0] gm_icache_data_f1,
    input logic [55:0] gm_icache_pc_f1,
    input logic [1:0] gm_icache_exc_f1,
    input logic gm_ifu_ar_valid,
    input logic gm_ifu_ar_ready,
    input logic [1:0] gm_ifu_ar_id,
    input logic [55:0] gm_ifu_ar_addr,
    input logic [7:0] gm_ifu_ar_len,
    input logic [2:0] gm_ifu_ar_size,
    input logic [1:0] gm_ifu_ar_burst,
    input logic [2:0] gm_ifu_ar_prot,
    input logic [3:0] gm_ifu_ar_cache,
    input logic gm_ifu_r_ready,
    input logic gm_icache_pf_ready,
    input logic [MSHRS-1:0] gm_icache_mshr_valid,
    input logic [MSHRS-1:0] gm_icache_mshr_install,
    input logic [MSHRS-1:0] gm_icache_mshr_done,
    input logic [MSHRS*8-1:0] gm_icache_mshr_set,
    input logic [MSHRS*WAY_W-1:0] gm_icache_mshr_way,
    input logic [MSHRS*PLINE_W-1:0] gm_icache_mshr_pline,
    input logic [IC_WAYS*256-1:0] gm_icache_line_valid_q,
    input logic gm_icache_lookup_f1,
    input logic [IC_WAYS-1:0] gm_icache_way_hit_f1,
    input logic [7:0] gm_icache_set_f1,
    input logic gm_icache_alloc,
    input logic gm_icache_tag_wr_q,
    input logic [7:0] gm_icache_tag_wr_set_q,
    input logic [WAY_W-1:0] gm_icache_tag_wr_way_q,
    input logic gm_icache_alloc_pf,
    input logic gm_icache_free_two,
    input logic gm_icache_free_any
);

  default clocking @(posedge clk);
  endclocking

  // nothing accepted in reset
  a_no_fetch_in_reset :
  assert property (!rst_n |-> !gm_icache_fetch_ready_f0 && !gm_ifu_ar_valid && !gm_ifu_r_ready &&
                   !gm_icache_pf_ready);
  a_rready_outside_reset : assert property (rst_n |-> gm_ifu_r_ready);

  // fetch handshake
  a_fire : assert property (disable iff (!rst_n)
      gm_icache_fetch_fire_f0 == (gm_ftq_fetch_valid_f0 && gm_icache_fetch_ready_f0));
  a_no_fire_on_redirect : assert property (disable iff (!rst_n)
      gm_iag_rdr_valid |-> !gm_icache_fetch_fire_f0);

  // packet held until taken
  a_packet_stable : assert property (disable iff (!rst_n)
      gm_icache_valid_f1 && !gm_align_ready_f1 && !gm_iag_rdr_valid |=>
      gm_icache_valid_f1 && $stable(gm_icache_data_f1) && $stable(gm_icache_pc_f1) &&
      $stable(gm_icache_exc_f1));

  // address channel
  a_ar_stable : assert property (disable iff (!rst_n)
      gm_ifu_ar_valid && !gm_ifu_ar_ready |=>
      gm_ifu_ar_valid && $stable(gm_ifu_ar_id) && $stable(gm_ifu_ar_addr) &&
      $stable(gm_ifu_ar_prot) && $stable(gm_ifu_ar_cache));
  a_ar_shape : assert property (disable iff (!rst_n)
      gm_ifu_ar_valid |-> gm_ifu_ar_len == 8'd1 && gm_ifu_ar_size == 3'd5 &&
      gm_ifu_ar_burst == 2'b10 && gm_ifu_ar_addr[4:0] == 5'd0 && gm_ifu_ar_prot[2:1] == 2'b10);

  // allocation
  a_alloc_free : assert property (disable iff (!rst_n) gm_icache_alloc |-> gm_icache_free_any);
  a_prefetch_spares_last : assert property (disable iff (!rst_n)
      gm_icache_alloc_pf |-> gm_icache_free_two);

  // hits only on lines no miss owns, at most one way
  a_hit_onehot : assert property (disable iff (!rst_n)
      gm_icache_lookup_f1 |-> $onehot0(gm_icache_way_hit_f1));
  for (genvar w = 0; w < IC_WAYS; w++) begin : g_way
    a_hit_valid_line : assert property (disable iff (!rst_n)
        gm_icache_lookup_f1 && gm_icache_way_hit_f1[w] |->
        gm_icache_line_valid_q[w*256+gm_icache_set_f1]);
  end

  // one owner per set and way, one miss per line, victim invalid while it fills
  for (genvar i = 0; i < MSHRS; i++) begin : g_mshr
    a_no_hit_in_flight : assert property (disable iff (!rst_n)
        gm_icache_lookup_f1 && gm_icache_mshr_valid[i] && gm_icache_mshr_install[i] &&
        !gm_icache_mshr_done[i] && gm_icache_mshr_set[i*8+:8] == gm_icache_set_f1 &&
        !(gm_icache_tag_wr_q && gm_icache_tag_wr_set_q == gm_icache_mshr_set[i*8+:8] &&
          gm_icache_tag_wr_way_q == gm_icache_mshr_way[i*WAY_W+:WAY_W]) |->
        !gm_icache_way_hit_f1[gm_icache_mshr_way[i*WAY_W+:WAY_W]]);
    a_victim_invalid : assert property (disable iff (!rst_n)
        gm_icache_mshr_valid[i] && gm_icache_mshr_install[i] && !gm_icache_mshr_done[i] &&
        !(gm_icache_tag_wr_q && gm_icache_tag_wr_set_q == gm_icache_mshr_set[i*8+:8] &&
          gm_icache_tag_wr_way_q == gm_icache_mshr_way[i*WAY_W+:WAY_W]) |->
        !gm_icache_line_valid_q[gm_icache_mshr_way[i*WAY_W+:WAY_W]*256 +
                                gm_icache_mshr_set[i*8+:8]]);
    for (genvar j = i + 1; j < MSHRS; j++) begin : g_pair
      a_set_way_unique : assert property (disable iff (!rst_n)
          gm_icache_mshr_valid[i] && gm_icache_mshr_install[i] &&
          gm_icache_mshr_valid[j] && gm_icache_mshr_install[j] |->
          gm_icache_mshr_set[i*8+:8] != gm_icache_mshr_set[j*8+:8] ||
          gm_icache_mshr_way[i*WAY_W+:WAY_W] != gm_icache_mshr_way[j*WAY_W+:WAY_W]);
      a_line_unique : assert property (disable iff (!rst_n)
          gm_icache_mshr_valid[i] && gm_icache_mshr_install[i] &&
          gm_icache_mshr_valid[j] && gm_icache_mshr_install[j] |->
          gm_icache_mshr_pline[i*PLINE_W+:PLINE_W] != gm_icache_mshr_pline[j*PLINE_W+:PLINE_W]);
    end
  end

endmodule

`default_nettype none
bind gm_icache gm_icache_sva #(
    .IC_WAYS(IC_WAYS),
    .WAY_W(WAY_W),
    .MSHRS(MSHRS),
    .PLINE_W(PLINE_W)
) u_gm_icache_sva (
    .clk(clk),
    .rst_n(rst_n),
    .gm_ftq_fetch_valid_f0(gm_ftq_fetch_valid_f0),
    .gm_icache_fetch_ready_f0(gm_icache_fetch_ready_f0),
    .gm_icache_fetch_fire_f0(gm_icache_fetch_fire_f0),
    .gm_iag_rdr_valid(gm_iag_rdr_valid),
    .gm_icache_valid_f1(gm_icache_valid_f1),
    .gm_align_ready_f1(gm_align_ready_f1),
    .gm_icache_data_f1(gm_icache_data_f1),
    .gm_icache_pc_f1(gm_icache_pc_f1),
    .gm_icache_exc_f1(gm_icache_exc_f1),
    .gm_ifu_ar_valid(gm_ifu_ar_valid),
    .gm_ifu_ar_ready(gm_ifu_ar_ready),
    .gm_ifu_ar_id(gm_ifu_ar_id),
    .gm_ifu_ar_addr(gm_ifu_ar_addr),
    .gm_ifu_ar_len(gm_ifu_ar_len),
    .gm_ifu_ar_size(gm_ifu_ar_size),
    .gm_ifu_ar_burst(gm_ifu_ar_burst),
    .gm_ifu_ar_prot(gm_ifu_ar_prot),
    .gm_ifu_ar_cache(gm_ifu_ar_cache),
    .gm_ifu_r_ready(gm_ifu_r_ready),
    .gm_icache_pf_ready(gm_icache_pf_ready),
    .gm_icache_mshr_valid(gm_icache_mshr_valid),
    .gm_icache_mshr_install(gm_icache_mshr_install),
    .gm_icache_mshr_done(gm_icache_mshr_done),
    .gm_icache_mshr_set(gm_icache_mshr_set),
    .gm_icache_mshr_way(gm_icache_mshr_way),
    .gm_icache_mshr_pline(gm_icache_mshr_pline),
    .gm_icache_line_valid_q(u_lines.gm_icache_line_valid_q),
    .gm_icache_lookup_f1(gm_icache_lookup_f1),
    .gm_icache_way_hit_f1(gm_icache_way_hit_f1),
    .gm_icache_set_f1(gm_icache_set_f1),
    .gm_icache_alloc(gm_icache_alloc),
    .gm_icache_tag_wr_q(gm_icache_tag_wr_q),
    .gm_icache_tag_wr_set_q(gm_icache_tag_wr_set_q),
    .gm_icache_tag_wr_way_q(gm_icache_tag_wr_way_q),
    .gm_icache_alloc_pf(gm_icache_alloc_pf),
    .gm_icache_free_two(gm_icache_free_two),
    .gm_icache_free_any(gm_icache_free_any)
);
`default_nettype wire
