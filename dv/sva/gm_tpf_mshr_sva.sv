module gm_tpf_mshr_sva (
    input logic clk,
    input logic rst_n,
    input logic gm_icache_tpf_flush,
    input logic gm_icache_alloc,
    input logic [1:0] gm_icache_mshr_free_idx,
    input logic gm_icache_alloc_hinted,
    input logic [3:0] gm_icache_mshr_hinted_q,
    input logic [3:0] gm_icache_mshr_rec_en_q
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // a flush of the temporal prefetcher reaches every MSHR, including one allocated with it
  a_flush_clears_rec_en :
  assert property (gm_icache_tpf_flush |=> gm_icache_mshr_rec_en_q == 4'd0);
  a_alloc_rec_en :
  assert property (gm_icache_alloc && !gm_icache_tpf_flush |=> gm_icache_mshr_rec_en_q[$past(
      gm_icache_mshr_free_idx
  )]);
  a_alloc_hinted :
  assert property (gm_icache_alloc |=> gm_icache_mshr_hinted_q[$past(
      gm_icache_mshr_free_idx
  )] == $past(
      gm_icache_alloc_hinted
  ));

endmodule

`default_nettype none
bind gm_icache_mshr gm_tpf_mshr_sva u_gm_tpf_mshr_sva (
    .clk(clk),
    .rst_n(rst_n),
    .gm_icache_tpf_flush(gm_icache_tpf_flush),
    .gm_icache_alloc(gm_icache_alloc),
    .gm_icache_mshr_free_idx(gm_icache_mshr_free_idx),
    .gm_icache_alloc_hinted(gm_icache_alloc_hinted),
    .gm_icache_mshr_hinted_q(gm_icache_mshr_hinted_q),
    .gm_icache_mshr_rec_en_q(gm_icache_mshr_rec_en_q)
);
`default_nettype wire
