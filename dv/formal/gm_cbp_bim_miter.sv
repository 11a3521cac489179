module gm_cbp_bim_miter (
    clk,
    rst_n,
    gm_iag_adv_p0,
    gm_iag_pc_p0,
    gm_cbp_en,
    gm_cfg_part_en,
    gm_cfg_owner,
    gm_cbp_s3_valid,
    gm_iag_ahead_p0,
    gm_cbp_ahead_s3_valid,
    gm_cbp_ahead_s3,
    gm_iag_restore_p0,
    gm_cbp_restore_snap,
    gm_cbp_op_valid_t,
    gm_cbp_op_t,
    gm_cbp_flush_t,
    gm_cbp_steal_q
);

  `include "gm_defs.vh"

  localparam integer ENT_W = GM_CBP_BENT_W;
  localparam integer HALF_W = 32 * ENT_W;

  // free inputs, shared by both copies
  input logic clk;
  input logic rst_n;
  input logic gm_iag_adv_p0;
  input logic [GM_VA_W-1:0] gm_iag_pc_p0;
  input logic gm_cbp_en;
  input logic gm_cfg_part_en;
  input logic [GM_OWNER_W-1:0] gm_cfg_owner;
  input logic gm_cbp_s3_valid;
  input logic gm_iag_ahead_p0;
  input logic gm_cbp_ahead_s3_valid;
  input logic [GM_CBP_BS3_W-1:0] gm_cbp_ahead_s3;
  input logic gm_iag_restore_p0;
  input logic [GM_CBP_BSNAP_W-1:0] gm_cbp_restore_snap;
  input logic gm_cbp_op_valid_t;
  input logic [GM_CBP_BOP_W-1:0] gm_cbp_op_t;
  input logic gm_cbp_flush_t;
  input logic gm_cbp_steal_q;

`ifdef FORMAL
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);
`endif

  logic [GM_CBP_BSNAP_W-1:0] snap[2];
  logic [ENT_W-1:0] cand0[2];
  logic [ENT_W-1:0] cand1[2];
  logic [GM_CBP_BC_W-1:0] common[2];
  logic op_ready[2];
  logic wait_t[2];
  logic miss[2];

  gm_cbp_bim u_design (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .gm_iag_adv_p0          (gm_iag_adv_p0),
      .gm_iag_pc_p0           (gm_iag_pc_p0),
      .gm_cbp_en              (gm_cbp_en),
      .gm_cfg_part_en         (gm_cfg_part_en),
      .gm_cfg_owner           (gm_cfg_owner),
      .gm_cbp_s3_valid        (gm_cbp_s3_valid),
      .gm_iag_ahead_p0        (gm_iag_ahead_p0),
      .gm_cbp_ahead_s3_valid  (gm_cbp_ahead_s3_valid),
      .gm_cbp_ahead_s3        (gm_cbp_ahead_s3),
      .gm_iag_restore_p0      (gm_iag_restore_p0),
      .gm_cbp_restore_snap    (gm_cbp_restore_snap),
      .gm_cbp_snap            (snap[0]),
      .gm_cbp_cand0_p1        (cand0[0]),
      .gm_cbp_cand1_p1        (cand1[0]),
      .gm_cbp_common_p1       (common[0]),
      .gm_cbp_op_valid_t      (gm_cbp_op_valid_t),
      .gm_cbp_op_t            (gm_cbp_op_t),
      .gm_cbp_op_ready_t      (op_ready[0]),
      .gm_cbp_flush_t         (gm_cbp_flush_t),
      .gm_cbp_steal_q         (gm_cbp_steal_q),
      .gm_cbp_wait_t          (wait_t[0]),
      .gm_cbp_miss_q          (miss[0])
  );

  gm_cbp_bim_mutant u_mutant (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .gm_iag_adv_p0          (gm_iag_adv_p0),
      .gm_iag_pc_p0           (gm_iag_pc_p0),
      .gm_cbp_en              (gm_cbp_en),
      .gm_cfg_part_en         (gm_cfg_part_en),
      .gm_cfg_owner           (gm_cfg_owner),
      .gm_cbp_s3_valid        (gm_cbp_s3_valid),
      .gm_iag_ahead_p0        (gm_iag_ahead_p0),
      .gm_cbp_ahead_s3_valid  (gm_cbp_ahead_s3_valid),
      .gm_cbp_ahead_s3        (gm_cbp_ahead_s3),
      .gm_iag_restore_p0      (gm_iag_restore_p0),
      .gm_cbp_restore_snap    (gm_cbp_restore_snap),
      .gm_cbp_snap            (snap[1]),
      .gm_cbp_cand0_p1        (cand0[1]),
      .gm_cbp_cand1_p1        (cand1[1]),
      .gm_cbp_common_p1       (common[1]),
      .gm_cbp_op_valid_t      (gm_cbp_op_valid_t),
      .gm_cbp_op_t            (gm_cbp_op_t),
      .gm_cbp_op_ready_t      (op_ready[1]),
      .gm_cbp_flush_t         (gm_cbp_flush_t),
      .gm_cbp_steal_q         (gm_cbp_steal_q),
      .gm_cbp_wait_t          (wait_t[1]),
      .gm_cbp_miss_q          (miss[1])
  );

  // RAM pins of both banks
  logic ce[2][2];
  logic we[2][2];
  logic [7:0] addr[2][2];
  logic [HALF_W-1:0] wdata[2][2];
  logic [HALF_W-1:0] rdata[2][2];

  assign ce[0][0] = u_design.g_bank[0].u_ram.ce;
  assign ce[0][1] = u_design.g_bank[1].u_ram.ce;
  assign ce[1][0] = u_mutant.g_bank[0].u_ram.ce;
  assign ce[1][1] = u_mutant.g_bank[1].u_ram.ce;
  assign we[0][0] = u_design.g_bank[0].u_ram.we;
  assign we[0][1] = u_design.g_bank[1].u_ram.we;
  assign we[1][0] = u_mutant.g_bank[0].u_ram.we;
  assign we[1][1] = u_mutant.g_bank[1].u_ram.we;
  assign addr[0][0] = u_design.g_bank[0].u_ram.addr;
  assign addr[0][1] = u_design.g_bank[1].u_ram.addr;
  assign addr[1][0] = u_mutant.g_bank[0].u_ram.addr;
  assign addr[1][1] = u_mutant.g_bank[1].u_ram.addr;
  assign wdata[0][0] = u_design.g_bank[0].u_ram.wdata;
  assign wdata[0][1] = u_design.g_bank[1].u_ram.wdata;
  assign wdata[1][0] = u_mutant.g_bank[0].u_ram.wdata;
  assign wdata[1][1] = u_mutant.g_bank[1].u_ram.wdata;
  assign rdata[0][0] = u_design.gm_cbp_rdata0;
  assign rdata[0][1] = u_design.gm_cbp_rdata1;
  assign rdata[1][0] = u_mutant.gm_cbp_rdata0;
  assign rdata[1][1] = u_mutant.gm_cbp_rdata1;

`ifdef FORMAL
  // The RAM model returns free data, so both copies are given the same data. This holds for
  // real RAMs as long as the accesses below have been equal, which the proof checks.
  always @(*) begin
    assume (rdata[0][0] == rdata[1][0]);
    assume (rdata[0][1] == rdata[1][1]);
  end

  // write data is compared only where it is written
  always @(*) begin
    if (started) begin
      a_snap: assert (snap[0] == snap[1]);
      a_cand: assert ((cand0[0] == cand0[1]) && (cand1[0] == cand1[1]) && (common[0] == common[1]));
      a_train: assert ((op_ready[0] == op_ready[1]) && (wait_t[0] == wait_t[1]) && (miss[0] == miss[1]));
      a_ce0: assert (ce[0][0] == ce[1][0]);
      a_ce1: assert (ce[0][1] == ce[1][1]);
      a_access0: assert (!ce[0][0] || ((we[0][0] == we[1][0]) && (addr[0][0] == addr[1][0])));
      a_access1: assert (!ce[0][1] || ((we[0][1] == we[1][1]) && (addr[0][1] == addr[1][1])));
      a_write0: assert (!(ce[0][0] && we[0][0]) || (wdata[0][0] == wdata[1][0]));
      a_write1: assert (!(ce[0][1] && we[0][1]) || (wdata[0][1] == wdata[1][1]));
    end
  end

  // helper invariants for induction: the copies hold the same state, apart from the operation
  // register while the engine is idle and registers without reset while their valid bit is clear
  always @(*) begin
    if (started) begin
      h_state: assert (u_design.gm_cbp_state_q == u_mutant.gm_cbp_state_q);
      h_op: assert ((u_design.gm_cbp_state_q == 2'd0) || (u_design.gm_cbp_op_q == u_mutant.gm_cbp_op_q));
      h_pend: assert ((u_design.gm_cbp_pend_valid_q == u_mutant.gm_cbp_pend_valid_q) &&
                      (!u_design.gm_cbp_pend_valid_q || (u_design.gm_cbp_pend_q == u_mutant.gm_cbp_pend_q)));
      h_buf: assert ((u_design.gm_cbp_buf_valid_q == u_mutant.gm_cbp_buf_valid_q) &&
                     (u_design.gm_cbp_buf_half_q == u_mutant.gm_cbp_buf_half_q) &&
                     ((!u_design.gm_cbp_buf_valid_q && (u_design.gm_cbp_state_q != 2'd3)) ||
                      (u_design.gm_cbp_buf_q == u_mutant.gm_cbp_buf_q)));
      h_valid: assert ((u_design.gm_cbp_half_valid_q == u_mutant.gm_cbp_half_valid_q) &&
                       (u_design.gm_cbp_miss_q == u_mutant.gm_cbp_miss_q));
      h_stages: assert ((u_design.gm_cbp_s3_q == u_mutant.gm_cbp_s3_q) &&
                        (u_design.u_stages.gm_cbp_s2_q == u_mutant.u_stages.gm_cbp_s2_q) &&
                        (u_design.u_stages.gm_cbp_s1_q == u_mutant.u_stages.gm_cbp_s1_q));
    end
  end

  genvar row;
  generate
    for (row = 0; row < 256; row = row + 1) begin : g_owner
      always @(*) begin
        if (started) begin
          h_owner: assert (!(u_design.gm_cbp_half_valid_q[2*row] || u_design.gm_cbp_half_valid_q[2*row+1]) ||
                           (u_design.gm_cbp_row_owner_q[row] == u_mutant.gm_cbp_row_owner_q[row]));
        end
      end
    end
  endgenerate
`endif

endmodule
