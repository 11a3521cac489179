module gm_align_sva #(
    parameter integer FTQ_IDX_W = 5
) (
    input logic clk,
    input logic rst_n,
    input logic gm_align_ready_f1,
    input logic gm_iag_rdr_valid,
    input logic [1:0] gm_iag_rdr_kind,
    input logic gm_align_mf_valid,
    input logic [7:0] gm_ifu_dec_valid,
    input logic gm_ifu_dec_ready,
    input logic [8*64-1:0] gm_ifu_dec_pc,
    input logic [8*32-1:0] gm_ifu_dec_instr,
    input logic [8*FTQ_IDX_W-1:0] gm_ifu_dec_ftq_idx,
    input logic [8*4-1:0] gm_ifu_dec_offset,
    input logic [7:0] gm_ifu_dec_pred_taken,
    input logic [7:0] gm_ifu_dec_exc,
    input logic [1:0] gm_align_cnt_q,
    input logic gm_align_hd_wait_q,
    input logic [5:0] gm_align_buf_count_q
);

  localparam logic [1:0] RDR_MISFETCH = 2'd3;

  wire backend_redirect = gm_iag_rdr_valid && gm_iag_rdr_kind != RDR_MISFETCH;
  wire [7:0] taken = gm_ifu_dec_ready ? gm_ifu_dec_valid : 8'd0;

  // no transfer in reset
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !gm_align_ready_f1);

  // lanes filled from lane 0
  a_lanes_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((gm_ifu_dec_valid + 8'd1) & gm_ifu_dec_valid) == 8'd0);

  // offered lanes hold until taken
  genvar l;
  generate
    for (l = 0; l < 8; l++) begin : g_lane
      a_lane_stable :
      assert property (@(posedge clk) disable iff (!rst_n)
          gm_ifu_dec_valid[l] && !gm_ifu_dec_ready && !backend_redirect |=>
          gm_ifu_dec_valid[l] && $stable(
          gm_ifu_dec_pc[64*l+:64]
      ) && $stable(
          gm_ifu_dec_instr[32*l+:32]
      ) && $stable(
          gm_ifu_dec_offset[4*l+:4]
      ) && $stable(
          gm_ifu_dec_ftq_idx[FTQ_IDX_W*l+:FTQ_IDX_W]
      ) && $stable(
          gm_ifu_dec_pred_taken[l]
      ) && $stable(
          gm_ifu_dec_exc[l]
      ));

      a_exc_valid :
      assert property (@(posedge clk) disable iff (!rst_n)
          gm_ifu_dec_exc[l] |-> gm_ifu_dec_valid[l]);

      if (l < 7) begin : g_next
        a_exc_last :
        assert property (@(posedge clk) disable iff (!rst_n)
            gm_ifu_dec_exc[l] |-> !gm_ifu_dec_valid[l+1]);
      end
    end
  endgenerate

  // queues never overflow
  a_check_queue :
  assert property (@(posedge clk) disable iff (!rst_n) gm_align_cnt_q <= 2'd2);
  a_buffer_depth :
  assert property (@(posedge clk) disable iff (!rst_n) gm_align_buf_count_q <= 6'd32);

  // one misfetch request per block, presented while its block waits and answered by a redirect
  a_mf_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      gm_align_mf_valid |-> gm_align_hd_wait_q && gm_align_cnt_q != 2'd0);
  a_mf_once :
  assert property (@(posedge clk) disable iff (!rst_n) gm_align_mf_valid |=> !gm_align_mf_valid);
  a_mf_answered :
  assert property (@(posedge clk) disable iff (!rst_n) gm_align_mf_valid |=> gm_iag_rdr_valid);

  // no instruction delivered twice between back-end redirects
  logic seen_q;
  logic [FTQ_IDX_W-1:0] seen_idx_q;
  logic [3:0] seen_off_q;
  logic fault_q;
  logic repeat_d;
  logic seen_d;
  logic [FTQ_IDX_W-1:0] seen_idx_d;
  logic [3:0] seen_off_d;
  always_comb begin
    repeat_d = 1'b0;
    seen_d = seen_q;
    seen_idx_d = seen_idx_q;
    seen_off_d = seen_off_q;
    for (int i = 0; i < 8; i++) begin
      if (taken[i]) begin
        if (seen_d && seen_idx_d == gm_ifu_dec_ftq_idx[FTQ_IDX_W*i+:FTQ_IDX_W] &&
            gm_ifu_dec_offset[4*i+:4] <= seen_off_d) begin
          repeat_d = 1'b1;
        end
        seen_d = 1'b1;
        seen_idx_d = gm_ifu_dec_ftq_idx[FTQ_IDX_W*i+:FTQ_IDX_W];
        seen_off_d = gm_ifu_dec_offset[4*i+:4];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= 1'b0;
      seen_idx_q <= '0;
      seen_off_q <= '0;
      fault_q <= 1'b0;
    end else begin
      seen_q <= backend_redirect ? 1'b0 : seen_d;
      seen_idx_q <= seen_idx_d;
      seen_off_q <= seen_off_d;
      if (gm_iag_rdr_valid) fault_q <= 1'b0;
      else if (|(taken & gm_ifu_dec_exc)) fault_q <= 1'b1;
    end
  end

  a_no_repeat :
  assert property (@(posedge clk) disable iff (!rst_n) !repeat_d);

  // nothing after a fault until a redirect
  a_quiet_after_fault :
  assert property (@(posedge clk) disable iff (!rst_n) fault_q |-> gm_ifu_dec_valid == 8'd0);

endmodule

`default_nettype none
bind gm_align gm_align_sva #(
    .FTQ_IDX_W(FTQ_IDX_W)
) u_gm_align_sva (
    .clk(clk),
    .rst_n(rst_n),
    .gm_align_ready_f1(gm_align_ready_f1),
    .gm_iag_rdr_valid(gm_iag_rdr_valid),
    .gm_iag_rdr_kind(gm_iag_rdr_kind),
    .gm_align_mf_valid(gm_align_mf_valid),
    .gm_ifu_dec_valid(gm_ifu_dec_valid),
    .gm_ifu_dec_ready(gm_ifu_dec_ready),
    .gm_ifu_dec_pc(gm_ifu_dec_pc),
    .gm_ifu_dec_instr(gm_ifu_dec_instr),
    .gm_ifu_dec_ftq_idx(gm_ifu_dec_ftq_idx),
    .gm_ifu_dec_offset(gm_ifu_dec_offset),
    .gm_ifu_dec_pred_taken(gm_ifu_dec_pred_taken),
    .gm_ifu_dec_exc(gm_ifu_dec_exc),
    .gm_align_cnt_q(gm_align_cnt_q),
    .gm_align_hd_wait_q(gm_align_hd_wait_q),
    .gm_align_buf_count_q(u_ibuf.gm_align_count_q)
);
`default_nettype wire
