module gm_ras_fv (
    input logic clk,
    input logic rst_n,
    input logic adv_req,
    input logic valid,
    input logic fault,
    input logic [2:0] ftq_idx,
    input logic rdr_req,
    input logic [1:0] rdr_kind,
    input logic [2:0] rdr_m,
    input logic [1:0] op,
    input logic [55:0] push_pc,
    input logic [1:0] rdr_op,
    input logic [55:0] rdr_push_pc,
    input logic early_req,
    input logic [6:0] enable,
    input logic [10:0] flush
);

  `include "gm_defs.vh"

  localparam integer FTQ_N = 8;
  localparam integer RAS_N = 8;
  localparam integer PTR_W = 3;
  localparam integer CNT_W = 4;
  localparam integer CKPT_W = 2 * GM_VA_W + CNT_W + PTR_W;

`ifdef FORMAL
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) assume (rst_n == started);
  always @(*) assume ((op != GM_RAS_POPPUSH) && (rdr_op != GM_RAS_POPPUSH));
`endif

  // checkpoint reference per entry
  logic [FTQ_N-1:0] saved_valid_q;
  logic [PTR_W-1:0] saved_ptr_q[FTQ_N];
  logic [CNT_W-1:0] saved_count_q[FTQ_N];
  logic [GM_VA_W-1:0] saved_top_q[FTQ_N];
  logic [GM_VA_W-1:0] saved_below_q[FTQ_N];

  // a fault block holds its entry without being valid and never advances
  logic entry;
  logic live;
  logic rdr_valid;
  logic restore;
  logic adv;

  // An early restart restores in the arbitration cycle through its own port, never for the
  // block still in final selection, and the registered request of the next cycle is ignored.
  logic early;
  logic shadow_q;
  logic [1:0] shadow_kind_q;
  logic [2:0] shadow_m_q;

  assign entry = valid || fault;
  assign live = entry && (ftq_idx == rdr_m);
  assign rdr_valid = !shadow_q && rdr_req &&
      ((rdr_kind == GM_RDR_REFETCH) || live || saved_valid_q[rdr_m]);
  assign restore = rdr_valid && (rdr_kind != GM_RDR_REFETCH);
  assign early = restore && early_req && !live;
  assign adv = adv_req && valid && !rdr_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q <= 1'b0;
      shadow_kind_q <= GM_RDR_MISPRED;
      shadow_m_q <= '0;
    end else begin
      shadow_q <= early;
      shadow_kind_q <= rdr_kind;
      shadow_m_q <= rdr_m;
    end
  end

  logic [GM_VA_W-1:0] top;

  gm_ras #(
      .FTQ_ENTRIES(FTQ_N),
      .FTQ_IDX_W  (3),
      .RAS_ENTRIES(RAS_N)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .gm_iag_adv_p0(adv),
      .gm_iag_valid_p0(valid),
      .gm_iag_entry_p0(entry),
      .gm_iag_pc_p0(56'd0),
      .gm_iag_ftq_idx_p0(ftq_idx),
      .gm_iag_rdr_valid((rdr_valid && !early) || shadow_q),
      .gm_iag_rdr_kind(shadow_q ? shadow_kind_q : rdr_kind),
      .gm_iag_rdr_ftq_idx(shadow_q ? shadow_m_q : rdr_m),
      .gm_iag_rdr_slot(1'b0),
      .gm_iag_rdr_offset(4'd0),
      .gm_iag_rdr_cold(1'b0),
      .gm_iag_ras_op_p0(op),
      .gm_iag_ras_push_pc_p0(push_pc),
      .gm_iag_rdr_ras_op(rdr_op),
      .gm_iag_rdr_ras_push_pc(rdr_push_pc),
      .gm_iag_ras_early(early),
      .gm_iag_ras_early_idx(rdr_m),
      .gm_iag_ras_early_op(rdr_op),
      .gm_iag_ras_early_push_pc(rdr_push_pc),
      .gm_cfg_enable(enable),
      .gm_cfg_flush(flush),
      .gm_ras_valid_p0(),
      .gm_ras_top_p0(top)
  );

  logic [PTR_W-1:0] ptr;
  logic [CNT_W-1:0] count;
  assign ptr = dut.gm_ras_ptr_q;
  assign count = dut.gm_ras_count_q;

  logic [GM_VA_W-1:0] below;
  assign below = dut.gm_ras_stack[PTR_W'(ptr - 2'd2)*GM_VA_W+:GM_VA_W];

  // state the redirect must leave
  logic [PTR_W-1:0] base_ptr;
  logic [CNT_W-1:0] base_count;
  logic [GM_VA_W-1:0] base_top;
  logic [GM_VA_W-1:0] base_below;
  logic [1:0] fix_op;
  logic [PTR_W-1:0] want_ptr;
  logic [CNT_W-1:0] want_count;
  logic [GM_VA_W-1:0] want_top;

  assign base_ptr = live ? ptr : saved_ptr_q[rdr_m];
  assign base_count = live ? count : saved_count_q[rdr_m];
  assign base_top = live ? top : saved_top_q[rdr_m];
  assign base_below = live ? below : saved_below_q[rdr_m];
  assign fix_op = enable[GM_EN_RAS] ? rdr_op : GM_RAS_NONE;

  always @(*) begin
    want_ptr = base_ptr;
    want_count = base_count;
    want_top = base_top;
    case (fix_op)
      GM_RAS_PUSH: begin
        want_ptr = base_ptr + 1'b1;
        want_count = (base_count == CNT_W'(RAS_N)) ? base_count : base_count + 1'b1;
        want_top = rdr_push_pc;
      end
      GM_RAS_POP: begin
        want_ptr = base_ptr - 1'b1;
        want_count = (base_count == '0) ? base_count : base_count - 1'b1;
        want_top = base_below;
      end
      default: begin
      end
    endcase
  end

  logic check_q;
  logic check_top_q;
  logic [PTR_W-1:0] want_ptr_q;
  logic [CNT_W-1:0] want_count_q;
  logic [GM_VA_W-1:0] want_top_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      saved_valid_q <= '0;
      check_q <= 1'b0;
      check_top_q <= 1'b0;
    end else begin
      check_q <= restore && !flush[GM_FL_RAS];
      check_top_q <= restore && !flush[GM_FL_RAS];
      if (flush[GM_FL_RAS]) begin
        saved_valid_q <= '0;
      end else if (adv || (restore && live)) begin
        saved_valid_q[ftq_idx] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    want_ptr_q <= want_ptr;
    want_count_q <= want_count;
    want_top_q <= want_top;
    if (adv || (restore && live)) begin
      saved_ptr_q[ftq_idx] <= ptr;
      saved_count_q[ftq_idx] <= count;
      saved_top_q[ftq_idx] <= top;
      saved_below_q[ftq_idx] <= below;
    end
  end

  // the top register mirrors the stack slot under the pointer
  logic [GM_VA_W-1:0] slot;
  assign slot = dut.gm_ras_stack[PTR_W'(ptr - 1'b1)*GM_VA_W+:GM_VA_W];

  // saved values agree with the unit's own checkpoints
  logic [FTQ_N-1:0] same_ckpt;
  always @(*) begin
    for (int i = 0; i < FTQ_N; i++) begin
      same_ckpt[i] = !saved_valid_q[i] || ((dut.gm_ras_ckpt[i*CKPT_W+:CKPT_W] ==
          {saved_below_q[i], saved_top_q[i], saved_count_q[i], saved_ptr_q[i]}) &&
          (saved_count_q[i] <= CNT_W'(RAS_N)));
    end
  end

`ifdef FORMAL
  always @(*) begin
    if (rst_n) begin
      h_ckpt: assert (&same_ckpt);
      h_count: assert (count <= CNT_W'(RAS_N));
      a_restore_ptr: assert (!check_q || ((ptr == want_ptr_q) && (count == want_count_q)));
      a_restore_top: assert (!check_top_q || (top == want_top_q));
      a_top_slot: assert ((count == '0) || (top == slot));
      a_count: assert (count <= CNT_W'(RAS_N));
    end
  end
`else
  a_restore_ptr_sva : assert property (@(posedge clk) disable iff (!rst_n)
      check_q |-> (ptr == want_ptr_q) && (count == want_count_q));
  a_restore_top_sva : assert property (@(posedge clk) disable iff (!rst_n)
      check_top_q |-> top == want_top_q);
  a_top_slot_sva : assert property (@(posedge clk) disable iff (!rst_n) (count == '0) || (top == slot));
  a_count_sva : assert property (@(posedge clk) disable iff (!rst_n) count <= CNT_W'(RAS_N));
`endif

endmodule
