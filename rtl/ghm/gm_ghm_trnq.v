module gm_ghm_trnq (
    clk,
    rst_n,
    gm_ftq_trn_valid,
    gm_ftq_trn_rec,
    gm_cfg_flush,
    gm_cfg_policy,
    gm_ghm_trn_valid_t,
    gm_ghm_trn_rec_t,
    gm_ghm_trn_ready_t,
    gm_ghm_trn_urgent,
    gm_ghm_trn_drop
);

  `include "gm_defs.vh"

  // consumers, in the order of the valid, ready and record vectors
  localparam integer TABLES = 5;
  localparam integer TABLE_CBP = 0;
  localparam integer TABLE_BTB = 1;
  localparam integer TABLE_IJP = 2;
  localparam integer TABLE_DIP = 3;
  localparam integer TABLE_LP = 4;

  localparam integer DEPTH = 16;
  localparam integer IDX_W = 4;
  localparam integer PTR_W = IDX_W + 1;
  localparam [PTR_W-1:0] PTR_ONE = 1;
  localparam [PTR_W-1:0] DEPTH_PTR = DEPTH[PTR_W-1:0];
  localparam [PTR_W-1:0] URGENT_ABOVE = DEPTH_PTR >> 1;
  localparam integer DEBT_W = 16;

  input clk;
  input rst_n;
  input [1:0] gm_ftq_trn_valid;
  input [2*GM_TR_W-1:0] gm_ftq_trn_rec;
  input [GM_FL_W-1:0] gm_cfg_flush;
  input gm_cfg_policy;
  output [TABLES-1:0] gm_ghm_trn_valid_t;
  output [TABLES*GM_TR_W-1:0] gm_ghm_trn_rec_t;
  input [TABLES-1:0] gm_ghm_trn_ready_t;
  output gm_ghm_trn_urgent;
  output gm_ghm_trn_drop;

  reg [PTR_W-1:0] gm_ghm_head_t_q;
  reg [PTR_W-1:0] gm_ghm_tail_t_q;
  reg [TABLES*PTR_W-1:0] gm_ghm_read_t_q;
  reg gm_ghm_policy_t_q;
  reg [DEBT_W-1:0] gm_ghm_debt_t_q;
  reg gm_ghm_drop_t_q;

  // flush generations
  // Blocks committed with the serializing commit reach the queue in the cycle after its flush,
  // so a flush also discards the records of that next cycle.
  wire gm_ghm_policy_change_t;
  wire [TABLES-1:0] gm_ghm_flush_t;
  wire [TABLES-1:0] gm_ghm_discard_t;
  reg [TABLES-1:0] gm_ghm_flush_t_q;

  assign gm_ghm_policy_change_t = gm_cfg_policy != gm_ghm_policy_t_q;
  assign gm_ghm_flush_t[TABLE_CBP] = gm_cfg_flush[GM_FL_BIM] || gm_cfg_flush[GM_FL_TAGE] ||
      gm_ghm_policy_change_t;
  assign gm_ghm_flush_t[TABLE_BTB] = gm_cfg_flush[GM_FL_BTB] || gm_ghm_policy_change_t;
  assign gm_ghm_flush_t[TABLE_IJP] = gm_cfg_flush[GM_FL_IJP];
  assign gm_ghm_flush_t[TABLE_DIP] = gm_cfg_flush[GM_FL_DIP] || gm_ghm_policy_change_t;
  assign gm_ghm_flush_t[TABLE_LP] = gm_cfg_flush[GM_FL_LP] || gm_ghm_policy_change_t;
  assign gm_ghm_discard_t = gm_ghm_flush_t | gm_ghm_flush_t_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_ghm_flush_t_q <= {TABLES{1'b0}};
    end else begin
      gm_ghm_flush_t_q <= gm_ghm_flush_t;
    end
  end

  // enqueue against the occupancy at the start of the cycle
  wire [PTR_W-1:0] gm_ghm_used_t;
  wire gm_ghm_room_one_t;
  wire gm_ghm_room_two_t;
  wire gm_ghm_accept0_t;
  wire gm_ghm_accept1_t;
  wire [1:0] gm_ghm_drops_t;
  wire [IDX_W-1:0] gm_ghm_wr0_t;
  wire [PTR_W-1:0] gm_ghm_wr1_t;
  wire [PTR_W-1:0] gm_ghm_tail_next_t;

  assign gm_ghm_used_t = gm_ghm_tail_t_q - gm_ghm_head_t_q;
  assign gm_ghm_room_one_t = gm_ghm_used_t < DEPTH_PTR;
  assign gm_ghm_room_two_t = gm_ghm_used_t < DEPTH_PTR - PTR_ONE;
  assign gm_ghm_accept0_t = gm_ftq_trn_valid[0] && gm_ghm_room_one_t;
  assign gm_ghm_accept1_t = gm_ftq_trn_valid[1] &&
      (gm_ftq_trn_valid[0] ? gm_ghm_room_two_t : gm_ghm_room_one_t);
  assign gm_ghm_drops_t = {1'b0, gm_ftq_trn_valid[0] && !gm_ghm_accept0_t} +
      {1'b0, gm_ftq_trn_valid[1] && !gm_ghm_accept1_t};
  assign gm_ghm_wr0_t = gm_ghm_tail_t_q[IDX_W-1:0];
  assign gm_ghm_wr1_t = gm_ghm_tail_t_q + {{(PTR_W - 1) {1'b0}}, gm_ghm_accept0_t};
  assign gm_ghm_tail_next_t = gm_ghm_wr1_t + {{(PTR_W - 1) {1'b0}}, gm_ghm_accept1_t};

  // record storage, one register per entry
  wire [GM_TR_W-1:0] gm_ghm_entries_t[0:DEPTH-1];

  genvar entry;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_entry
      reg [GM_TR_W-1:0] gm_ghm_rec_t_q;

      always @(posedge clk) begin
        if (gm_ghm_accept0_t && (gm_ghm_wr0_t == entry)) begin
          gm_ghm_rec_t_q <= gm_ftq_trn_rec[GM_TR_W-1:0];
        end else if (gm_ghm_accept1_t && (gm_ghm_wr1_t[IDX_W-1:0] == entry)) begin
          gm_ghm_rec_t_q <= gm_ftq_trn_rec[2*GM_TR_W-1:GM_TR_W];
        end
      end

      assign gm_ghm_entries_t[entry] = gm_ghm_rec_t_q;
    end
  endgenerate

  // per-table read pointers
  wire [TABLES*PTR_W-1:0] gm_ghm_read_next_t;
  wire [TABLES*PTR_W-1:0] gm_ghm_behind_t;

  genvar table_id;
  generate
    for (table_id = 0; table_id < TABLES; table_id = table_id + 1) begin : g_table
      wire [PTR_W-1:0] gm_ghm_read_t;
      wire gm_ghm_take_t;

      assign gm_ghm_read_t = gm_ghm_read_t_q[table_id*PTR_W+:PTR_W];

      // a flushed table skips everything queued so far, including this cycle's records
      assign gm_ghm_trn_valid_t[table_id] = (gm_ghm_read_t != gm_ghm_tail_t_q) &&
          !gm_ghm_discard_t[table_id];
      assign gm_ghm_take_t = gm_ghm_trn_valid_t[table_id] && gm_ghm_trn_ready_t[table_id];
      assign gm_ghm_trn_rec_t[table_id*GM_TR_W+:GM_TR_W] = gm_ghm_entries_t[gm_ghm_read_t[IDX_W-1:0]];
      assign gm_ghm_read_next_t[table_id*PTR_W+:PTR_W] = gm_ghm_discard_t[table_id] ?
          gm_ghm_tail_next_t : gm_ghm_read_t + {{(PTR_W - 1) {1'b0}}, gm_ghm_take_t};
      assign gm_ghm_behind_t[table_id*PTR_W+:PTR_W] =
          gm_ghm_read_next_t[table_id*PTR_W+:PTR_W] - gm_ghm_head_t_q;
    end
  endgenerate

  // an entry is free once the slowest table is past it
  wire [PTR_W-1:0] gm_ghm_min01_t;
  wire [PTR_W-1:0] gm_ghm_min23_t;
  wire [PTR_W-1:0] gm_ghm_min03_t;
  wire [PTR_W-1:0] gm_ghm_min_t;

  assign gm_ghm_min01_t = (gm_ghm_behind_t[0+:PTR_W] < gm_ghm_behind_t[PTR_W+:PTR_W]) ?
      gm_ghm_behind_t[0+:PTR_W] : gm_ghm_behind_t[PTR_W+:PTR_W];
  assign gm_ghm_min23_t = (gm_ghm_behind_t[2*PTR_W+:PTR_W] < gm_ghm_behind_t[3*PTR_W+:PTR_W]) ?
      gm_ghm_behind_t[2*PTR_W+:PTR_W] : gm_ghm_behind_t[3*PTR_W+:PTR_W];
  assign gm_ghm_min03_t = (gm_ghm_min01_t < gm_ghm_min23_t) ? gm_ghm_min01_t : gm_ghm_min23_t;
  assign gm_ghm_min_t = (gm_ghm_behind_t[TABLE_LP*PTR_W+:PTR_W] < gm_ghm_min03_t) ?
      gm_ghm_behind_t[TABLE_LP*PTR_W+:PTR_W] : gm_ghm_min03_t;

  // drops are paid out one pulse per cycle, so two in one cycle are both counted
  wire [DEBT_W:0] gm_ghm_owed_t;
  wire gm_ghm_pay_t;
  wire [DEBT_W:0] gm_ghm_left_t;

  assign gm_ghm_owed_t = {1'b0, gm_ghm_debt_t_q} + {{(DEBT_W - 1) {1'b0}}, gm_ghm_drops_t};
  assign gm_ghm_pay_t  = gm_ghm_owed_t != {(DEBT_W + 1) {1'b0}};
  assign gm_ghm_left_t = gm_ghm_owed_t - {{DEBT_W{1'b0}}, gm_ghm_pay_t};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_ghm_head_t_q   <= {PTR_W{1'b0}};
      gm_ghm_tail_t_q   <= {PTR_W{1'b0}};
      gm_ghm_read_t_q   <= {(TABLES * PTR_W) {1'b0}};
      gm_ghm_policy_t_q <= GM_POLICY_BYPASS1;
      gm_ghm_debt_t_q   <= {DEBT_W{1'b0}};
      gm_ghm_drop_t_q   <= 1'b0;
    end else begin
      gm_ghm_head_t_q   <= gm_ghm_head_t_q + gm_ghm_min_t;
      gm_ghm_tail_t_q   <= gm_ghm_tail_next_t;
      gm_ghm_read_t_q   <= gm_ghm_read_next_t;
      gm_ghm_policy_t_q <= gm_cfg_policy;
      gm_ghm_debt_t_q   <= gm_ghm_left_t[DEBT_W] ? {DEBT_W{1'b1}} : gm_ghm_left_t[DEBT_W-1:0];
      gm_ghm_drop_t_q   <= gm_ghm_pay_t;
    end
  end

  // the oldest record also becomes urgent after waiting too long, because the prediction read of
  // a hot row can keep its bank busy for as long as the loop runs and the queue then never fills
  localparam integer WAIT_LIMIT = 31;
  wire gm_ghm_wait_t;
  wire gm_ghm_wait_expired_t;

  assign gm_ghm_wait_t = (gm_ghm_used_t != {PTR_W{1'b0}}) && (gm_ghm_min_t == {PTR_W{1'b0}});

  gm_wait_timer #(
      .LIMIT(WAIT_LIMIT)
  ) u_wait_timer (
      .clk            (clk),
      .rst_n          (rst_n),
      .gm_wait        (gm_ghm_wait_t),
      .gm_wait_expired(gm_ghm_wait_expired_t)
  );

  assign gm_ghm_trn_urgent = (gm_ghm_used_t > URGENT_ABOVE) || gm_ghm_wait_expired_t;
  assign gm_ghm_trn_drop   = gm_ghm_drop_t_q;

endmodule
