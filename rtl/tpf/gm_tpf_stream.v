module gm_tpf_stream (
    clk,
    rst_n,
    gm_tpf_clear,
    gm_tpf_part_en,
    gm_tpf_owner,
    gm_tpf_trig_valid,
    gm_tpf_trig_line,
    gm_tpf_trig_hit,
    gm_tpf_restart,
    gm_tpf_restart_pos,
    gm_tpf_restart_line,
    gm_tpf_head,
    gm_tpf_rd_req,
    gm_tpf_rd_pos,
    gm_tpf_rd_grant,
    gm_tpf_rd_line,
    gm_tpf_rd_owner,
    gm_tpf_push_valid,
    gm_tpf_push_line,
    gm_tpf_hq_room,
    gm_tpf_check_fail
);

  `include "gm_defs.vh"
  // the geometry is declared whole and each module uses a subset
  /* verilator lint_off UNUSEDPARAM */
  `include "gm_tpf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer POS_W = GM_TPF_HIST_POS_W;

  localparam integer LINE_W = GM_TPF_LINE_W;
  localparam integer WIN = GM_TPF_WINDOW;
  localparam integer AHEAD_W = 4;

  input clk;
  input rst_n;
  input gm_tpf_clear;
  input gm_tpf_part_en;
  input [GM_OWNER_W-1:0] gm_tpf_owner;
  input gm_tpf_trig_valid;
  input [LINE_W-1:0] gm_tpf_trig_line;
  output gm_tpf_trig_hit;
  input gm_tpf_restart;
  input [POS_W-1:0] gm_tpf_restart_pos;
  input [LINE_W-1:0] gm_tpf_restart_line;
  input [POS_W-1:0] gm_tpf_head;
  output gm_tpf_rd_req;
  output [POS_W-1:0] gm_tpf_rd_pos;
  input gm_tpf_rd_grant;
  input [LINE_W-1:0] gm_tpf_rd_line;
  input [GM_OWNER_W-1:0] gm_tpf_rd_owner;
  output gm_tpf_push_valid;
  output [LINE_W-1:0] gm_tpf_push_line;
  input [2:0] gm_tpf_hq_room;
  output gm_tpf_check_fail;

  reg gm_tpf_active_q;
  reg gm_tpf_check_q;
  reg [POS_W-1:0] gm_tpf_pos_q;
  reg [POS_W-1:0] gm_tpf_end_q;
  reg [LINE_W-1:0] gm_tpf_trig_line_q;
  reg [AHEAD_W-1:0] gm_tpf_ahead_q;
  reg [WIN-1:0] gm_tpf_win_valid_q;
  reg [WIN*LINE_W-1:0] gm_tpf_win_line_q;
  reg gm_tpf_fly_q;
  reg gm_tpf_fly_first_q;

  // window check, newest match first
  reg gm_tpf_win_hit;
  reg [AHEAD_W-1:0] gm_tpf_win_after;
  integer i;

  always @(*) begin
    gm_tpf_win_hit   = 1'b0;
    gm_tpf_win_after = {AHEAD_W{1'b0}};
    for (i = WIN - 1; i >= 0; i = i - 1) begin
      if (gm_tpf_win_valid_q[i] && (gm_tpf_win_line_q[i*LINE_W+:LINE_W] == gm_tpf_trig_line)) begin
        gm_tpf_win_hit   = 1'b1;
        gm_tpf_win_after = i[AHEAD_W-1:0];
      end
    end
  end

  assign gm_tpf_trig_hit = gm_tpf_trig_valid && gm_tpf_win_hit;

  // record arriving from the read of the previous cycle
  wire gm_tpf_arrive = gm_tpf_fly_q && gm_tpf_active_q;
  wire gm_tpf_owner_ok = !gm_tpf_part_en || (gm_tpf_rd_owner == gm_tpf_owner);
  wire gm_tpf_first_ok = (gm_tpf_rd_line == gm_tpf_trig_line_q) && gm_tpf_owner_ok;
  wire gm_tpf_first_fail = gm_tpf_arrive && gm_tpf_fly_first_q && !gm_tpf_first_ok;
  wire gm_tpf_owner_stop = gm_tpf_arrive && !gm_tpf_fly_first_q && !gm_tpf_owner_ok;
  wire gm_tpf_push = gm_tpf_arrive && !gm_tpf_fly_first_q && gm_tpf_owner_ok &&
      !gm_tpf_clear && !gm_tpf_restart;
  wire gm_tpf_stop = gm_tpf_first_fail || gm_tpf_owner_stop;

  assign gm_tpf_push_valid = gm_tpf_push;
  assign gm_tpf_push_line  = gm_tpf_rd_line;
  assign gm_tpf_check_fail = gm_tpf_first_fail && !gm_tpf_clear && !gm_tpf_restart;

  // next read; a record in flight is counted against the window and the hint queue
  wire gm_tpf_fly_push = gm_tpf_fly_q && !gm_tpf_fly_first_q;
  // A trigger in the window can raise the count in the cycle of a read, so the read is judged
  // against both counts and the late trigger only selects, to keep it off the ram enable.
  wire [AHEAD_W-1:0] gm_tpf_fly_inc = {{(AHEAD_W - 1) {1'b0}}, gm_tpf_fly_push};
  wire gm_tpf_room_ahead = (gm_tpf_ahead_q + gm_tpf_fly_inc) < WIN[AHEAD_W-1:0];
  wire gm_tpf_room_after = (gm_tpf_win_after + gm_tpf_fly_inc) < WIN[AHEAD_W-1:0];
  wire gm_tpf_room_window = gm_tpf_trig_hit ? gm_tpf_room_after : gm_tpf_room_ahead;
  wire [2:0] gm_tpf_room_fly = gm_tpf_hq_room - {2'd0, gm_tpf_fly_push};
  wire gm_tpf_more = gm_tpf_check_q ||
      ((gm_tpf_pos_q != gm_tpf_end_q) && gm_tpf_room_window && (gm_tpf_room_fly != 3'd0));

  assign gm_tpf_rd_req = gm_tpf_active_q && !gm_tpf_stop && gm_tpf_more && !gm_tpf_clear &&
      !gm_tpf_restart;
  assign gm_tpf_rd_pos = gm_tpf_pos_q;

  // ahead count after this cycle's trigger and push
  wire [AHEAD_W-1:0] gm_tpf_ahead_base = gm_tpf_trig_hit ? gm_tpf_win_after : gm_tpf_ahead_q;
  wire [AHEAD_W-1:0] gm_tpf_ahead_next = gm_tpf_ahead_base + {{(AHEAD_W - 1) {1'b0}}, gm_tpf_push};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_tpf_active_q <= 1'b0;
      gm_tpf_check_q <= 1'b0;
      gm_tpf_pos_q <= {POS_W{1'b0}};
      gm_tpf_end_q <= {POS_W{1'b0}};
      gm_tpf_trig_line_q <= {LINE_W{1'b0}};
      gm_tpf_ahead_q <= {AHEAD_W{1'b0}};
      gm_tpf_win_valid_q <= {WIN{1'b0}};
      gm_tpf_fly_q <= 1'b0;
      gm_tpf_fly_first_q <= 1'b0;
    end else if (gm_tpf_clear) begin
      gm_tpf_active_q <= 1'b0;
      gm_tpf_check_q <= 1'b0;
      gm_tpf_ahead_q <= {AHEAD_W{1'b0}};
      gm_tpf_win_valid_q <= {WIN{1'b0}};
      gm_tpf_fly_q <= 1'b0;
      gm_tpf_fly_first_q <= 1'b0;
    end else if (gm_tpf_restart) begin
      gm_tpf_active_q <= 1'b1;
      gm_tpf_check_q <= 1'b1;
      gm_tpf_pos_q <= gm_tpf_restart_pos;
      gm_tpf_end_q <= gm_tpf_head;
      gm_tpf_trig_line_q <= gm_tpf_restart_line;
      gm_tpf_ahead_q <= {AHEAD_W{1'b0}};
      gm_tpf_win_valid_q <= {WIN{1'b0}};
      gm_tpf_fly_q <= 1'b0;
      gm_tpf_fly_first_q <= 1'b0;
    end else begin
      if (gm_tpf_stop) begin
        gm_tpf_active_q <= 1'b0;
      end
      gm_tpf_fly_q <= gm_tpf_rd_req && gm_tpf_rd_grant;
      if (gm_tpf_rd_req && gm_tpf_rd_grant) begin
        gm_tpf_fly_first_q <= gm_tpf_check_q;
        gm_tpf_check_q <= 1'b0;
        gm_tpf_pos_q <= gm_tpf_pos_q + {{(POS_W - 1) {1'b0}}, 1'b1};
      end
      gm_tpf_ahead_q <= gm_tpf_ahead_next;
      if (gm_tpf_push) begin
        gm_tpf_win_valid_q <= {gm_tpf_win_valid_q[WIN-2:0], 1'b1};
      end
    end
  end

  // window lines are qualified by their valid bits
  always @(posedge clk) begin
    if (gm_tpf_push) begin
      gm_tpf_win_line_q <= {gm_tpf_win_line_q[(WIN-1)*LINE_W-1:0], gm_tpf_rd_line};
    end
  end

endmodule
