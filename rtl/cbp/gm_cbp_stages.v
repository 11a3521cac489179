module gm_cbp_stages (
    clk,
    rst_n,
    gm_iag_adv_p0,
    gm_iag_ahead_p0,
    gm_cbp_ahead_s3,
    gm_iag_restore_p0,
    gm_cbp_restore_snap,
    gm_cbp_s3_next,
    gm_cbp_s2_next,
    gm_cbp_s1_next,
    gm_cbp_s3_q,
    gm_cbp_s2_e,
    gm_cbp_s1_e,
    gm_cbp_snap
);

  parameter integer S3_W = 1;
  parameter integer S2_W = 1;
  parameter integer S1_W = 1;

  localparam integer SNAP_W = S3_W + S2_W + S1_W;

  input clk;
  input rst_n;
  input gm_iag_adv_p0;
  input gm_iag_ahead_p0;
  input [S3_W-1:0] gm_cbp_ahead_s3;
  input gm_iag_restore_p0;
  input [SNAP_W-1:0] gm_cbp_restore_snap;
  input [S3_W-1:0] gm_cbp_s3_next;
  input [S2_W-1:0] gm_cbp_s2_next;
  input [S1_W-1:0] gm_cbp_s1_next;
  output reg [S3_W-1:0] gm_cbp_s3_q;
  output [S2_W-1:0] gm_cbp_s2_e;
  output [S1_W-1:0] gm_cbp_s1_e;
  output [SNAP_W-1:0] gm_cbp_snap;

  reg [S2_W-1:0] gm_cbp_s2_q;
  reg [S1_W-1:0] gm_cbp_s1_q;

  // the read stage of the snapshot comes back through the per-entry copy instead
  wire gm_cbp_unused;

  assign gm_cbp_unused = ^gm_cbp_restore_snap[0+:S3_W];

  // snapshot {s1, s2, s3}
  assign gm_cbp_snap   = {gm_cbp_s1_q, gm_cbp_s2_q, gm_cbp_s3_q};

  // the later stages of row m are used straight from the checkpoint output in the restart cycle
  assign gm_cbp_s2_e   = gm_iag_restore_p0 ? gm_cbp_restore_snap[S3_W+:S2_W] : gm_cbp_s2_q;
  assign gm_cbp_s1_e   = gm_iag_restore_p0 ? gm_cbp_restore_snap[S3_W+S2_W+:S1_W] : gm_cbp_s1_q;

  // The read stage of entry m is loaded in the arbitration cycle. The later stages are registered
  // in the restart cycle whether or not the block advances.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_cbp_s3_q <= {S3_W{1'b0}};
      gm_cbp_s2_q <= {S2_W{1'b0}};
      gm_cbp_s1_q <= {S1_W{1'b0}};
    end else if (gm_iag_adv_p0) begin
      // a catch-up advance in the arbitration cycle of an older redirect takes its read stage
      gm_cbp_s3_q <= gm_iag_ahead_p0 ? gm_cbp_ahead_s3 : gm_cbp_s3_next;
      gm_cbp_s2_q <= gm_cbp_s2_next;
      gm_cbp_s1_q <= gm_cbp_s1_next;
    end else begin
      if (gm_iag_ahead_p0) begin
        gm_cbp_s3_q <= gm_cbp_ahead_s3;
      end
      if (gm_iag_restore_p0) begin
        gm_cbp_s2_q <= gm_cbp_s2_e;
        gm_cbp_s1_q <= gm_cbp_s1_e;
      end
    end
  end

endmodule
