module tb_btb;

  `include "gm_defs.vh"

  parameter integer BTB_ENTRIES = 4096;
  parameter integer SEED = 1;

  localparam integer N = 12;
  localparam integer WARM = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // stimulus
  logic adv;
  logic valid;
  logic [GM_VA_W-1:0] pc;
  logic rdr_valid;
  logic [GM_RDR_W-1:0] rdr_kind;
  logic rdr_cold;
  logic [GM_EN_W-1:0] enable;
  logic [GM_FL_W-1:0] flush;
  logic part_en;
  logic [GM_OWNER_W-1:0] owner;
  logic [GM_PATH_W-1:0] path;
  logic ahead;
  logic [GM_BTB_AHEAD_W-1:0] ahead_btb;
  logic restore;
  logic [GM_BTB_SNAP_W-1:0] restore_btb;
  logic trn_valid;
  logic [GM_TR_W-1:0] trn_rec;
  logic urgent;

  wire [GM_BTBE_W-1:0] way0;
  wire [GM_BTBE_W-1:0] way1;
  wire [1:0] hit;
  wire stall;
  wire [GM_BTB_META_W-1:0] meta;
  wire [GM_BTB_SNAP_W-1:0] snap;
  wire trn_ready;

  gm_btb #(
      .BTB_ENTRIES(BTB_ENTRIES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .gm_iag_adv_p0(adv),
      .gm_iag_valid_p0(valid),
      .gm_iag_pc_p0(pc),
      .gm_iag_rdr_valid(rdr_valid),
      .gm_iag_rdr_kind(rdr_kind),
      .gm_iag_rdr_cold(rdr_cold),
      .gm_cfg_enable(enable),
      .gm_cfg_flush(flush),
      .gm_cfg_part_en(part_en),
      .gm_cfg_owner(owner),
      .gm_ghm_path(path),
      .gm_btb_way0_p0(way0),
      .gm_btb_way1_p0(way1),
      .gm_btb_hit_p0(hit),
      .gm_btb_stall_p0(stall),
      .gm_btb_meta_p0(meta),
      .gm_btb_snap_p0(snap),
      .gm_iag_ahead_p0(ahead),
      .gm_iag_ahead_btb(ahead_btb),
      .gm_iag_restore_p0(restore),
      .gm_iag_restore_btb(restore_btb),
      .gm_ghm_trn_btb_valid(trn_valid),
      .gm_ghm_trn_btb_rec(trn_rec),
      .gm_ghm_trn_urgent(urgent),
      .gm_btb_trn_ready(trn_ready)
  );

  // program: a loop of N blocks
  logic [GM_VA_W-1:0] blk_pc[N];
  logic [GM_DINFO_W-1:0] blk_di[N];
  logic [1:0] blk_exit[N];
  logic [GM_VA_W-1:0] blk_tgt0[N];
  logic [GM_VA_W-1:0] blk_tgt1[N];

  function automatic logic [GM_SLOT_W-1:0] slot(input logic [2:0] kind, input logic [3:0] off);
    return {1'b1, kind, off};
  endfunction

  function automatic logic [GM_VA_W-1:0] new_start(input int i);
    logic [GM_VA_W-1:0] a;
    // a few blocks sit next to a 2 MB boundary so that targets use every region code
    if (i % 4 == 1) a = 56'h0000_0000_1f_ff00 + 56'($urandom_range(0, 127) * 2);
    else if (i % 4 == 3) a = 56'h0000_0000_20_0000 + 56'($urandom_range(0, 127) * 2);
    else a = 56'h0000_0000_30_0000 + 56'($urandom_range(0, 32767) * 2);
    return a;
  endfunction

  task automatic build_program();
    logic [GM_VA_W-1:0] start, limit, line_end;
    int endo, kind;
    start = new_start(0);
    for (int i = 0; i < N; i++) begin
      blk_pc[i] = start;
      line_end = {start[GM_VA_W-1:6], 6'd0} + 64;
      limit = (start + 32 < line_end) ? start + 32 : line_end;
      endo = int'((limit - start) / 2) - 1;
      kind = (i == N - 1) ? 2 + (i % 2) : int'($urandom_range(0, 3));
      blk_tgt0[i] = '0;
      blk_tgt1[i] = '0;
      case (kind)
        0: begin
          blk_di[i]   = {1'b0, 4'(endo), 8'd0, 8'd0};
          blk_exit[i] = GM_EXIT_FALL;
        end
        1: begin
          blk_di[i]   = {1'b0, 4'(endo), 8'd0, slot(GM_TYPE_COND, 4'(endo / 2))};
          blk_exit[i] = GM_EXIT_FALL;
          blk_tgt0[i] = new_start(i + 7);
        end
        2: begin
          blk_di[i]   = {1'b0, 4'(endo), slot(GM_TYPE_JUMP, 4'(endo)), 8'd0};
          blk_exit[i] = GM_EXIT_SLOT1;
          blk_tgt1[i] = (i == N - 1) ? blk_pc[0] : new_start(i + 1);
        end
        default: begin
          blk_di[i]   = {1'b0, 4'(endo), slot(GM_TYPE_JUMP, 4'(endo)), slot(GM_TYPE_COND, 4'(0))};
          blk_exit[i] = GM_EXIT_SLOT0;
          blk_tgt0[i] = (i == N - 1) ? blk_pc[0] : new_start(i + 1);
          blk_tgt1[i] = new_start(i + 5);
        end
      endcase
      start = (blk_exit[i] == GM_EXIT_FALL) ? limit :
          (blk_exit[i] == GM_EXIT_SLOT0) ? blk_tgt0[i] : blk_tgt1[i];
    end
  endtask

  // one block that jumps to itself: every record updates the row of the one before it
  task automatic build_self_loop();
    logic [GM_VA_W-1:0] start;
    start = new_start(0);
    for (int i = 0; i < N; i++) begin
      blk_pc[i]   = start;
      blk_di[i]   = {1'b0, 4'd7, slot(GM_TYPE_JUMP, 4'd7), slot(GM_TYPE_COND, 4'd2)};
      blk_exit[i] = GM_EXIT_SLOT1;
      blk_tgt0[i] = start + 56'h40;
      blk_tgt1[i] = start;
    end
  endtask

  // a straight run of equal fallthrough blocks that ends with a jump back to its start
  task automatic build_straight_run();
    logic [GM_VA_W-1:0] start;
    start = 56'h0000_0000_30_0000 + 56'($urandom_range(0, 255) * 64);
    for (int i = 0; i < N; i++) begin
      blk_pc[i]   = start + 56'(32 * i);
      blk_di[i]   = {1'b0, 4'd15, 8'd0, slot(GM_TYPE_COND, 4'd7)};
      blk_exit[i] = GM_EXIT_FALL;
      blk_tgt0[i] = start + 56'h1000 + 56'(64 * i);
      blk_tgt1[i] = '0;
    end
    blk_di[N-1]   = {1'b0, 4'd15, slot(GM_TYPE_JUMP, 4'd15), slot(GM_TYPE_COND, 4'd7)};
    blk_exit[N-1] = GM_EXIT_SLOT1;
    blk_tgt1[N-1] = start;
  endtask

  function automatic bit needs_entry(input int i);
    int p;
    p = (i + N - 1) % N;
    return blk_di[i][GM_SLOT_VALID_BIT] || blk_di[i][GM_DI_SLOT1_LSB+GM_SLOT_VALID_BIT] ||
        (blk_exit[p] != GM_EXIT_FALL);
  endfunction

  function automatic logic [GM_BTBT_W-1:0] encode(input logic [GM_VA_W-1:0] target,
                                                  input logic [GM_VA_W-1:0] start);
    logic [1:0] region;
    if ((target >> 21) == (start >> 21)) region = GM_REGION_SAME;
    else if ((target >> 21) == (start >> 21) + 1) region = GM_REGION_UP;
    else region = GM_REGION_DOWN;
    return {region, target[20:1]};
  endfunction

  // training queue of 16 records: a full queue drops, more than half full is urgent
  logic [GM_TR_W-1:0] queue[$];
  logic [GM_TR_W-1:0] last_rec;
  logic last_valid;
  int errors = 0;
  int checks = 0;
  int writes = 0;
  int merges = 0;
  int stalls = 0;
  int unsafe_stalls = 0;
  bit urgent_on = 0;
  bit last_urgent = 0;
  bit last_held = 0;
  bit train_on = 1;
  bit hold_queue = 0;

  always @(posedge clk) begin
    if ($test$plusargs("trace") && dut.gm_btb_trn_wr_go)
      $display("t=%0t write way %0d row %h", $time, dut.gm_btb_trn_wr_way, dut.gm_btb_trn_wr_row);
    if ($test$plusargs("trace") && dut.u_train.gm_btb_merge)
      $display(
          "t=%0t merge tag %h predecessor %0d way %0d alloc %0d write %0d need %b",
          $time,
          dut.u_train.gm_btb_c_op_t2_q[dut.u_train.OP_TAG_LSB+:GM_BTB_TAG_W],
          dut.u_train.gm_btb_in_b,
          dut.u_train.gm_btb_m_way,
          dut.u_train.u_merge.gm_btb_m_alloc,
          dut.u_train.gm_btb_m_push,
          dut.u_train.gm_btb_c_op_t2_q[dut.u_train.OP_NEED_LSB+:2]
      );
    if (dut.gm_btb_trn_wr_go) writes <= writes + 1;
    if (dut.u_train.gm_btb_merge) merges <= merges + 1;
    if (stall) stalls <= stalls + 1;
  end

  task automatic fail(input string what);
    errors++;
    if (errors < 20) $display("ERROR t=%0t %s", $time, what);
  endtask

  // one position of the loop, as final selection would see it
  int pos;
  logic [GM_PATH_W-1:0] model_path;
  logic [GM_BTBE_W-1:0] prev_entry;
  logic prev_entry_ok;
  int prev_hit_way;
  bit check_on;

  task automatic make_record(input int i, input logic [1:0] h, input logic [GM_BTBE_W-1:0] e,
                             input logic [GM_BTB_META_W-1:0] m);
    logic [GM_TR_W-1:0] r;
    int p;
    logic [1:0] pexit;
    p = (i + N - 1) % N;
    r = '0;
    pexit = (h != 2'b00) ? blk_exit[i] : GM_EXIT_FALL;
    r[GM_TR_PC_LSB+:GM_VA_W] = blk_pc[i];
    r[GM_TR_PDI_LSB+:GM_DINFO_W] = blk_di[i];
    r[GM_TR_PDIV_BIT] = 1'b1;
    r[GM_TR_DINFO_LSB+:GM_DINFO_W] = (h != 2'b00) ? e[GM_BTBE_DINFO_LSB+:GM_DINFO_W] : '0;
    r[GM_TR_DSRC_LSB+:GM_DSRC_W] = (h != 2'b00) ? GM_DSRC_OWN : GM_DSRC_NONE;
    r[GM_TR_PEXIT_LSB+:GM_EXIT_W] = pexit;
    r[GM_TR_REXIT_LSB+:GM_EXIT_W] = blk_exit[i];
    r[GM_TR_TGT0_LSB+:GM_VA_W] = blk_tgt0[i];
    r[GM_TR_TGT1_LSB+:GM_VA_W] = blk_tgt1[i];
    r[GM_TR_MISP_BIT] = pexit != blk_exit[i];
    r[GM_TR_OWNER_LSB+:GM_OWNER_W] = owner;
    r[GM_TR_REACH_LSB+:GM_REACH_W] = !last_valid ? GM_REACH_RESTART :
        (blk_exit[p] == GM_EXIT_FALL) ? GM_REACH_FALL : GM_REACH_TAKEN;
    r[GM_TR_WAYS_LSB+:3] = e[GM_BTBE_WAYS_LSB+:3];
    r[GM_TR_BTBHIT_LSB+:2] = h;
    r[GM_TR_FTDI_LSB+:GM_DINFO_W] = e[GM_BTBE_FTDI_LSB+:GM_DINFO_W];
    r[GM_TR_FTDIV_BIT] = (h != 2'b00) && e[GM_BTBE_FTDI_VALID_BIT];
    r[GM_TR_BTBM_LSB+:GM_BTB_META_W] = m;
    if (last_valid) begin
      r[GM_TR_PREVV_BIT] = 1'b1;
      r[GM_TR_PREV_PC_LSB+:GM_VA_W] = last_rec[GM_TR_PC_LSB+:GM_VA_W];
      r[GM_TR_PREV_EXIT_LSB+:GM_EXIT_W] = last_rec[GM_TR_REXIT_LSB+:GM_EXIT_W];
      r[GM_TR_PREV_HIT_LSB+:2] = last_rec[GM_TR_BTBHIT_LSB+:2];
      r[GM_TR_PREV_WAYS_LSB+:3] = last_rec[GM_TR_WAYS_LSB+:3];
      r[GM_TR_PREV_BTBM_LSB+:GM_BTB_META_W] = last_rec[GM_TR_BTBM_LSB+:GM_BTB_META_W];
      r[GM_TR_PREV_FTDI_LSB+:GM_DINFO_W] = last_rec[GM_TR_FTDI_LSB+:GM_DINFO_W];
      r[GM_TR_PREV_FTDIV_BIT] = last_rec[GM_TR_FTDIV_BIT];
    end
    last_rec   = r;
    last_valid = 1'b1;
    if (train_on && queue.size() < 16) queue.push_back(r);
  endtask

  // expected content of the entry that serves block i, from the program alone
  task automatic check_position(input int i, input logic [1:0] h, input logic [GM_BTBE_W-1:0] e);
    int p;
    int w;
    p = (i + N - 1) % N;
    w = h[0] ? 0 : 1;
    if (!needs_entry(i)) return;
    checks++;
    if (h == 2'b00) begin
      fail($sformatf("block %0d pc %h: no hit, meta %h", i, blk_pc[i], meta));
      return;
    end
    if (e[GM_BTBE_DINFO_LSB+:GM_DINFO_W] != blk_di[i])
      fail($sformatf(
           "block %0d: dinfo %h expected %h", i, e[GM_BTBE_DINFO_LSB+:GM_DINFO_W], blk_di[i]));
    if (blk_di[i][GM_SLOT_VALID_BIT] && e[GM_BTBE_TGT0_LSB+:GM_BTBT_W] != encode(
            blk_tgt0[i], blk_pc[i]
        ))
      fail($sformatf(
           "block %0d: target 0 %h expected %h",
           i,
           e[GM_BTBE_TGT0_LSB+:GM_BTBT_W],
           encode(
               blk_tgt0[i], blk_pc[i]
           )
           ));
    if (blk_di[i][GM_DI_SLOT1_LSB+GM_SLOT_VALID_BIT] && e[GM_BTBE_TGT1_LSB+:GM_BTBT_W] != encode(
            blk_tgt1[i], blk_pc[i]
        ))
      fail($sformatf(
           "block %0d: target 1 %h expected %h",
           i,
           e[GM_BTBE_TGT1_LSB+:GM_BTBT_W],
           encode(
               blk_tgt1[i], blk_pc[i]
           )
           ));
    if (prev_entry_ok && needs_entry(p)) begin
      if (blk_exit[p] == GM_EXIT_FALL &&
          (!prev_entry[GM_BTBE_FTDI_VALID_BIT] ||
           prev_entry[GM_BTBE_FTDI_LSB+:GM_DINFO_W] != blk_di[i]))
        fail($sformatf(
             "block %0d: successor dinfo %h expected %h",
             p,
             prev_entry[GM_BTBE_FTDI_LSB+:GM_DINFO_W],
             blk_di[i]
             ));
      // the way bit only breaks a tie, and a tie trains it to the way that keeps the entry
      if (h == 2'b11 && prev_entry[GM_BTBE_WAYS_LSB+blk_exit[p]])
        fail($sformatf("block %0d: way bit of exit %0d names way 1 although both ways match", p,
                       blk_exit[p]));
    end
  endtask

  // saved outputs for the restore check
  logic [GM_BTBE_W-1:0] seen_way0[int];
  logic [GM_BTBE_W-1:0] seen_way1[int];
  logic [1:0] seen_hit[int];
  logic [GM_BTB_META_W-1:0] seen_meta[int];
  bit record_on = 0;
  bit compare_on = 0;
  int compared = 0;

  // one clock: drive at the falling edge, sample, decide
  task automatic step(input bit allow_adv);
    int i;
    logic [1:0] h;
    logic [GM_BTBE_W-1:0] e;
    bit go;
    @(negedge clk);
    i = pos % N;
    pc = blk_pc[i];
    valid = 1'b1;
    path = model_path;
    urgent = queue.size() > 8 || (urgent_on && ($urandom_range(0, 3) == 0));
    trn_valid = (queue.size() > 0) && !hold_queue;
    trn_rec = (queue.size() > 0) ? queue[0] : '0;
    #1;
    go  = allow_adv && !stall && ($urandom_range(0, 9) != 0);
    adv = go;
    // a steal needs an urgent queue, or the BTB holding more than half of its operation queue or
    // an operation that has waited 31 cycles
    if (stall && !last_urgent && !last_held) unsafe_stalls++;
    last_urgent = urgent;
    last_held = (dut.u_train.gm_btb_opq_count_t0_q > GM_BTB_OPQ_DEPTH / 2) ||
        dut.u_train.gm_btb_starved;
    #1;
    if (trn_valid && trn_ready) void'(queue.pop_front());
    if (!go) return;

    h = hit;
    if ($test$plusargs("trace"))
      $display("t=%0t pos %0d pc %h hit %b meta %h", $time, pos, pc, h, meta);
    e = h[0] ? way0 : way1;
    if (compare_on && seen_hit.exists(pos)) begin
      compared++;
      if (seen_hit[pos] != h || seen_way0[pos] != way0 || seen_way1[pos] != way1 ||
          seen_meta[pos] != meta)
        fail($sformatf("position %0d differs after restore", pos));
    end
    if (record_on) begin
      seen_hit[pos]  = h;
      seen_way0[pos] = way0;
      seen_way1[pos] = way1;
      seen_meta[pos] = meta;
    end
    if (check_on) check_position(i, h, e);
    make_record(i, h, e, meta);
    prev_entry = e;
    prev_entry_ok = h != 2'b00;
    model_path = {model_path[GM_PATH_W-3:0], pc[2:1] ^ pc[4:3] ^ pc[6:5] ^ pc[8:7] ^ pc[10:9]};
    pos++;
  endtask

  task automatic run_laps(input int laps, input bit chk);
    int target;
    target = pos + laps * N;
    while (pos < target) begin
      check_on = chk;
      step(1);
    end
    check_on = 0;
  endtask

  // keep predicting without new records until training is idle; a held prediction side may
  // keep a bank busy for as long as it holds, so the loop keeps moving here
  task automatic drain();
    int guard;
    int quiet;
    int writes_before;
    guard = 0;
    quiet = 0;
    while (quiet < 2 * N && guard < 4000) begin
      writes_before = writes;
      step(1);
      if (writes == writes_before && !dut.u_train.gm_btb_rec_vld_t_q) quiet++;
      else quiet = 0;
      guard++;
    end
    if (guard == 4000) fail("training did not settle");
  endtask

  // empty the queue, stealing cycles as a queue more than half full would, then let it go quiet
  task automatic settle();
    int guard;
    guard = 0;
    urgent_on = 1;
    // the record taken in a step is seen as held only after the edge that takes it
    do begin
      step(1);
      @(posedge clk);
      #1;
      guard++;
    end while ((queue.size() > 0 || dut.u_train.gm_btb_rec_vld_t_q) && guard < 4000);
    urgent_on = 0;
    if (guard == 4000) fail("training queue did not empty");
    drain();
  endtask

  // redirect to position x; cold clears the pipeline, otherwise the checkpoint is restored
  task automatic redirect(input int x, input bit cold, input logic [GM_BTB_SNAP_W-1:0] saved,
                          input logic [GM_PATH_W-1:0] saved_path, input bit do_flush = 0,
                          input bit force_restore = 0, input bit set_owner = 0,
                          input bit new_part_en = 0, input logic [GM_OWNER_W-1:0] new_owner = '0);
    @(negedge clk);
    // an owner change takes effect with the cold restart of its serializing commit
    if (set_owner) begin
      part_en = new_part_en;
      owner = new_owner;
    end
    adv = 1'b0;
    trn_valid = 1'b0;
    urgent = 1'b0;
    last_urgent = 1'b0;
    last_held = 1'b0;
    flush[GM_FL_BTB] = do_flush;
    rdr_valid = 1'b1;
    rdr_kind = cold ? GM_RDR_SERIAL : GM_RDR_MISPRED;
    rdr_cold = cold;
    // the read stage of the checkpoint is presented again one cycle ahead of the restore
    ahead = !cold || force_restore;
    ahead_btb = saved[GM_BTB_S_RD_ROW_LSB+:GM_BTB_AHEAD_W];
    pc = blk_pc[x%N];
    @(negedge clk);
    rdr_valid = 1'b0;
    rdr_cold = 1'b0;
    flush = '0;
    ahead = 1'b0;
    restore = !cold || force_restore;
    restore_btb = saved;
    pos = x;
    model_path = saved_path;
    path = model_path;
    @(negedge clk);
    restore = 1'b0;
    last_valid = 1'b0;
    prev_entry_ok = 1'b0;
  endtask

  int cold_hits;

  task automatic expect_cold_misses(input int count);
    int first;
    first = pos;
    cold_hits = 0;
    while (pos < first + count) begin
      @(negedge clk);
      pc   = blk_pc[pos%N];
      path = model_path;
      #1;
      adv = 1'b1;
      if (hit != 2'b00) cold_hits++;
      model_path = {model_path[GM_PATH_W-3:0], pc[2:1] ^ pc[4:3] ^ pc[6:5] ^ pc[8:7] ^ pc[10:9]};
      pos++;
    end
    if (cold_hits != 0) fail($sformatf("%0d hits right after a cold restart", cold_hits));
  endtask

  // one record of a block with a conditional slot whose lookup of rows r0 and r1, column 0,
  // missed; gives the way and the allocation flag of its own-entry merge
  int alloc_way;
  bit alloc_new;

  task automatic train_block(input logic [GM_VA_W-1:0] a, input int r0, input int r1,
                             input int gap);
    logic [GM_TR_W-1:0] r;
    logic [GM_BTB_META_W-1:0] m;
    logic [GM_BTB_TAG_W-1:0] tag;
    int guard;
    m = '0;
    m[GM_BTB_M_ROW0_LSB+:GM_BTB_ROW_MAX_W] = GM_BTB_ROW_MAX_W'(r0);
    m[GM_BTB_M_ROW1_LSB+:GM_BTB_ROW_MAX_W] = GM_BTB_ROW_MAX_W'(r1);
    m[GM_BTB_M_LOOK_BIT] = 1'b1;
    r = '0;
    r[GM_TR_PC_LSB+:GM_VA_W] = a;
    r[GM_TR_PDI_LSB+:GM_DINFO_W] = {1'b0, 4'd15, 8'd0, slot(GM_TYPE_COND, 4'd3)};
    r[GM_TR_PDIV_BIT] = 1'b1;
    r[GM_TR_REXIT_LSB+:GM_EXIT_W] = GM_EXIT_FALL;
    r[GM_TR_TGT0_LSB+:GM_VA_W] = a + 56'h100;
    r[GM_TR_OWNER_LSB+:GM_OWNER_W] = owner;
    r[GM_TR_REACH_LSB+:GM_REACH_W] = GM_REACH_FALL;
    r[GM_TR_BTBM_LSB+:GM_BTB_META_W] = m;
    tag = a[GM_BTB_TAG_LO_LSB+:GM_BTB_TAG_W] ^ a[GM_BTB_TAG_HI_LSB+:GM_BTB_TAG_W];
    @(negedge clk);
    trn_rec   = r;
    trn_valid = 1'b1;
    #1;
    while (!trn_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    trn_valid = 1'b0;
    guard = 0;
    alloc_way = -1;
    while (alloc_way < 0 && guard < 100) begin
      #1;
      if (dut.u_train.gm_btb_merge && !dut.u_train.gm_btb_in_b &&
          dut.u_train.gm_btb_c_op_t2_q[dut.u_train.OP_TAG_LSB+:GM_BTB_TAG_W] == tag) begin
        alloc_way = int'(dut.u_train.gm_btb_m_way);
        alloc_new = dut.u_train.u_merge.gm_btb_m_alloc;
      end
      @(negedge clk);
      guard++;
    end
    if (alloc_way < 0) fail($sformatf("no own-entry merge for %h", a));
    repeat (gap) @(negedge clk);
  endtask

  int passed = 0;
  int failed = 0;

  task automatic result(input string name, input int errors_before);
    if (errors == errors_before) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endtask

  int seed;
  int e0;
  int m;
  int w0;
  logic [GM_BTB_SNAP_W-1:0] saved_snap;
  logic [GM_PATH_W-1:0] saved_path;
  logic [GM_BTB_META_W-1:0] late_meta;
  int first;
  int target;
  int burst_cycles;
  int burst_merges;
  int burst_overlap;
  int x_way;
  int y_way;

  initial begin
    seed = SEED;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    build_program();
    adv = 0;
    valid = 0;
    pc = '0;
    rdr_valid = 0;
    rdr_kind = GM_RDR_MISPRED;
    rdr_cold = 0;
    enable = '1;
    flush = '0;
    part_en = 0;
    owner = 6'h3;
    path = '0;
    model_path = '0;
    ahead = 0;
    ahead_btb = '0;
    restore = 0;
    restore_btb = '0;
    trn_valid = 0;
    trn_rec = '0;
    urgent = 0;
    pos = 0;
    last_valid = 0;
    prev_entry_ok = 0;
    check_on = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // learn the loop, then every position must be served from its own entry
    e0 = errors;
    run_laps(WARM, 0);
    drain();
    run_laps(2, 0);
    drain();
    run_laps(3, 1);
    result("trained loop hits with the right entries", e0);

    // a trained loop writes nothing
    e0 = errors;
    drain();
    w0 = writes;
    run_laps(3, 1);
    drain();
    if (writes != w0) fail($sformatf("%0d writes in a trained loop", writes - w0));
    if (unsafe_stalls != 0) fail($sformatf("%0d stalls without a reason to steal", unsafe_stalls));
    result("no writes and no stalls once trained", e0);

    // a trained loop makes no operation at all, also across a one-cycle disable that drops the
    // state of the record taken before it
    e0 = errors;
    drain();
    w0 = merges;
    run_laps(1, 0);
    @(negedge clk);
    adv = 1'b0;
    trn_valid = 1'b0;
    enable[GM_EN_BTB] = 1'b0;
    @(negedge clk);
    enable[GM_EN_BTB] = 1'b1;
    run_laps(2, 0);
    drain();
    if (merges != w0) fail($sformatf("%0d operations in a trained loop", merges - w0));
    result("no operations once trained", e0);

    // checkpoint at position m+1, run on, restore, and see the same outputs again
    e0 = errors;
    train_on = 0;
    while (pos % N != 3) step(1);
    @(negedge clk);
    adv = 1'b0;
    pc = blk_pc[pos%N];
    trn_valid = 1'b0;
    #1;
    saved_snap = snap;
    saved_path = model_path;
    m = pos;
    record_on = 1;
    while (pos < m + 2 * N) step(1);
    record_on = 0;
    redirect(m, 0, saved_snap, saved_path);
    compare_on = 1;
    while (pos < m + 2 * N) step(1);
    compare_on = 0;
    if (compared < 2 * N) fail($sformatf("only %0d positions compared", compared));
    result("restore repeats the predictions of the checkpointed positions", e0);

    // cold restart: three positions without prediction, then hits again; a checkpoint offered
    // right after it was taken under the old mode and must not come back
    e0 = errors;
    redirect(pos, 1, saved_snap, model_path, 0, 1);
    expect_cold_misses(3);
    run_laps(2, 1);
    result("cold restart misses three positions and recovers", e0);

    // flush forgets everything, training brings it back
    e0 = errors;
    train_on = 1;
    redirect(pos, 1, '0, model_path, 1);
    queue.delete();
    expect_cold_misses(3);
    cold_hits = 0;
    for (int k = 0; k < N; k++) begin
      step(1);
      if (hit != 2'b00) cold_hits++;
    end
    if (cold_hits != 0) fail($sformatf("%0d hits in the first lap after a flush", cold_hits));
    drain();
    run_laps(3, 0);
    drain();
    run_laps(2, 1);
    result("flush clears, training restores", e0);

    // training under urgent steals: predictions still right, stalls allowed
    e0 = errors;
    urgent_on = 1;
    redirect(pos, 1, '0, model_path, 1);
    queue.delete();
    run_laps(WARM + 2, 0);
    urgent_on = 0;
    drain();
    run_laps(2, 1);
    if (stalls == 0) fail("urgent training never stole a cycle");
    result("urgent training steals and converges", e0);

    // partitioning: another owner sees nothing, then learns its own entries
    e0 = errors;
    redirect(pos, 1, '0, model_path, 0, 0, 1, 1, 6'h15);
    queue.delete();
    expect_cold_misses(3);
    cold_hits = 0;
    for (int k = 0; k < N; k++) begin
      step(1);
      if (hit != 2'b00) cold_hits++;
    end
    if (cold_hits != 0) fail($sformatf("%0d hits on entries of another owner", cold_hits));
    drain();
    run_laps(3, 0);
    drain();
    run_laps(2, 1);
    result("owner partitioning isolates and relearns", e0);

    // a block that jumps to itself trains its own entry as block and as predecessor
    e0 = errors;
    build_self_loop();
    redirect(pos, 1, '0, model_path, 1, 0, 1, 0, 6'h3);
    queue.delete();
    run_laps(WARM, 0);
    drain();
    run_laps(2, 0);
    drain();
    run_laps(2, 1);
    result("one-block loop merges rows between records", e0);

    // disabled: no hits, no training
    e0 = errors;
    enable[GM_EN_BTB] = 1'b0;
    redirect(pos, 1, '0, model_path);
    w0 = writes;
    cold_hits = 0;
    for (int k = 0; k < 2 * N; k++) begin
      step(1);
      if (hit != 2'b00) cold_hits++;
    end
    drain();
    if (cold_hits != 0 || writes != w0) fail("disabled table hit or trained");
    result("disabled table neither hits nor trains", e0);

    // one record per block, each looked up before any entry existed, trains the whole run
    e0 = errors;
    enable[GM_EN_BTB] = 1'b1;
    build_straight_run();
    train_on = 0;
    redirect(pos, 1, '0, model_path, 1);
    queue.delete();
    run_laps(1, 0);
    first = pos;
    train_on = 1;
    run_laps(1, 0);
    train_on = 0;
    settle();
    target = pos + N;
    while (pos < target) begin
      // the first record of the pass had no trained predecessor, so that link is not checked
      if (pos % N == first % N) prev_entry_ok = 1'b0;
      check_on = 1'b1;
      step(1);
    end
    check_on = 1'b0;
    result("one pass of records trains a run of equal blocks", e0);

    // a record whose lookup missed updates the entry that an older record allocated since
    e0 = errors;
    train_on = 1;
    run_laps(2, 0);
    settle();
    run_laps(1, 1);
    train_on = 0;
    settle();
    while (pos % N != 5) step(1);
    @(negedge clk);
    adv = 1'b0;
    trn_valid = 1'b0;
    pc = blk_pc[5];
    path = model_path;
    #1;
    if (hit == 2'b00) fail("block 5 misses before its entry is rewritten");
    late_meta = meta;
    late_meta[GM_BTB_M_HIT_LSB+:2] = 2'b00;
    blk_di[5] = {1'b0, 4'd15, 8'd0, slot(GM_TYPE_COND, 4'd3)};
    train_on = 1;
    make_record(5, 2'b00, '0, late_meta);
    train_on = 0;
    settle();
    run_laps(1, 1);
    result("a late record rewrites the entry that holds its tag", e0);

    // allocation takes an invalid entry first, way 0 before way 1, then the way the round-robin
    // bit names, which then toggles, so two new blocks in one full row pair take both ways and
    // keep them, whatever the gap between their records
    e0 = errors;
    train_on = 0;
    for (int gap = 0; gap < 6; gap++) begin
      redirect(pos, 1, '0, model_path, 1);
      queue.delete();
      adv = 1'b0;
      train_block(56'h30_0000, 5, 9, 2);
      if (alloc_way != 0 || !alloc_new) fail("the first block did not take way 0");
      train_block(56'h30_0040, 5, 9, 2);
      if (alloc_way != 1 || !alloc_new) fail("the second block did not take way 1");
      train_block(56'h30_0080, 5, 9, gap);
      x_way = alloc_way;
      train_block(56'h30_00c0, 5, 9, 2);
      y_way = alloc_way;
      if (x_way == y_way) fail($sformatf("two allocations with gap %0d took way %0d", gap, x_way));
      train_block(56'h30_0080, 5, 9, 2);
      if (alloc_new || alloc_way != x_way) fail($sformatf("block X lost its entry, gap %0d", gap));
      train_block(56'h30_00c0, 5, 9, 2);
      if (alloc_new || alloc_way != y_way) fail($sformatf("block Y lost its entry, gap %0d", gap));
    end
    result("allocation fills invalid entries, then alternates ways", e0);

    // a burst of records, most needing an own-entry and a predecessor operation that read both
    // ways, is taken while operations are in flight and trained at two cycles per operation at
    // most once the prediction side reads nothing
    e0 = errors;
    train_on = 0;
    redirect(pos, 1, '0, model_path, 1);
    queue.delete();
    hold_queue = 1;
    run_laps(1, 0);
    first = pos;
    train_on = 1;
    run_laps(1, 0);
    redirect(pos, 1, '0, model_path);
    hold_queue = 0;
    burst_cycles = 0;
    burst_merges = 0;
    burst_overlap = 0;
    adv = 1'b0;
    valid = 1'b0;
    while ((queue.size() > 0 || dut.u_train.gm_btb_rec_vld_t_q) && burst_cycles < 400) begin
      @(negedge clk);
      trn_valid = queue.size() > 0;
      trn_rec = (queue.size() > 0) ? queue[0] : '0;
      urgent = 1'b0;
      #1;
      if (trn_valid && trn_ready) void'(queue.pop_front());
      if (dut.u_train.gm_btb_merge) burst_merges++;
      if (dut.u_train.gm_btb_r_vld_t1_q && dut.u_train.gm_btb_c_vld_t2_q) burst_overlap++;
      burst_cycles++;
    end
    trn_valid = 1'b0;
    if (burst_merges < N) fail($sformatf("only %0d operations for a lap of missed lookups", burst_merges));
    if (burst_overlap == 0) fail("no two operations were ever in flight together");
    if (burst_cycles > 2 * burst_merges + 4)
      fail($sformatf("%0d operations took %0d cycles", burst_merges, burst_cycles));
    last_valid = 1'b0;
    prev_entry_ok = 1'b0;
    train_on = 0;
    run_laps(1, 0);
    target = pos + N;
    while (pos < target) begin
      // the first record of the burst had no trained predecessor, so that link is not checked
      if (pos % N == first % N) prev_entry_ok = 1'b0;
      check_on = 1'b1;
      step(1);
    end
    check_on = 1'b0;
    result("a burst of records is trained with operations in flight", e0);

    // reset in the middle of a run invalidates every stage, whatever the data flops hold
    e0 = errors;
    @(negedge clk);
    adv = 1'b0;
    trn_valid = 1'b0;
    pc = blk_pc[pos%N];
    path = model_path;
    #1;
    if (hit == 2'b00) fail("no hit before the reset");
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    queue.delete();
    last_valid = 1'b0;
    prev_entry_ok = 1'b0;
    expect_cold_misses(3);
    result("reset during a run misses three positions", e0);

    $display("unit-btb (%0d entries): %0d checks, %0d passed, %0d failed", BTB_ENTRIES, checks,
             passed, failed);
    $finish;
  end

  initial begin
    #20000000;
    $display("FAIL timeout");
    $display("unit-btb (%0d entries): 0 passed, 1 failed", BTB_ENTRIES);
    $finish;
  end

endmodule
