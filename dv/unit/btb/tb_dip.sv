module tb_dip;

  `include "gm_defs.vh"

  parameter integer SEED = 1;

  localparam integer N = 10;
  localparam integer RETS = 24;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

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
  logic [GM_VA_W-1:0] ras_top;
  logic ahead;
  logic [GM_DIP_AHEAD_W-1:0] ahead_dip;
  logic restore;
  logic [GM_DIP_SNAP_W-1:0] restore_dip;
  logic [GM_VA_W-1:0] restart_pc;
  logic trn_valid;
  logic [GM_TR_W-1:0] trn_rec;
  logic urgent;

  wire ret_valid;
  wire [GM_DINFO_W-1:0] ret_dinfo;
  wire two_valid;
  wire [GM_DINFO_W-1:0] two_dinfo;
  wire stall;
  wire [GM_DIP_META_W-1:0] meta;
  wire [GM_DIP_SNAP_W-1:0] snap;
  wire trn_ready;

  gm_dip dut (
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
      .gm_ras_top_p0(ras_top),
      .gm_dip_ret_valid_p0(ret_valid),
      .gm_dip_ret_dinfo_p0(ret_dinfo),
      .gm_dip_two_valid_p0(two_valid),
      .gm_dip_two_dinfo_p0(two_dinfo),
      .gm_dip_stall_p0(stall),
      .gm_dip_meta_p0(meta),
      .gm_dip_snap_p0(snap),
      .gm_iag_ahead_p0(ahead),
      .gm_iag_ahead_dip(ahead_dip),
      .gm_iag_restore_p0(restore),
      .gm_iag_restore_dip(restore_dip),
      .gm_iag_restart_pc(restart_pc),
      .gm_iag_ret_early(1'b0),
      .gm_iag_ret_early_pc('0),
      .gm_iag_rdr_early(1'b0),
      .gm_ghm_trn_dip_valid(trn_valid),
      .gm_ghm_trn_dip_rec(trn_rec),
      .gm_ghm_trn_urgent(urgent),
      .gm_dip_trn_ready(trn_ready)
  );

  // a loop of blocks that fall through into each other, and a set of return targets
  logic [GM_VA_W-1:0] blk_pc[N];
  logic [GM_DINFO_W-1:0] blk_di[N];
  logic [GM_VA_W-1:0] ret_pc[RETS];
  logic [GM_DINFO_W-1:0] ret_di[RETS];

  function automatic logic [GM_DIP_TWO_IDX_W-1:0] two_index(input logic [GM_VA_W-1:0] a);
    return a[1+:GM_DIP_TWO_IDX_W] ^ a[GM_DIP_TWO_IDX_HI_LSB+:GM_DIP_TWO_IDX_W] ^
        a[GM_DIP_TWO_IDX_TOP_LSB+:GM_DIP_TWO_IDX_W];
  endfunction

  // positions that share a two-ahead slot would evict each other, so the loop avoids them
  function automatic bit slots_clash();
    for (int i = 0; i < N; i++)
    for (int j = i + 1; j < N; j++)
    if (two_index(
            blk_pc[(i+N-2)%N]
        ) == two_index(
            blk_pc[(j+N-2)%N]
        ) && blk_pc[(i+N-1)%N][GM_DIP_FLIGHT_BIT] == blk_pc[(j+N-1)%N][GM_DIP_FLIGHT_BIT])
      return 1;
    return 0;
  endfunction

  task automatic build();
    do begin
      for (int i = 0; i < N; i++) begin
        blk_pc[i] = 56'h0000_0000_0800_0000 + 56'($urandom_range(0, 1 << 20) * 2);
        blk_di[i] = 21'($urandom());
      end
    end while (slots_clash());
    for (int i = 0; i < RETS; i++) begin
      ret_pc[i] = 56'h0000_0000_1000_0000 + 56'($urandom_range(0, 1 << 22) * 2);
      ret_di[i] = 21'($urandom());
    end
  endtask

  logic [GM_TR_W-1:0] queue[$];
  int errors = 0;
  int writes = 0;
  int last_urgent = 0;
  int unsafe_stalls = 0;
  bit urgent_on = 0;
  bit train_on = 1;

  always @(posedge clk) if (dut.gm_dip_wr_go) writes <= writes + 1;

  task automatic fail(input string what);
    errors++;
    if (errors < 20) $display("ERROR t=%0t %s", $time, what);
  endtask

  function automatic logic [GM_TR_W-1:0] fall_record(input int i, input logic [GM_DIP_META_W-1:0] m,
                                                     input logic [GM_DINFO_W-1:0] used);
    logic [GM_TR_W-1:0] r;
    int p;
    p = (i + N - 1) % N;
    r = '0;
    r[GM_TR_PC_LSB+:GM_VA_W] = blk_pc[i];
    r[GM_TR_PDI_LSB+:GM_DINFO_W] = blk_di[i];
    r[GM_TR_PDIV_BIT] = 1'b1;
    r[GM_TR_DINFO_LSB+:GM_DINFO_W] = used;
    r[GM_TR_DSRC_LSB+:GM_DSRC_W] = m[GM_DIP_M_HIT_BIT] ? GM_DSRC_TWO : GM_DSRC_NONE;
    r[GM_TR_OWNER_LSB+:GM_OWNER_W] = owner;
    r[GM_TR_REACH_LSB+:GM_REACH_W] = GM_REACH_FALL;
    r[GM_TR_PREVV_BIT] = 1'b1;
    r[GM_TR_PREV_PC_LSB+:GM_VA_W] = blk_pc[p];
    r[GM_TR_PREV_EXIT_LSB+:GM_EXIT_W] = GM_EXIT_FALL;
    r[GM_TR_DIPM_LSB+:GM_DIP_META_W] = m;
    return r;
  endfunction

  function automatic logic [GM_TR_W-1:0] ret_record(input int j);
    logic [GM_TR_W-1:0] r;
    r = '0;
    r[GM_TR_PC_LSB+:GM_VA_W] = ret_pc[j];
    r[GM_TR_PDI_LSB+:GM_DINFO_W] = ret_di[j];
    r[GM_TR_PDIV_BIT] = 1'b1;
    r[GM_TR_OWNER_LSB+:GM_OWNER_W] = owner;
    r[GM_TR_REACH_LSB+:GM_REACH_W] = GM_REACH_RET;
    r[GM_TR_PREVV_BIT] = 1'b1;
    r[GM_TR_PREV_EXIT_LSB+:GM_EXIT_W] = GM_EXIT_SLOT1;
    return r;
  endfunction

  // one clock of the loop
  int pos;
  bit check_on;
  int checks = 0;
  int probe = 0;
  logic [1:0] seen_v[int];
  logic [GM_DINFO_W-1:0] seen_d[int];
  logic [GM_DIP_META_W-1:0] seen_m[int];
  bit record_on = 0;
  bit compare_on = 0;
  int compared = 0;

  task automatic step(input bit allow_adv, input int hold_pct = 10);
    int i;
    bit go;
    @(negedge clk);
    i = pos % N;
    pc = blk_pc[i];
    valid = 1'b1;
    ras_top = ret_pc[probe%RETS];
    urgent = urgent_on && ($urandom_range(0, 3) == 0);
    trn_valid = queue.size() > 0 && $urandom_range(0, 4) != 0;
    trn_rec = (queue.size() > 0) ? queue[0] : '0;
    #1;
    go  = allow_adv && !stall && ($urandom_range(0, 99) >= hold_pct);
    adv = go;
    if (stall && !last_urgent) unsafe_stalls++;
    last_urgent = urgent;
    #1;
    if (trn_valid && trn_ready) void'(queue.pop_front());
    if (!go) return;
    if (compare_on && seen_v.exists(pos)) begin
      compared++;
      if (seen_v[pos] != {1'b0, two_valid} || seen_d[pos] != two_dinfo || seen_m[pos] != meta)
        fail($sformatf("position %0d differs after restore", pos));
    end
    if (record_on) begin
      seen_v[pos] = {1'b0, two_valid};
      seen_d[pos] = two_dinfo;
      seen_m[pos] = meta;
    end
    if (check_on) begin
      checks++;
      if (!two_valid) fail($sformatf("block %0d: two-ahead miss", i));
      else if (two_dinfo != blk_di[i])
        fail($sformatf("block %0d: dinfo %h expected %h", i, two_dinfo, blk_di[i]));
    end
    if (train_on) queue.push_back(fall_record(i, meta, two_dinfo));
    pos++;
  endtask

  task automatic run(input int laps, input bit chk, input int hold_pct = 10);
    int target;
    target   = pos + laps * N;
    check_on = chk;
    while (pos < target) step(1, hold_pct);
    check_on = 0;
  endtask

  task automatic drain();
    int guard;
    bit keep;
    keep = train_on;
    train_on = 0;
    guard = 0;
    while ((queue.size() > 0 || dut.gm_dip_pend_t_q != 0) && guard < 4000) begin
      step(1, 50);
      guard++;
    end
    if (guard == 4000) fail("training did not drain");
    train_on = keep;
  endtask

  task automatic redirect(input int x, input bit cold, input logic [GM_DIP_SNAP_W-1:0] saved,
                          input bit do_flush = 0, input bit force_restore = 0);
    @(negedge clk);
    adv = 1'b0;
    trn_valid = 1'b0;
    urgent = 1'b0;
    last_urgent = 0;
    rdr_valid = 1'b1;
    rdr_kind = cold ? GM_RDR_SERIAL : GM_RDR_MISPRED;
    rdr_cold = cold;
    // the read stage of the checkpoint is presented again one cycle ahead of the restore
    ahead = !cold || force_restore;
    ahead_dip = saved[GM_DIP_S_RD_IDX_LSB+:GM_DIP_AHEAD_W];
    flush[GM_FL_DIP] = do_flush;
    pc = blk_pc[x%N];
    @(negedge clk);
    rdr_valid = 1'b0;
    rdr_cold = 1'b0;
    flush = '0;
    ahead = 1'b0;
    restore = !cold || force_restore;
    restore_dip = saved;
    pos = x;
    @(negedge clk);
    restore = 1'b0;
  endtask

  // the return-decode table answers one cycle after a block advances with the address on the
  // stack top, or after a restore with the restart address
  task automatic probe_ret(input logic [GM_VA_W-1:0] a, input bit via_restore, output bit v,
                           output logic [GM_DINFO_W-1:0] d);
    @(negedge clk);
    adv = !via_restore;
    valid = 1'b1;
    trn_valid = 1'b0;
    ras_top = via_restore ? 56'h0 : a;
    pc = blk_pc[pos%N];
    restart_pc = via_restore ? a : 56'h0;
    restore = via_restore;
    restore_dip = snap;
    @(negedge clk);
    adv = 1'b0;
    restore = 1'b0;
    #1;
    v = ret_valid;
    d = ret_dinfo;
  endtask

  task automatic train_ret(input int j);
    int guard;
    guard = 0;
    @(negedge clk);
    adv = 1'b0;
    trn_rec = ret_record(j);
    trn_valid = 1'b1;
    #1;
    while (!trn_ready && guard < 100) begin
      @(negedge clk);
      #1;
      guard++;
    end
    @(negedge clk);
    trn_valid = 1'b0;
  endtask

  // the record is taken at the first edge and the flush comes with the next one
  task automatic present_then_flush(input logic [GM_TR_W-1:0] rec);
    int guard;
    guard = 0;
    @(negedge clk);
    adv = 1'b0;
    trn_rec = rec;
    trn_valid = 1'b1;
    #1;
    while (!trn_ready && guard < 100) begin
      @(negedge clk);
      #1;
      guard++;
    end
    @(negedge clk);
    trn_valid = 1'b0;
    if (dut.gm_dip_pend_t_q == 0) fail("record not taken for a two-ahead update");
    rdr_valid = 1'b1;
    rdr_kind = GM_RDR_SERIAL;
    rdr_cold = 1'b1;
    flush[GM_FL_DIP] = 1'b1;
    pc = blk_pc[pos%N];
    @(negedge clk);
    rdr_valid = 1'b0;
    rdr_cold = 1'b0;
    flush = '0;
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
  int w0;
  int m;
  int hits;
  bit v;
  logic [GM_DINFO_W-1:0] d;
  logic [GM_DIP_SNAP_W-1:0] saved_snap;
  logic [GM_TR_W-1:0] taken[$];
  int wants;

  initial begin
    seed = SEED;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    build();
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
    ras_top = '0;
    ahead = 0;
    ahead_dip = '0;
    restore = 0;
    restore_dip = '0;
    restart_pc = '0;
    trn_valid = 0;
    trn_rec = '0;
    urgent = 0;
    pos = 0;
    check_on = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // a fallthrough chain without BTB entries is served by the two-ahead table
    e0 = errors;
    run(3, 0);
    drain();
    run(3, 1);
    result("two-ahead table serves a trained fallthrough chain", e0);

    e0 = errors;
    drain();
    w0 = writes;
    run(3, 1);
    drain();
    if (writes != w0) fail($sformatf("%0d writes in a trained chain", writes - w0));
    if (unsafe_stalls != 0) fail($sformatf("%0d stalls without urgent", unsafe_stalls));
    result("no writes and no stalls once trained", e0);

    // restore repeats the outputs of the checkpointed positions
    e0 = errors;
    train_on = 0;
    @(negedge clk);
    adv = 1'b0;
    pc  = blk_pc[pos%N];
    #1;
    saved_snap = snap;
    m = pos;
    record_on = 1;
    while (pos < m + 2 * N) step(1);
    record_on = 0;
    redirect(m, 0, saved_snap);
    compare_on = 1;
    while (pos < m + 2 * N) step(1);
    compare_on = 0;
    if (compared < 2 * N) fail($sformatf("only %0d positions compared", compared));
    result("restore repeats the two-ahead outputs", e0);

    // the port is busy every cycle, so training waits for urgent and then steals
    e0 = errors;
    train_on = 1;
    redirect(pos, 1, '0, 1);
    queue.delete();
    w0 = writes;
    run(4, 0, 0);
    if (writes != w0) fail("a write took the port without urgent");
    urgent_on = 1;
    run(6, 0, 0);
    urgent_on = 0;
    drain();
    run(2, 1);
    result("urgent training steals the port and converges", e0);

    // return-decode table
    e0 = errors;
    for (int j = 0; j < RETS; j++) begin
      train_ret(j);
      probe_ret(ret_pc[j], 0, v, d);
      if (!v || d != ret_di[j]) fail($sformatf("return target %0d: valid %0d dinfo %h", j, v, d));
    end
    hits = 0;
    for (int j = 0; j < RETS; j++) begin
      probe_ret(ret_pc[j], 0, v, d);
      if (v) hits++;
      if (v && d != ret_di[j]) fail($sformatf("return target %0d: wrong dinfo %h", j, d));
    end
    if (hits == 0) fail("return table kept nothing");
    probe_ret(ret_pc[RETS-1], 1, v, d);
    if (!v || d != ret_di[RETS-1]) fail("restore cycle does not read with the block address");
    // the stack top moves while the return target waits, and the answer stays
    ras_top = ret_pc[0] + 2;
    repeat (3) @(negedge clk);
    #1;
    if (!ret_valid || ret_dinfo != ret_di[RETS-1]) fail("return answer lost while the block waits");
    probe_ret(ret_pc[RETS-1] + 2, 0, v, d);
    if (v) fail("return table hit an untrained address");
    result("return-decode table", e0);

    // another owner sees nothing
    e0 = errors;
    part_en = 1;
    owner = 6'h21;
    redirect(pos, 1, saved_snap, 0, 1);
    queue.delete();
    train_on = 0;
    hits = 0;
    for (int k = 0; k < 2 * N; k++) begin
      step(1);
      if (two_valid) hits++;
    end
    probe_ret(ret_pc[RETS-1], 0, v, d);
    if (v) hits++;
    if (hits != 0) fail($sformatf("%0d hits on entries of another owner", hits));
    result("owner partitioning", e0);

    // flush and disable
    e0 = errors;
    part_en = 0;
    owner = 6'h3;
    redirect(pos, 1, '0, 1);
    hits = 0;
    for (int k = 0; k < 2 * N; k++) begin
      step(1);
      if (two_valid) hits++;
    end
    probe_ret(ret_pc[RETS-1], 0, v, d);
    if (v) hits++;
    enable[GM_EN_DIP] = 1'b0;
    redirect(pos, 1, '0);
    train_on = 1;
    w0 = writes;
    for (int k = 0; k < 2 * N; k++) begin
      step(1);
      if (two_valid || ret_valid) hits++;
    end
    train_ret(0);
    probe_ret(ret_pc[0], 0, v, d);
    if (v) hits++;
    if (hits != 0 || writes != w0) fail("flushed or disabled tables hit or trained");
    result("flush and disable", e0);

    // a two-ahead update taken just before a flush is dropped with the table
    e0 = errors;
    enable[GM_EN_DIP] = 1'b1;
    redirect(pos, 1, '0, 1);
    queue.delete();
    train_on = 0;
    run(1, 0);
    train_on = 1;
    run(1, 0, 0);
    train_on = 0;
    taken = queue;
    queue.delete();
    wants = 0;
    foreach (taken[j]) begin
      if (!taken[j][GM_TR_DIPM_LSB+GM_DIP_M_LOOK_BIT]) continue;
      wants++;
      present_then_flush(taken[j]);
      hits = 0;
      for (int k = 0; k < 2 * N; k++) begin
        step(1);
        if (two_valid) hits++;
      end
      if (hits != 0) fail($sformatf("record %0d written after the flush: %0d hits", j, hits));
    end
    if (wants == 0) fail("no record looked the table up");
    result("flush drops a two-ahead update in progress", e0);

    $display("unit-dip: %0d checks, %0d passed, %0d failed", checks, passed, failed);
    $finish;
  end

  initial begin
    #20000000;
    $display("FAIL timeout");
    $display("unit-dip: 0 passed, 1 failed");
    $finish;
  end

endmodule
