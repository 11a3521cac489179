module gm_ras_sva #(
    parameter integer FTQ_ENTRIES = 32,
    parameter integer FTQ_IDX_W   = 5,
    parameter integer RAS_ENTRIES = 32,
    parameter integer RAS_IDX_W   = 5,
    parameter integer RAS_CNT_W   = 6
) (
    input logic clk,
    input logic rst_n,
    input logic gm_iag_adv_p0,
    input logic gm_iag_rdr_valid,
    input logic gm_iag_ras_early,
    input logic gm_ras_early_q,
    input logic [1:0] gm_iag_rdr_kind,
    input logic [1:0] gm_iag_ras_op_p0,
    input logic [55:0] gm_iag_ras_push_pc_p0,
    input logic [1:0] gm_iag_rdr_ras_op,
    input logic [6:0] gm_cfg_enable,
    input logic [10:0] gm_cfg_flush,
    input logic gm_ras_valid_p0,
    input logic [55:0] gm_ras_top_p0,
    input logic gm_ras_rdr_valid,
    input logic [RAS_IDX_W-1:0] gm_ras_ptr_q,
    input logic [RAS_CNT_W-1:0] gm_ras_count_q,
    input logic gm_ras_filled_q,
    input logic [6:0] gm_ras_obs_ptr,
    input logic [55:0] gm_ras_obs_top
);

  localparam logic [1:0] RDR_REFETCH = 2'd2;
  localparam logic [1:0] OP_NONE = 2'd0;
  localparam logic [1:0] OP_PUSH = 2'd1;
  localparam logic [1:0] OP_POP = 2'd2;
  localparam logic [1:0] OP_POPPUSH = 2'd3;
  localparam integer EN_RAS = 4;
  localparam integer FL_RAS = 4;

  logic restore;
  logic plain;

  // a restart restores the stack in its arbitration cycle or in its repair cycle, never both
  assign restore = (gm_iag_rdr_valid && (gm_iag_rdr_kind != RDR_REFETCH) && !gm_ras_early_q) ||
      gm_iag_ras_early;
  assign plain   = !restore && !gm_cfg_flush[FL_RAS];

  // sizes
  initial begin
    assert ((RAS_ENTRIES & (RAS_ENTRIES - 1)) == 0 && RAS_ENTRIES >= 8 && RAS_ENTRIES <= 64)
    else $error("RAS_ENTRIES must be a power of two in 8..64");
    assert (FTQ_ENTRIES == (1 << FTQ_IDX_W))
    else $error("FTQ_IDX_W must be log2 FTQ_ENTRIES");
  end

  // final selection and the repair issue push and pop only; the stack has no pop-push
  a_no_poppush :
  assert property (@(posedge clk) disable iff (!rst_n)
      (gm_iag_ras_op_p0 != OP_POPPUSH) && (gm_iag_rdr_ras_op != OP_POPPUSH));

  // count bounded
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(gm_ras_count_q) <= RAS_ENTRIES);

  // valid follows count, filled and enable
  a_valid_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      gm_ras_valid_p0 == ((gm_ras_count_q != 0 || gm_ras_filled_q) && gm_cfg_enable[EN_RAS]));

  // filled rule
  a_filled_at_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(gm_ras_count_q) == RAS_ENTRIES |-> gm_ras_filled_q);

  a_filled_rise :
  assert property (@(posedge clk) disable iff (!rst_n)
      !gm_ras_filled_q ##1 gm_ras_filled_q |-> 32'(gm_ras_count_q) == RAS_ENTRIES);

  a_filled_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      gm_ras_filled_q && !gm_cfg_flush[FL_RAS] |=> gm_ras_filled_q);

  a_filled_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      gm_ras_filled_q && gm_cfg_enable[EN_RAS] |-> gm_ras_valid_p0);

  // a repair predicts a return only from an enabled stack, and always from a filled one
  a_rdr_valid_enable :
  assert property (@(posedge clk) disable iff (!rst_n)
      gm_ras_rdr_valid |-> gm_cfg_enable[EN_RAS]);

  a_rdr_valid_filled :
  assert property (@(posedge clk) disable iff (!rst_n)
      gm_ras_filled_q && gm_cfg_enable[EN_RAS] |-> gm_ras_rdr_valid);

  // flush empties the stack
  a_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      gm_cfg_flush[FL_RAS] |=> (gm_ras_count_q == 0) && (gm_ras_ptr_q == 0) && !gm_ras_filled_q);

  // idle holds
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) plain && !gm_iag_adv_p0 |=> $stable(
      gm_ras_ptr_q
  ) && $stable(
      gm_ras_count_q
  ) && $stable(
      gm_ras_top_p0
  ));

  // disabled stack ignores operations
  a_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) plain && !gm_cfg_enable[EN_RAS] |=> $stable(
      gm_ras_ptr_q
  ) && $stable(
      gm_ras_count_q
  ));

  // push and pop
  a_push :
  assert property (@(posedge clk) disable iff (!rst_n)
      plain && gm_iag_adv_p0 && gm_cfg_enable[EN_RAS] && (gm_iag_ras_op_p0 == OP_PUSH)
      |=> (gm_ras_top_p0 == $past(
      gm_iag_ras_push_pc_p0
  )) && (gm_ras_ptr_q == RAS_IDX_W'($past(
      gm_ras_ptr_q
  ) + 1)) && (gm_ras_count_q != 0));

  a_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
      plain && gm_iag_adv_p0 && gm_cfg_enable[EN_RAS] && (gm_iag_ras_op_p0 == OP_POP)
      |=> (gm_ras_ptr_q == RAS_IDX_W'($past(
      gm_ras_ptr_q
  ) - 1)));

  a_none :
  assert property (@(posedge clk) disable iff (!rst_n)
      plain && (gm_iag_ras_op_p0 == OP_NONE) |=> $stable(
      gm_ras_ptr_q
  ) && $stable(
      gm_ras_top_p0
  ));

  // observation points
  a_obs :
  assert property (@(posedge clk) disable iff (!rst_n)
      (gm_ras_obs_ptr == 7'(gm_ras_ptr_q)) && (gm_ras_obs_top == gm_ras_top_p0));

  // stack operations and occupancy
  // A return on an empty stack that has not filled is not taken, so it never pops.
  wire advancing = plain && gm_iag_adv_p0 && gm_cfg_enable[EN_RAS];
  logic [1:0] level;

  assign level = (gm_ras_count_q == 0) ? 2'd0 : (32'(gm_ras_count_q) == RAS_ENTRIES) ? 2'd2 : 2'd1;

  covergroup cg_ras_op @(posedge clk);
    op: coverpoint gm_iag_ras_op_p0 iff (rst_n && advancing) {
      bins push = {OP_PUSH}; bins pop = {OP_POP};
    }
    depth: coverpoint level iff (rst_n && advancing) {bins empty = {2'd0}; bins full = {2'd2};}
  endgroup

  cg_ras_op u_ras_op = new();

  // a push on a full stack wraps and drops the oldest entry
  c_overflow_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
      advancing && gm_iag_ras_op_p0 == OP_PUSH && 32'(gm_ras_count_q) == RAS_ENTRIES);

  // a return past the depth of a filled stack
  c_return_past_depth :
  cover property (@(posedge clk) disable iff (!rst_n)
      advancing && gm_iag_ras_op_p0 == OP_POP && gm_ras_filled_q && gm_ras_count_q == 0);

  // a call and its return in consecutive blocks
  logic last_push_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_push_q <= 1'b0;
    end else if (!plain) begin
      last_push_q <= 1'b0;
    end else if (gm_iag_adv_p0) begin
      last_push_q <= gm_iag_ras_op_p0 == OP_PUSH;
    end
  end

  c_call_return_consecutive :
  cover property (@(posedge clk) disable iff (!rst_n)
      advancing && last_push_q && gm_iag_ras_op_p0 == OP_POP);

endmodule

`default_nettype none
bind gm_ras gm_ras_sva #(
    .FTQ_ENTRIES(FTQ_ENTRIES),
    .FTQ_IDX_W  (FTQ_IDX_W),
    .RAS_ENTRIES(RAS_ENTRIES),
    .RAS_IDX_W  (RAS_IDX_W),
    .RAS_CNT_W  (RAS_CNT_W)
) u_gm_ras_sva (
    .clk(clk),
    .rst_n(rst_n),
    .gm_iag_adv_p0(gm_iag_adv_p0),
    .gm_iag_rdr_valid(gm_iag_rdr_valid),
    .gm_iag_ras_early(gm_iag_ras_early),
    .gm_ras_early_q(gm_ras_early_q),
    .gm_iag_rdr_kind(gm_iag_rdr_kind),
    .gm_iag_ras_op_p0(gm_iag_ras_op_p0),
    .gm_iag_ras_push_pc_p0(gm_iag_ras_push_pc_p0),
    .gm_iag_rdr_ras_op(gm_iag_rdr_ras_op),
    .gm_cfg_enable(gm_cfg_enable),
    .gm_cfg_flush(gm_cfg_flush),
    .gm_ras_valid_p0(gm_ras_valid_p0),
    .gm_ras_top_p0(gm_ras_top_p0),
    .gm_ras_rdr_valid(gm_ras_rdr_valid),
    .gm_ras_ptr_q(gm_ras_ptr_q),
    .gm_ras_count_q(gm_ras_count_q),
    .gm_ras_filled_q(gm_ras_filled_q),
    .gm_ras_obs_ptr(gm_ras_obs_ptr),
    .gm_ras_obs_top(gm_ras_obs_top)
);
`default_nettype wire
