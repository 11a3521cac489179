module gm_icache_mshr (
    clk,
    rst_n,
    gm_icache_alloc,
    gm_icache_alloc_load,
    gm_icache_alloc_pline,
    gm_icache_alloc_crit,
    gm_icache_alloc_set,
    gm_icache_alloc_way,
    gm_icache_alloc_install,
    gm_icache_alloc_demand,
    gm_icache_alloc_prot,
    gm_icache_alloc_cache,
    gm_icache_alloc_owner,
    gm_icache_alloc_hinted,
    gm_icache_fencei,
    gm_icache_tpf_flush,
    gm_icache_waiter,
    gm_icache_mshr_free_idx,
    gm_icache_mshr_free_any,
    gm_icache_mshr_free_two,
    gm_icache_mshr_valid,
    gm_icache_mshr_pline,
    gm_icache_mshr_set,
    gm_icache_mshr_way,
    gm_icache_mshr_install,
    gm_icache_mshr_poison,
    gm_icache_mshr_done,
    gm_icache_mshr_err,
    gm_icache_mshr_fill,
    gm_icache_fill_wr,
    gm_icache_fill_wr_way,
    gm_icache_fill_wr_set,
    gm_icache_fill_wr_bank,
    gm_icache_fill_wr_data,
    gm_icache_fill_install,
    gm_icache_fill_install_set,
    gm_icache_fill_install_way,
    gm_ifu_ar_valid,
    gm_ifu_ar_ready,
    gm_ifu_ar_id,
    gm_ifu_ar_addr,
    gm_ifu_ar_len,
    gm_ifu_ar_size,
    gm_ifu_ar_burst,
    gm_ifu_ar_prot,
    gm_ifu_ar_cache,
    gm_ifu_r_valid,
    gm_ifu_r_ready,
    gm_ifu_r_id,
    gm_ifu_r_data,
    gm_ifu_r_resp,
    gm_ifu_r_last,
    gm_ifu_r_user,
    gm_icache_tpf_fill_valid,
    gm_icache_tpf_fill_line,
    gm_icache_tpf_fill_owner,
    gm_icache_tpf_fill_hinted,
    gm_icache_tpf_fill_rec_en,
    gm_icache_tpf_fill_l2miss
);

  `include "gm_defs.vh"

  parameter integer WAY_W = 2;
  parameter integer MSHRS = 4;

  localparam integer PLINE_W = GM_PA_W - 6;
  localparam integer LINE_W = 2 * GM_AXI_DATA_W;

  input clk;
  input rst_n;
  input gm_icache_alloc;
  input gm_icache_alloc_load;
  input [PLINE_W-1:0] gm_icache_alloc_pline;
  input gm_icache_alloc_crit;
  input [7:0] gm_icache_alloc_set;
  input [WAY_W-1:0] gm_icache_alloc_way;
  input gm_icache_alloc_install;
  input gm_icache_alloc_demand;
  input [2:0] gm_icache_alloc_prot;
  input [3:0] gm_icache_alloc_cache;
  input [GM_OWNER_W-1:0] gm_icache_alloc_owner;
  input gm_icache_alloc_hinted;
  input gm_icache_fencei;
  input gm_icache_tpf_flush;
  input [MSHRS-1:0] gm_icache_waiter;
  output [GM_AXI_ID_W-1:0] gm_icache_mshr_free_idx;
  output gm_icache_mshr_free_any;
  output gm_icache_mshr_free_two;
  output [MSHRS-1:0] gm_icache_mshr_valid;
  output [MSHRS*PLINE_W-1:0] gm_icache_mshr_pline;
  output [MSHRS*8-1:0] gm_icache_mshr_set;
  output [MSHRS*WAY_W-1:0] gm_icache_mshr_way;
  output [MSHRS-1:0] gm_icache_mshr_install;
  output [MSHRS-1:0] gm_icache_mshr_poison;
  output [MSHRS-1:0] gm_icache_mshr_done;
  output [MSHRS-1:0] gm_icache_mshr_err;
  output [MSHRS*LINE_W-1:0] gm_icache_mshr_fill;
  output gm_icache_fill_wr;
  output [WAY_W-1:0] gm_icache_fill_wr_way;
  output [7:0] gm_icache_fill_wr_set;
  output gm_icache_fill_wr_bank;
  output [GM_AXI_DATA_W-1:0] gm_icache_fill_wr_data;
  output gm_icache_fill_install;
  output [7:0] gm_icache_fill_install_set;
  output [WAY_W-1:0] gm_icache_fill_install_way;
  output gm_ifu_ar_valid;
  input gm_ifu_ar_ready;
  output [GM_AXI_ID_W-1:0] gm_ifu_ar_id;
  output [GM_PA_W-1:0] gm_ifu_ar_addr;
  output [7:0] gm_ifu_ar_len;
  output [2:0] gm_ifu_ar_size;
  output [1:0] gm_ifu_ar_burst;
  output [2:0] gm_ifu_ar_prot;
  output [3:0] gm_ifu_ar_cache;
  input gm_ifu_r_valid;
  output gm_ifu_r_ready;
  input [GM_AXI_ID_W-1:0] gm_ifu_r_id;
  input [GM_AXI_DATA_W-1:0] gm_ifu_r_data;
  input [1:0] gm_ifu_r_resp;
  input gm_ifu_r_last;
  input [GM_AXI_RUSER_W-1:0] gm_ifu_r_user;
  output gm_icache_tpf_fill_valid;
  output [PLINE_W-1:0] gm_icache_tpf_fill_line;
  output [GM_OWNER_W-1:0] gm_icache_tpf_fill_owner;
  output gm_icache_tpf_fill_hinted;
  output gm_icache_tpf_fill_rec_en;
  output gm_icache_tpf_fill_l2miss;

  // miss status registers
  reg [MSHRS-1:0] gm_icache_mshr_valid_q;
  reg [MSHRS*PLINE_W-1:0] gm_icache_mshr_pline_q;
  reg [MSHRS-1:0] gm_icache_mshr_crit_q;
  reg [MSHRS*8-1:0] gm_icache_mshr_set_q;
  reg [MSHRS*WAY_W-1:0] gm_icache_mshr_way_q;
  reg [MSHRS-1:0] gm_icache_mshr_install_q;
  reg [MSHRS-1:0] gm_icache_mshr_demand_q;
  reg [MSHRS-1:0] gm_icache_mshr_poison_q;
  reg [MSHRS*3-1:0] gm_icache_mshr_prot_q;
  reg [MSHRS*4-1:0] gm_icache_mshr_cache_q;
  reg [MSHRS-1:0] gm_icache_mshr_pending_q;
  reg [MSHRS-1:0] gm_icache_mshr_beat_q;
  reg [MSHRS-1:0] gm_icache_mshr_done_q;
  reg [MSHRS-1:0] gm_icache_mshr_err_q;
  reg [MSHRS*LINE_W-1:0] gm_icache_mshr_fill_q;
  reg [MSHRS*GM_OWNER_W-1:0] gm_icache_mshr_owner_q;
  reg [MSHRS-1:0] gm_icache_mshr_hinted_q;
  reg [MSHRS-1:0] gm_icache_mshr_rec_en_q;

  // free slots
  reg [GM_AXI_ID_W-1:0] gm_icache_free_idx;
  reg [2:0] gm_icache_free_count;
  integer i;

  always @(*) begin
    gm_icache_free_idx   = {GM_AXI_ID_W{1'b0}};
    gm_icache_free_count = 3'd0;
    for (i = MSHRS - 1; i >= 0; i = i - 1) begin
      if (!gm_icache_mshr_valid_q[i]) begin
        gm_icache_free_idx   = i[GM_AXI_ID_W-1:0];
        gm_icache_free_count = gm_icache_free_count + 3'd1;
      end
    end
  end

  assign gm_icache_mshr_free_idx = gm_icache_free_idx;
  assign gm_icache_mshr_free_any = (gm_icache_free_count != 3'd0);
  assign gm_icache_mshr_free_two = (gm_icache_free_count > 3'd1);

  // read data is registered before use
  reg gm_icache_r_valid_q;
  reg [GM_AXI_ID_W-1:0] gm_icache_r_id_q;
  reg [GM_AXI_DATA_W-1:0] gm_icache_r_data_q;
  reg gm_icache_r_err_q;
  reg gm_icache_r_l2miss_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_icache_r_valid_q <= 1'b0;
      gm_icache_r_id_q <= {GM_AXI_ID_W{1'b0}};
      gm_icache_r_err_q <= 1'b0;
      gm_icache_r_l2miss_q <= 1'b0;
    end else begin
      gm_icache_r_valid_q <= gm_ifu_r_valid;
      gm_icache_r_id_q <= gm_ifu_r_id;
      gm_icache_r_err_q <= (gm_ifu_r_resp != GM_AXI_RESP_OKAY);
      gm_icache_r_l2miss_q <= gm_ifu_r_user[0];
    end
  end

  always @(posedge clk) begin
    if (gm_ifu_r_valid) begin
      gm_icache_r_data_q <= gm_ifu_r_data;
    end
  end

  assign gm_ifu_r_ready = rst_n;

  // beat bookkeeping
  wire gm_icache_beat;
  wire gm_icache_beat_last;
  wire gm_icache_beat_half;
  wire gm_icache_beat_live;

  assign gm_icache_beat = gm_icache_r_valid_q && gm_icache_mshr_valid_q[gm_icache_r_id_q] &&
                          !gm_icache_mshr_done_q[gm_icache_r_id_q];
  assign gm_icache_beat_last = gm_icache_mshr_beat_q[gm_icache_r_id_q];
  assign gm_icache_beat_half = gm_icache_mshr_crit_q[gm_icache_r_id_q] ^ gm_icache_beat_last;
  assign gm_icache_beat_live = gm_icache_mshr_install_q[gm_icache_r_id_q] &&
                               !gm_icache_mshr_poison_q[gm_icache_r_id_q];

  // half-line write into the victim way
  assign gm_icache_fill_wr = gm_icache_beat && gm_icache_beat_live;
  assign gm_icache_fill_wr_way = gm_icache_mshr_way_q[gm_icache_r_id_q*WAY_W+:WAY_W];
  assign gm_icache_fill_wr_set = gm_icache_mshr_set_q[gm_icache_r_id_q*8+:8];
  assign gm_icache_fill_wr_bank = gm_icache_beat_half;
  assign gm_icache_fill_wr_data = gm_icache_r_data_q;

  // the line becomes valid with its last write
  assign gm_icache_fill_install = gm_icache_fill_wr && gm_icache_beat_last && !gm_icache_fencei &&
                                  !gm_icache_r_err_q && !gm_icache_mshr_err_q[gm_icache_r_id_q];
  assign gm_icache_fill_install_set = gm_icache_fill_wr_set;

  // fill report for the temporal prefetcher, made as the line installs
  assign gm_icache_tpf_fill_valid = gm_icache_fill_install;
  assign gm_icache_tpf_fill_line = gm_icache_mshr_pline_q[gm_icache_r_id_q*PLINE_W+:PLINE_W];
  assign gm_icache_tpf_fill_owner = gm_icache_mshr_owner_q[gm_icache_r_id_q*GM_OWNER_W+:GM_OWNER_W];
  assign gm_icache_tpf_fill_hinted = gm_icache_mshr_hinted_q[gm_icache_r_id_q];
  assign gm_icache_tpf_fill_rec_en = gm_icache_mshr_rec_en_q[gm_icache_r_id_q] &&
                                     !gm_icache_tpf_flush;
  assign gm_icache_tpf_fill_l2miss = gm_icache_r_l2miss_q;
  assign gm_icache_fill_install_way = gm_icache_fill_wr_way;

  // address channel register
  reg gm_icache_ar_valid_q;
  reg [GM_AXI_ID_W-1:0] gm_icache_ar_id_q;
  reg [GM_PA_W-1:0] gm_icache_ar_addr_q;
  reg [2:0] gm_icache_ar_prot_q;
  reg [3:0] gm_icache_ar_cache_q;
  reg [GM_AXI_ID_W-1:0] gm_icache_ar_next;
  reg gm_icache_ar_any;
  wire gm_icache_ar_load;

  // demand misses go out ahead of prefetches
  wire [MSHRS-1:0] gm_icache_ar_demand;
  reg [GM_AXI_ID_W-1:0] gm_icache_ar_first;
  reg [GM_AXI_ID_W-1:0] gm_icache_ar_first_demand;
  reg gm_icache_ar_any_demand;

  assign gm_icache_ar_demand = gm_icache_mshr_pending_q & gm_icache_mshr_demand_q;

  always @(*) begin
    gm_icache_ar_first = {GM_AXI_ID_W{1'b0}};
    gm_icache_ar_first_demand = {GM_AXI_ID_W{1'b0}};
    gm_icache_ar_any = 1'b0;
    gm_icache_ar_any_demand = 1'b0;
    for (i = MSHRS - 1; i >= 0; i = i - 1) begin
      if (gm_icache_mshr_pending_q[i]) begin
        gm_icache_ar_first = i[GM_AXI_ID_W-1:0];
        gm_icache_ar_any   = 1'b1;
      end
      if (gm_icache_ar_demand[i]) begin
        gm_icache_ar_first_demand = i[GM_AXI_ID_W-1:0];
        gm_icache_ar_any_demand   = 1'b1;
      end
    end
    gm_icache_ar_next = gm_icache_ar_any_demand ? gm_icache_ar_first_demand : gm_icache_ar_first;
  end

  assign gm_icache_ar_load = gm_icache_ar_any && (!gm_icache_ar_valid_q || gm_ifu_ar_ready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_icache_ar_valid_q <= 1'b0;
      gm_icache_ar_id_q <= {GM_AXI_ID_W{1'b0}};
      gm_icache_ar_addr_q <= {GM_PA_W{1'b0}};
      gm_icache_ar_prot_q <= 3'd0;
      gm_icache_ar_cache_q <= 4'd0;
    end else if (gm_icache_ar_load) begin
      gm_icache_ar_valid_q <= 1'b1;
      gm_icache_ar_id_q <= gm_icache_ar_next;
      gm_icache_ar_addr_q <= {
        gm_icache_mshr_pline_q[gm_icache_ar_next*PLINE_W+:PLINE_W],
        gm_icache_mshr_crit_q[gm_icache_ar_next],
        5'd0
      };
      gm_icache_ar_prot_q <= gm_icache_mshr_prot_q[gm_icache_ar_next*3+:3];
      gm_icache_ar_cache_q <= gm_icache_mshr_cache_q[gm_icache_ar_next*4+:4];
    end else if (gm_ifu_ar_ready) begin
      gm_icache_ar_valid_q <= 1'b0;
    end
  end

  assign gm_ifu_ar_valid = gm_icache_ar_valid_q;
  assign gm_ifu_ar_id = gm_icache_ar_id_q;
  assign gm_ifu_ar_addr = gm_icache_ar_addr_q;
  assign gm_ifu_ar_len = 8'd1;
  assign gm_ifu_ar_size = GM_AXI_SIZE_32B;
  assign gm_ifu_ar_burst = GM_AXI_BURST_WRAP;
  assign gm_ifu_ar_prot = gm_icache_ar_prot_q;
  assign gm_ifu_ar_cache = gm_icache_ar_cache_q;

  // request fields of a free register are loaded with every candidate
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_icache_mshr_pline_q <= {(MSHRS * PLINE_W) {1'b0}};
      gm_icache_mshr_crit_q <= {MSHRS{1'b0}};
      gm_icache_mshr_set_q <= {(MSHRS * 8) {1'b0}};
      gm_icache_mshr_way_q <= {(MSHRS * WAY_W) {1'b0}};
      gm_icache_mshr_install_q <= {MSHRS{1'b0}};
      gm_icache_mshr_demand_q <= {MSHRS{1'b0}};
      gm_icache_mshr_prot_q <= {(MSHRS * 3) {1'b0}};
      gm_icache_mshr_cache_q <= {(MSHRS * 4) {1'b0}};
      gm_icache_mshr_owner_q <= {(MSHRS * GM_OWNER_W) {1'b0}};
      gm_icache_mshr_hinted_q <= {MSHRS{1'b0}};
    end else begin
      for (i = 0; i < MSHRS; i = i + 1) begin
        if (gm_icache_alloc_load && !gm_icache_mshr_valid_q[i] &&
            (gm_icache_free_idx == i[GM_AXI_ID_W-1:0])) begin
          gm_icache_mshr_pline_q[i*PLINE_W+:PLINE_W] <= gm_icache_alloc_pline;
          gm_icache_mshr_crit_q[i] <= gm_icache_alloc_crit;
          gm_icache_mshr_set_q[i*8+:8] <= gm_icache_alloc_set;
          gm_icache_mshr_way_q[i*WAY_W+:WAY_W] <= gm_icache_alloc_way;
          gm_icache_mshr_install_q[i] <= gm_icache_alloc_install;
          gm_icache_mshr_demand_q[i] <= gm_icache_alloc_demand;
          gm_icache_mshr_prot_q[i*3+:3] <= gm_icache_alloc_prot;
          gm_icache_mshr_cache_q[i*4+:4] <= gm_icache_alloc_cache;
          gm_icache_mshr_owner_q[i*GM_OWNER_W+:GM_OWNER_W] <= gm_icache_alloc_owner;
          gm_icache_mshr_hinted_q[i] <= gm_icache_alloc_hinted;
        end
      end
    end
  end

  // state flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gm_icache_mshr_valid_q <= {MSHRS{1'b0}};
      gm_icache_mshr_poison_q <= {MSHRS{1'b0}};
      gm_icache_mshr_pending_q <= {MSHRS{1'b0}};
      gm_icache_mshr_beat_q <= {MSHRS{1'b0}};
      gm_icache_mshr_done_q <= {MSHRS{1'b0}};
      gm_icache_mshr_err_q <= {MSHRS{1'b0}};
      gm_icache_mshr_rec_en_q <= {MSHRS{1'b0}};
    end else begin
      for (i = 0; i < MSHRS; i = i + 1) begin
        if (gm_icache_alloc && (gm_icache_free_idx == i[GM_AXI_ID_W-1:0])) begin
          gm_icache_mshr_valid_q[i] <= 1'b1;
          gm_icache_mshr_poison_q[i] <= gm_icache_fencei;
          gm_icache_mshr_pending_q[i] <= 1'b1;
          gm_icache_mshr_beat_q[i] <= 1'b0;
          gm_icache_mshr_done_q[i] <= 1'b0;
          gm_icache_mshr_err_q[i] <= 1'b0;
          gm_icache_mshr_rec_en_q[i] <= !gm_icache_tpf_flush;
        end else begin
          if (gm_icache_tpf_flush) begin
            gm_icache_mshr_rec_en_q[i] <= 1'b0;
          end
          if (gm_icache_fencei && gm_icache_mshr_valid_q[i]) begin
            gm_icache_mshr_poison_q[i] <= 1'b1;
          end
          if (gm_icache_ar_load && (gm_icache_ar_next == i[GM_AXI_ID_W-1:0])) begin
            gm_icache_mshr_pending_q[i] <= 1'b0;
          end
          if (gm_icache_beat && (gm_icache_r_id_q == i[GM_AXI_ID_W-1:0])) begin
            gm_icache_mshr_beat_q[i] <= 1'b1;
            gm_icache_mshr_done_q[i] <= gm_icache_beat_last;
            gm_icache_mshr_err_q[i]  <= gm_icache_mshr_err_q[i] | gm_icache_r_err_q;
          end
          if (gm_icache_mshr_done_q[i] && !gm_icache_waiter[i]) begin
            gm_icache_mshr_valid_q[i] <= 1'b0;
          end
        end
      end
    end
  end

  // fill buffers hold data only
  always @(posedge clk) begin
    for (i = 0; i < MSHRS; i = i + 1) begin
      if (gm_icache_beat && (gm_icache_r_id_q == i[GM_AXI_ID_W-1:0])) begin
        gm_icache_mshr_fill_q[i*LINE_W+gm_icache_beat_half*GM_AXI_DATA_W+:GM_AXI_DATA_W] <=
            gm_icache_r_data_q;
      end
    end
  end

  assign gm_icache_mshr_valid = gm_icache_mshr_valid_q;
  assign gm_icache_mshr_pline = gm_icache_mshr_pline_q;
  assign gm_icache_mshr_set = gm_icache_mshr_set_q;
  assign gm_icache_mshr_way = gm_icache_mshr_way_q;
  assign gm_icache_mshr_install = gm_icache_mshr_install_q;
  assign gm_icache_mshr_poison = gm_icache_mshr_poison_q;
  assign gm_icache_mshr_done = gm_icache_mshr_done_q;
  assign gm_icache_mshr_err = gm_icache_mshr_err_q;
  assign gm_icache_mshr_fill = gm_icache_mshr_fill_q;

  wire gm_icache_unused_ok;

  assign gm_icache_unused_ok = &{1'b0, gm_ifu_r_last};

endmodule
