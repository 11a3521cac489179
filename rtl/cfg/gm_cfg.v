module gm_cfg (
    clk,
    rst_n,
    gm_ifu_psel,
    gm_ifu_penable,
    gm_ifu_pwrite,
    gm_ifu_paddr,
    gm_ifu_pwdata,
    gm_ifu_pstrb,
    gm_ifu_pprot,
    gm_ifu_prdata,
    gm_ifu_pready,
    gm_ifu_pslverr,
    gm_ifu_ser_valid,
    gm_ifu_ser_ftq_idx,
    gm_ifu_ser_offset,
    gm_ifu_ser_pc,
    gm_ifu_ser_priv,
    gm_ifu_ser_satp_mode,
    gm_ifu_ser_asid,
    gm_ifu_ser_cmd,
    gm_ifu_ser_sfence_addr_valid,
    gm_ifu_ser_sfence_asid_valid,
    gm_ifu_ser_sfence_addr,
    gm_ifu_ser_sfence_asid,
    gm_cfg_ser_req,
    gm_cfg_ser_ftq_idx,
    gm_cfg_ser_offset,
    gm_cfg_ser_pc,
    gm_cfg_ser_cold,
    gm_cfg_ser_warm,
    gm_iag_ser_accept,
    gm_iag_rdr_valid,
    gm_iag_rdr_kind,
    gm_cfg_enable,
    gm_cfg_pf_en,
    gm_cfg_policy,
    gm_cfg_part_en,
    gm_cfg_lp_en,
    gm_cfg_tpf_en,
    gm_cfg_tpf_end,
    gm_cfg_owner,
    gm_cfg_priv,
    gm_cfg_mode,
    gm_cfg_ser_load,
    gm_cfg_ser_priv,
    gm_cfg_ser_mode,
    gm_cfg_ser_asid,
    gm_cfg_flush,
    gm_cfg_fencei,
    gm_cfg_sfence,
    gm_cfg_sfence_addr_valid,
    gm_cfg_sfence_asid_valid,
    gm_cfg_sfence_vpn,
    gm_cfg_sfence_asid,
    gm_ghm_trn_drop,
    gm_lp_stat_ovr,
    gm_lp_stat_wrong,
    gm_tpf_stat_hint,
    gm_tpf_stat_hinted_fill,
    gm_tpf_stat_drop,
    gm_icache_fetch_fire_f0,
    gm_icache_fetch_pc_f0,
    gm_align_mf_valid
);

  `include "gm_defs.vh"

  parameter integer FTQ_ENTRIES = 32;
  parameter integer FTQ_IDX_W = 5;
  parameter integer BTB_ENTRIES = 4096;
  parameter integer RAS_ENTRIES = 32;
  parameter integer IC_WAYS = 4;

  input clk;
  input rst_n;
  input gm_ifu_psel;
  input gm_ifu_penable;
  input gm_ifu_pwrite;
  input [11:0] gm_ifu_paddr;
  input [31:0] gm_ifu_pwdata;
  input [3:0] gm_ifu_pstrb;
  input [2:0] gm_ifu_pprot;
  output [31:0] gm_ifu_prdata;
  output gm_ifu_pready;
  output gm_ifu_pslverr;
  input gm_ifu_ser_valid;
  input [FTQ_IDX_W-1:0] gm_ifu_ser_ftq_idx;
  input [GM_HW_OFF_W-1:0] gm_ifu_ser_offset;
  input [GM_XLEN-1:0] gm_ifu_ser_pc;
  input [GM_PRIV_W-1:0] gm_ifu_ser_priv;
  input [3:0] gm_ifu_ser_satp_mode;
  input [GM_ASID_W-1:0] gm_ifu_ser_asid;
  input [GM_SER_W-1:0] gm_ifu_ser_cmd;
  input gm_ifu_ser_sfence_addr_valid;
  input gm_ifu_ser_sfence_asid_valid;
  input [GM_XLEN-1:0] gm_ifu_ser_sfence_addr;
  input [GM_ASID_W-1:0] gm_ifu_ser_sfence_asid;
  output gm_cfg_ser_req;
  output [FTQ_IDX_W-1:0] gm_cfg_ser_ftq_idx;
  output [GM_HW_OFF_W-1:0] gm_cfg_ser_offset;
  output [GM_XLEN-1:0] gm_cfg_ser_pc;
  output gm_cfg_ser_cold;
  output gm_cfg_ser_warm;
  input gm_iag_ser_accept;
  input gm_iag_rdr_valid;
  input [GM_RDR_W-1:0] gm_iag_rdr_kind;
  output [GM_EN_W-1:0] gm_cfg_enable;
  output gm_cfg_pf_en;
  output gm_cfg_policy;
  output gm_cfg_part_en;
  output gm_cfg_lp_en;
  output gm_cfg_tpf_en;
  output gm_cfg_tpf_end;
  output [GM_OWNER_W-1:0] gm_cfg_owner;
  output [GM_PRIV_W-1:0] gm_cfg_priv;
  output [GM_MODE_W-1:0] gm_cfg_mode;
  output gm_cfg_ser_load;
  output [GM_PRIV_W-1:0] gm_cfg_ser_priv;
  output [GM_MODE_W-1:0] gm_cfg_ser_mode;
  output [GM_ASID_W-1:0] gm_cfg_ser_asid;
  output [GM_FL_W-1:0] gm_cfg_flush;
  output gm_cfg_fencei;
  output gm_cfg_sfence;
  output gm_cfg_sfence_addr_valid;
  output gm_cfg_sfence_asid_valid;
  output [GM_VPN_W-1:0] gm_cfg_sfence_vpn;
  output [GM_ASID_W-1:0] gm_cfg_sfence_asid;
  input gm_ghm_trn_drop;
  input [1:0] gm_lp_stat_ovr;
  input [1:0] gm_lp_stat_wrong;
  input gm_tpf_stat_hint;
  input gm_tpf_stat_hinted_fill;
  input gm_tpf_stat_drop;
  input gm_icache_fetch_fire_f0;
  input [GM_VA_W-1:0] gm_icache_fetch_pc_f0;
  input gm_align_mf_valid;

  // register offsets
  localparam [9:0] REG_CTRL = 10'h000;
  localparam [9:0] REG_CONTEXT = 10'h001;
  localparam [9:0] REG_FLUSH = 10'h002;
  localparam [9:0] REG_ACTIVE_CTRL = 10'h003;
  localparam [9:0] REG_ACTIVE_MODE = 10'h004;
  localparam [9:0] REG_STATUS = 10'h005;
  localparam [9:0] REG_TRAIN_DROPS = 10'h006;
  localparam [9:0] REG_RECONFIGS = 10'h007;
  localparam [9:0] REG_RECONF_CYCLES = 10'h008;
  localparam [9:0] REG_MISFETCHES = 10'h009;
  localparam [9:0] REG_PARAMS = 10'h00A;
  localparam [9:0] REG_ID = 10'h00B;
  localparam [9:0] REG_LOOP_OVERRIDES = 10'h00C;
  localparam [9:0] REG_LOOP_WRONG = 10'h00D;
  localparam [9:0] REG_TPF_HINTS = 10'h00E;
  localparam [9:0] REG_TPF_HINTED_FILLS = 10'h00F;
  localparam [9:0] REG_TPF_TRIGGER_DROPS = 10'h010;

  // CTRL fields
  localparam integer CTRL_W = 12;
  localparam integer CTRL_PF_EN = 7;
  localparam integer CTRL_POLICY = 8;
  localparam integer CTRL_PART_EN = 9;
  localparam integer CTRL_LP_EN = 10;
  localparam integer CTRL_TPF_EN = 11;
  localparam [CTRL_W-1:0] CTRL_RESET = 12'hCFF;
  localparam [CTRL_W-1:0] CTRL_FIELDS = 12'hFFF;
  localparam [31:0] ID_VALUE = 32'h474D_4946;

  // satp MODE values
  localparam [3:0] SATP_BARE = 4'd0;
  localparam [3:0] SATP_SV39 = 4'd8;
  localparam [3:0] SATP_SV48 = 4'd9;

  localparam integer LOG2_BTB = $clog2(BTB_ENTRIES);
  localparam integer LOG2_FTQ = $clog2(FTQ_ENTRIES);
  localparam integer LOG2_RAS = $clog2(RAS_ENTRIES);
  localparam [31:0] PARAMS_VALUE = (LOG2_BTB & 32'hF) | ((LOG2_FTQ & 32'hF) << 8) |
      ((LOG2_RAS & 32'hF) << 16) | ((IC_WAYS & 32'hF) << 24);

  reg [CTRL_W-1:0] gm_cfg_ctrl_q;
  reg [GM_CTX_W-1:0] gm_cfg_ctx_q;
  reg [GM_FL_W-1:0] gm_cfg_flush_q;
  reg [CTRL_W-1:0] gm_cfg_act_ctrl_q;
  reg [GM_CTX_W-1:0] gm_cfg_act_ctx_q;
  reg [GM_PRIV_W-1:0] gm_cfg_act_priv_q;
  reg [GM_MODE_W-1:0] gm_cfg_act_satp_q;
  reg [GM_ASID_W-1:0] gm_cfg_act_asid_q;
  reg [31:0] gm_cfg_reconf_cycles_q;
  reg [31:0] gm_cfg_run_q;
  reg gm_cfg_run_valid_q;
  reg gm_cfg_run_armed_q;

  reg gm_cfg_ser_q;
  reg [FTQ_IDX_W-1:0] gm_cfg_ser_idx_q;
  reg [GM_HW_OFF_W-1:0] gm_cfg_ser_off_q;
  reg [GM_XLEN-1:0] gm_cfg_ser_pc_q;
  reg [GM_PRIV_W-1:0] gm_cfg_ser_priv_q;
  reg [3:0] gm_cfg_ser_satp_q;
  reg [GM_ASID_W-1:0] gm_cfg_ser_asid_q;
  reg [GM_SER_W-1:0] gm_cfg_ser_cmd_q;
  reg gm_cfg_ser_addr_valid_q;
  reg gm_cfg_ser_asid_valid_q;
  reg [GM_VPN_W-1:0] gm_cfg_ser_vpn_q;
  reg [GM_ASID_W-1:0] gm_cfg_ser_sasid_q;

  // apb decode
  wire gm_cfg_access = gm_ifu_psel & gm_ifu_penable;
  wire gm_cfg_aligned = gm_ifu_paddr[1:0] == 2'b00;
  wire [9:0] gm_cfg_reg = gm_ifu_paddr[11:2];
  wire gm_cfg_mapped = gm_cfg_aligned & (gm_cfg_reg <= REG_TPF_TRIGGER_DROPS);
  wire gm_cfg_wr = gm_cfg_access & gm_ifu_pwrite & gm_cfg_mapped;
  wire [31:0] gm_cfg_bytes = {
    {8{gm_ifu_pstrb[3]}}, {8{gm_ifu_pstrb[2]}}, {8{gm_ifu_pstrb[1]}}, {8{gm_ifu_pstrb[0]}}
  };
  wire [31:0] gm_cfg_wmask = gm_ifu_pwdata & gm_cfg_bytes;

  wire gm_cfg_wr_ctrl = gm_cfg_wr & (gm_cfg_reg == REG_CTRL);
  wire gm_cfg_wr_ctx = gm_cfg_wr & (gm_cfg_reg == REG_CONTEXT);
  wire gm_cfg_wr_flush = gm_cfg_wr & (gm_cfg_reg == REG_FLUSH);
  wire gm_cfg_wr_drops = gm_cfg_wr & (gm_cfg_reg == REG_TRAIN_DROPS);
  wire gm_cfg_wr_reconfigs = gm_cfg_wr & (gm_cfg_reg == REG_RECONFIGS);
  wire gm_cfg_wr_misfetches = gm_cfg_wr & (gm_cfg_reg == REG_MISFETCHES);
  wire gm_cfg_wr_loop_ovr = gm_cfg_wr & (gm_cfg_reg == REG_LOOP_OVERRIDES);
  wire gm_cfg_wr_loop_wrong = gm_cfg_wr & (gm_cfg_reg == REG_LOOP_WRONG);
  wire gm_cfg_wr_tpf_hints = gm_cfg_wr & (gm_cfg_reg == REG_TPF_HINTS);
  wire gm_cfg_wr_tpf_hinted = gm_cfg_wr & (gm_cfg_reg == REG_TPF_HINTED_FILLS);
  wire gm_cfg_wr_tpf_drops = gm_cfg_wr & (gm_cfg_reg == REG_TPF_TRIGGER_DROPS);

  // pending versus active
  wire [GM_OWNER_W-1:0] gm_cfg_act_owner = {gm_cfg_act_priv_q, gm_cfg_act_ctx_q};
  wire [GM_OWNER_W-1:0] gm_cfg_new_owner = {gm_cfg_ser_priv_q, gm_cfg_ctx_q};
  wire gm_cfg_owner_change = gm_cfg_new_owner != gm_cfg_act_owner;
  wire gm_cfg_policy_change = gm_cfg_ctrl_q[CTRL_POLICY] != gm_cfg_act_ctrl_q[CTRL_POLICY];
  wire gm_cfg_ctrl_change = gm_cfg_ctrl_q != gm_cfg_act_ctrl_q;
  wire gm_cfg_change_pending = gm_cfg_ctrl_change | (gm_cfg_ctx_q != gm_cfg_act_ctx_q) |
      (|gm_cfg_flush_q);

  // serializing redirect
  wire gm_cfg_serial = gm_iag_rdr_valid & (gm_iag_rdr_kind == GM_RDR_SERIAL);
  wire gm_cfg_accepted = gm_cfg_ser_q & gm_iag_ser_accept;

  reg [GM_MODE_W-1:0] gm_cfg_new_satp;
  always @(*) begin
    case (gm_cfg_ser_satp_q)
      SATP_BARE: gm_cfg_new_satp = GM_MODE_BARE;
      SATP_SV39: gm_cfg_new_satp = GM_MODE_SV39;
      SATP_SV48: gm_cfg_new_satp = GM_MODE_SV48;
      default:   gm_cfg_new_satp = gm_cfg_act_satp_q;
    endcase
  end

  // flush pulse
  wire [GM_FL_W-1:0] gm_cfg_owner_flush = gm_cfg_owner_change ?
      ((1 << GM_FL_HIST) | (1 << GM_FL_RAS)) : {GM_FL_W{1'b0}};
  wire [GM_FL_W-1:0] gm_cfg_policy_flush = gm_cfg_policy_change ?
      ((1 << GM_FL_BIM) | (1 << GM_FL_TAGE) | (1 << GM_FL_BTB) | (1 << GM_FL_DIP) |
      (1 << GM_FL_LP)) :
      {GM_FL_W{1'b0}};
  wire [GM_FL_W-1:0] gm_cfg_flush_all = gm_cfg_flush_q | gm_cfg_owner_flush | gm_cfg_policy_flush;

  assign gm_cfg_flush = gm_cfg_serial ? gm_cfg_flush_all : {GM_FL_W{1'b0}};
  assign gm_cfg_fencei = gm_cfg_serial &
      ((gm_cfg_ser_cmd_q == GM_SER_FENCEI) | gm_cfg_flush_q[GM_FL_IC]);
  assign gm_cfg_sfence = gm_cfg_serial & (gm_cfg_ser_cmd_q == GM_SER_SFENCE);
  assign gm_cfg_sfence_addr_valid = gm_cfg_ser_addr_valid_q;
  assign gm_cfg_sfence_asid_valid = gm_cfg_ser_asid_valid_q;
  assign gm_cfg_sfence_vpn = gm_cfg_ser_vpn_q;
  assign gm_cfg_sfence_asid = gm_cfg_ser_sasid_q;

  assign gm_cfg_ser_req = gm_cfg_ser_q;
  assign gm_cfg_ser_ftq_idx = gm_cfg_ser_idx_q;
  assign gm_cfg_ser_offset = gm_cfg_ser_off_q;
  assign gm_cfg_ser_pc = gm_cfg_ser_pc_q;
  assign gm_cfg_ser_cold = gm_cfg_owner_change | gm_cfg_ctrl_change | (|gm_cfg_flush_q);

  // a commit on the port that carries no command and changes no mode can restart at once
  reg [GM_MODE_W-1:0] gm_cfg_port_satp;
  always @(*) begin
    case (gm_ifu_ser_satp_mode)
      SATP_BARE: gm_cfg_port_satp = GM_MODE_BARE;
      SATP_SV39: gm_cfg_port_satp = GM_MODE_SV39;
      SATP_SV48: gm_cfg_port_satp = GM_MODE_SV48;
      default:   gm_cfg_port_satp = gm_cfg_act_satp_q;
    endcase
  end

  assign gm_cfg_ser_warm = (gm_ifu_ser_cmd == GM_SER_NONE) &
      (gm_ifu_ser_priv == gm_cfg_act_priv_q) & (gm_cfg_port_satp == gm_cfg_act_satp_q) &
      (gm_ifu_ser_asid == gm_cfg_act_asid_q) & !gm_cfg_change_pending &
      !(gm_cfg_wr_ctrl | gm_cfg_wr_ctx | gm_cfg_wr_flush);

  // active outputs
  assign gm_cfg_enable = gm_cfg_act_ctrl_q[GM_EN_W-1:0];
  assign gm_cfg_pf_en = gm_cfg_act_ctrl_q[CTRL_PF_EN];
  assign gm_cfg_policy = gm_cfg_act_ctrl_q[CTRL_POLICY];
  assign gm_cfg_part_en = gm_cfg_act_ctrl_q[CTRL_PART_EN];
  assign gm_cfg_lp_en = gm_cfg_act_ctrl_q[CTRL_LP_EN];
  assign gm_cfg_tpf_en = gm_cfg_act_ctrl_q[CTRL_TPF_EN];

  // the temporal prefetcher's stream ends with an owner or partitioning change
  assign gm_cfg_tpf_end = gm_cfg_serial & (gm_cfg_owner_change |
      (gm_cfg_ctrl_q[CTRL_PART_EN] != gm_cfg_act_ctrl_q[CTRL_PART_EN]));
  assign gm_cfg_owner = gm_cfg_act_owner;
  assign gm_cfg_priv = gm_cfg_act_priv_q;

  // machine mode fetches untranslated whatever satp holds
  assign gm_cfg_mode = (gm_cfg_act_priv_q == GM_PRIV_M) ? GM_MODE_BARE : gm_cfg_act_satp_q;

  // serializing commit register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_cfg_ser_q <= 1'b0;
      gm_cfg_ser_idx_q <= {FTQ_IDX_W{1'b0}};
      gm_cfg_ser_off_q <= {GM_HW_OFF_W{1'b0}};
      gm_cfg_ser_pc_q <= {GM_XLEN{1'b0}};
      gm_cfg_ser_priv_q <= GM_PRIV_M;
      gm_cfg_ser_satp_q <= SATP_BARE;
      gm_cfg_ser_asid_q <= {GM_ASID_W{1'b0}};
      gm_cfg_ser_cmd_q <= GM_SER_NONE;
      gm_cfg_ser_addr_valid_q <= 1'b0;
      gm_cfg_ser_asid_valid_q <= 1'b0;
      gm_cfg_ser_vpn_q <= {GM_VPN_W{1'b0}};
      gm_cfg_ser_sasid_q <= {GM_ASID_W{1'b0}};
    end else begin
      gm_cfg_ser_q <= gm_ifu_ser_valid;
      if (gm_ifu_ser_valid) begin
        gm_cfg_ser_idx_q <= gm_ifu_ser_ftq_idx;
        gm_cfg_ser_off_q <= gm_ifu_ser_offset;
        gm_cfg_ser_pc_q <= gm_ifu_ser_pc;
        gm_cfg_ser_priv_q <= gm_ifu_ser_priv;
        gm_cfg_ser_satp_q <= gm_ifu_ser_satp_mode;
        gm_cfg_ser_asid_q <= gm_ifu_ser_asid;
        gm_cfg_ser_cmd_q <= gm_ifu_ser_cmd;
        gm_cfg_ser_addr_valid_q <= gm_ifu_ser_sfence_addr_valid;
        gm_cfg_ser_asid_valid_q <= gm_ifu_ser_sfence_asid_valid;
        gm_cfg_ser_vpn_q <= gm_ifu_ser_sfence_addr[12+:GM_VPN_W];
        gm_cfg_ser_sasid_q <= gm_ifu_ser_sfence_asid;
      end
    end
  end

  // pending registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_cfg_ctrl_q  <= CTRL_RESET;
      gm_cfg_ctx_q   <= {GM_CTX_W{1'b0}};
      gm_cfg_flush_q <= {GM_FL_W{1'b0}};
    end else begin
      if (gm_cfg_wr_ctrl) begin
        gm_cfg_ctrl_q <= ((gm_cfg_ctrl_q & ~gm_cfg_bytes[CTRL_W-1:0]) |
            gm_cfg_wmask[CTRL_W-1:0]) & CTRL_FIELDS;
      end
      if (gm_cfg_wr_ctx) begin
        gm_cfg_ctx_q <= (gm_cfg_ctx_q & ~gm_cfg_bytes[GM_CTX_W-1:0]) | gm_cfg_wmask[GM_CTX_W-1:0];
      end

      // a set in the cycle of the commit is kept for the next one
      gm_cfg_flush_q <= (gm_cfg_serial ? {GM_FL_W{1'b0}} : gm_cfg_flush_q) |
          (gm_cfg_wr_flush ? gm_cfg_wmask[GM_FL_W-1:0] : {GM_FL_W{1'b0}});
    end
  end

  // active registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_cfg_act_ctrl_q <= CTRL_RESET;
      gm_cfg_act_ctx_q  <= {GM_CTX_W{1'b0}};
      gm_cfg_act_priv_q <= GM_PRIV_M;
      gm_cfg_act_satp_q <= GM_MODE_BARE;
      gm_cfg_act_asid_q <= {GM_ASID_W{1'b0}};
    end else if (gm_cfg_serial) begin
      gm_cfg_act_ctrl_q <= gm_cfg_ctrl_q;
      gm_cfg_act_ctx_q  <= gm_cfg_ctx_q;
      gm_cfg_act_priv_q <= gm_cfg_ser_priv_q;
      gm_cfg_act_satp_q <= gm_cfg_new_satp;
      gm_cfg_act_asid_q <= gm_cfg_ser_asid_q;
    end
  end

  // event counters
  wire [31:0] gm_cfg_drops;
  wire [31:0] gm_cfg_reconfigs;
  wire [31:0] gm_cfg_misfetches;

  gm_stat_counter u_train_drops (
      .clk(clk),
      .rst_n(rst_n),
      .gm_stat_inc(gm_ghm_trn_drop),
      .gm_stat_clear(gm_cfg_wr_drops),
      .gm_stat_value(gm_cfg_drops)
  );

  // applied commits, not saturated
  gm_stat_counter #(
      .SATURATE(0)
  ) u_reconfigs (
      .clk(clk),
      .rst_n(rst_n),
      .gm_stat_inc(gm_cfg_accepted),
      .gm_stat_clear(gm_cfg_wr_reconfigs),
      .gm_stat_value(gm_cfg_reconfigs)
  );

  gm_stat_counter u_misfetches (
      .clk(clk),
      .rst_n(rst_n),
      .gm_stat_inc(gm_align_mf_valid),
      .gm_stat_clear(gm_cfg_wr_misfetches),
      .gm_stat_value(gm_cfg_misfetches)
  );

  // loop predictor counters, up to two slots a cycle
  // A read returns the count with the slots of its own access cycle, so no slot counted before
  // the read data is sampled is missing from it. A write clears the count and keeps the slots
  // of its own cycle.
  wire [ 1:0] gm_cfg_loop_ovr_inc = {1'b0, gm_lp_stat_ovr[0]} + {1'b0, gm_lp_stat_ovr[1]};
  wire [ 1:0] gm_cfg_loop_wrong_inc = {1'b0, gm_lp_stat_wrong[0]} + {1'b0, gm_lp_stat_wrong[1]};
  wire [31:0] gm_cfg_loop_ovr;
  wire [31:0] gm_cfg_loop_wrong;

  gm_stat_counter #(
      .INC_W(2),
      .READ_OWN_CYCLE(1)
  ) u_loop_overrides (
      .clk(clk),
      .rst_n(rst_n),
      .gm_stat_inc(gm_cfg_loop_ovr_inc),
      .gm_stat_clear(gm_cfg_wr_loop_ovr),
      .gm_stat_value(gm_cfg_loop_ovr)
  );

  gm_stat_counter #(
      .INC_W(2),
      .READ_OWN_CYCLE(1)
  ) u_loop_wrong (
      .clk(clk),
      .rst_n(rst_n),
      .gm_stat_inc(gm_cfg_loop_wrong_inc),
      .gm_stat_clear(gm_cfg_wr_loop_wrong),
      .gm_stat_value(gm_cfg_loop_wrong)
  );

  // temporal prefetcher counters
  wire [31:0] gm_cfg_tpf_hints;
  wire [31:0] gm_cfg_tpf_hinted;
  wire [31:0] gm_cfg_tpf_drops;

  gm_stat_counter u_tpf_hints (
      .clk(clk),
      .rst_n(rst_n),
      .gm_stat_inc(gm_tpf_stat_hint),
      .gm_stat_clear(gm_cfg_wr_tpf_hints),
      .gm_stat_value(gm_cfg_tpf_hints)
  );

  gm_stat_counter u_tpf_hinted_fills (
      .clk(clk),
      .rst_n(rst_n),
      .gm_stat_inc(gm_tpf_stat_hinted_fill),
      .gm_stat_clear(gm_cfg_wr_tpf_hinted),
      .gm_stat_value(gm_cfg_tpf_hinted)
  );

  gm_stat_counter u_tpf_trigger_drops (
      .clk(clk),
      .rst_n(rst_n),
      .gm_stat_inc(gm_tpf_stat_drop),
      .gm_stat_clear(gm_cfg_wr_tpf_drops),
      .gm_stat_value(gm_cfg_tpf_drops)
  );

  // reconfiguration time
  // the count starts when the commit arrives on the port and is kept only if the request is
  // accepted, so a dropped commit leaves the last measurement in place
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_cfg_run_q <= 32'd0;
      gm_cfg_run_valid_q <= 1'b0;
      gm_cfg_run_armed_q <= 1'b0;
      gm_cfg_reconf_cycles_q <= 32'd0;
    end else begin
      if (gm_ifu_ser_valid) begin
        gm_cfg_run_q <= 32'd1;
        gm_cfg_run_valid_q <= 1'b1;
        gm_cfg_run_armed_q <= 1'b0;
      end else if (gm_cfg_run_valid_q) begin
        if (gm_cfg_run_q != 32'hFFFF_FFFF) begin
          gm_cfg_run_q <= gm_cfg_run_q + 32'd1;
        end
        // the restart block can be fetched in the cycle the commit is applied
        if (gm_cfg_ser_q && !gm_iag_ser_accept) begin
          gm_cfg_run_valid_q <= 1'b0;
        end else if (gm_cfg_accepted && !gm_icache_fetch_fire_f0) begin
          gm_cfg_run_armed_q <= 1'b1;
        end else if ((gm_cfg_accepted || gm_cfg_run_armed_q) && gm_icache_fetch_fire_f0) begin
          gm_cfg_reconf_cycles_q <= gm_cfg_run_q;
          gm_cfg_run_valid_q <= 1'b0;
          gm_cfg_run_armed_q <= 1'b0;
        end
      end
    end
  end

  // read data
  reg [31:0] gm_cfg_rdata;
  always @(*) begin
    case (gm_cfg_reg)
      REG_CTRL: gm_cfg_rdata = {{(32 - CTRL_W) {1'b0}}, gm_cfg_ctrl_q};
      REG_CONTEXT: gm_cfg_rdata = {{(32 - GM_CTX_W) {1'b0}}, gm_cfg_ctx_q};
      REG_FLUSH: gm_cfg_rdata = {{(32 - GM_FL_W) {1'b0}}, gm_cfg_flush_q};
      REG_ACTIVE_CTRL: gm_cfg_rdata = {{(32 - CTRL_W) {1'b0}}, gm_cfg_act_ctrl_q};
      REG_ACTIVE_MODE: gm_cfg_rdata = {24'd0, gm_cfg_mode, gm_cfg_act_priv_q, gm_cfg_act_ctx_q};
      REG_STATUS: gm_cfg_rdata = {31'd0, gm_cfg_change_pending};
      REG_TRAIN_DROPS: gm_cfg_rdata = gm_cfg_drops;
      REG_RECONFIGS: gm_cfg_rdata = gm_cfg_reconfigs;
      REG_RECONF_CYCLES: gm_cfg_rdata = gm_cfg_reconf_cycles_q;
      REG_MISFETCHES: gm_cfg_rdata = gm_cfg_misfetches;
      REG_PARAMS: gm_cfg_rdata = PARAMS_VALUE;
      REG_ID: gm_cfg_rdata = ID_VALUE;
      REG_LOOP_OVERRIDES: gm_cfg_rdata = gm_cfg_loop_ovr;
      REG_LOOP_WRONG: gm_cfg_rdata = gm_cfg_loop_wrong;
      REG_TPF_HINTS: gm_cfg_rdata = gm_cfg_tpf_hints;
      REG_TPF_HINTED_FILLS: gm_cfg_rdata = gm_cfg_tpf_hinted;
      REG_TPF_TRIGGER_DROPS: gm_cfg_rdata = gm_cfg_tpf_drops;
      default: gm_cfg_rdata = 32'd0;
    endcase
  end

  // the mode that the pending serializing commit makes active and its load, for copies kept in
  // other units
  assign gm_cfg_ser_load = gm_cfg_serial;
  assign gm_cfg_ser_priv = gm_cfg_ser_priv_q;
  assign gm_cfg_ser_mode = (gm_cfg_ser_priv_q == GM_PRIV_M) ? GM_MODE_BARE : gm_cfg_new_satp;
  assign gm_cfg_ser_asid = gm_cfg_ser_asid_q;

  // the synchronized reset is a flop output, so it serves as the ready level directly
  assign gm_ifu_pready   = rst_n;
  assign gm_ifu_prdata   = (gm_cfg_access & !gm_ifu_pwrite & gm_cfg_mapped) ? gm_cfg_rdata : 32'd0;
  assign gm_ifu_pslverr  = gm_cfg_access & !gm_cfg_mapped;

  wire gm_cfg_unused = &{
    1'b0,
    gm_ifu_pprot,
    gm_icache_fetch_pc_f0,
    gm_ifu_ser_sfence_addr[GM_XLEN-1:12+GM_VPN_W],
    gm_ifu_ser_sfence_addr[11:0],
    gm_cfg_wmask[31:CTRL_W]
  };

endmodule
