#include <algorithm>
#include <cstdint>
#include <cstdlib>
#include <cstdio>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vgm_ras.h"
#include "verilated.h"

#ifndef RAS_N
#define RAS_N 32
#endif
#ifndef FTQ_N
#define FTQ_N 32
#endif

namespace {

constexpr uint64_t kVaMask = (1ull << 56) - 1;
constexpr int kOpNone = 0;
constexpr int kOpPush = 1;
constexpr int kOpPop = 2;
constexpr int kOpPopPush = 3;
constexpr int kRdrSerial = 0;
constexpr int kRdrMispred = 1;
constexpr int kRdrRefetch = 2;
constexpr int kRdrMisfetch = 3;
constexpr int kEnRas = 4;
constexpr int kFlRas = 4;

// Return stack as the specification describes it: a circular array, a pointer to the next free slot,
// a count of valid entries, a filled flag that no checkpoint holds, and per-block checkpoints of
// pointer, count, top value and the value below the top.
struct RasModel {
  struct Checkpoint {
    int ptr = 0;
    int count = 0;
    uint64_t top = 0;
    uint64_t below = 0;
  };

  std::vector<uint64_t> slots = std::vector<uint64_t>(RAS_N, 0);
  std::vector<Checkpoint> saved = std::vector<Checkpoint>(FTQ_N);
  int ptr = 0;
  int count = 0;
  bool filled = false;
  uint64_t top = 0;

  static int wrap(int value) { return ((value % RAS_N) + RAS_N) % RAS_N; }

  // reset and a flush clear every slot
  void reset() {
    ptr = 0;
    count = 0;
    filled = false;
    top = 0;
    std::fill(slots.begin(), slots.end(), 0);
  }

  bool predicts() const { return filled || count > 0; }

  void apply(int op, uint64_t pc) {
    switch (op) {
      case kOpPush:
        slots[wrap(ptr)] = pc;
        ptr = wrap(ptr + 1);
        count = count < RAS_N ? count + 1 : RAS_N;
        top = pc;
        break;
      case kOpPop:
        ptr = wrap(ptr - 1);
        count = count > 0 ? count - 1 : 0;
        top = slots[wrap(ptr - 1)];
        break;
      default:
        break;
    }
    if (count == RAS_N) filled = true;
  }

  Checkpoint live() const { return Checkpoint{ptr, count, top, slots[wrap(ptr - 2)]}; }

  void restore(const Checkpoint& state) {
    ptr = state.ptr;
    count = state.count;
    top = state.top;
    slots[wrap(ptr - 1)] = top;
    slots[wrap(ptr - 2)] = state.below;
    if (count == RAS_N) filled = true;
  }
};

struct Bench {
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vgm_ras> dut;
  RasModel model;
  bool enabled = true;
  bool trace = std::getenv("GM_TRACE") != nullptr;
  int checks = 0;
  int errors = 0;
  uint64_t cycle = 0;
  std::string test;

  Bench() : context(new VerilatedContext), dut(new Vgm_ras(context.get())) {
    context->fatalOnError(false);
  }

  void idle_inputs() {
    dut->gm_iag_adv_p0 = 0;
    dut->gm_iag_rdr_valid = 0;
    dut->gm_iag_rdr_kind = 0;
    dut->gm_iag_rdr_ftq_idx = 0;
    dut->gm_iag_rdr_slot = 0;
    dut->gm_iag_rdr_offset = 0;
    dut->gm_iag_rdr_cold = 0;
    dut->gm_iag_ras_op_p0 = kOpNone;
    dut->gm_iag_ras_push_pc_p0 = 0;
    dut->gm_iag_rdr_ras_op = kOpNone;
    dut->gm_iag_rdr_ras_push_pc = 0;
    dut->gm_iag_ras_early = 0;
    dut->gm_iag_ras_early_idx = 0;
    dut->gm_iag_ras_early_op = kOpNone;
    dut->gm_iag_ras_early_push_pc = 0;
    dut->gm_cfg_flush = 0;
    dut->gm_cfg_enable = enabled ? 0x7f : (0x7f & ~(1 << kEnRas));
  }

  void tick() {
    dut->clk = 0;
    dut->eval();
    context->timeInc(1);
    dut->clk = 1;
    dut->eval();
    context->timeInc(1);
    ++cycle;
  }

  void reset() {
    dut->rst_n = 0;
    dut->gm_iag_valid_p0 = 0;
    dut->gm_iag_entry_p0 = 0;
    dut->gm_iag_pc_p0 = 0;
    dut->gm_iag_ftq_idx_p0 = 0;
    idle_inputs();
    tick();
    tick();
    dut->rst_n = 1;
    model.reset();
  }

  void expect(bool ok, const char* what, uint64_t seen, uint64_t want) {
    ++checks;
    if (!ok) {
      ++errors;
      if (errors <= 10) {
        std::printf("  %s: cycle %llu: %s: seen 0x%llx expected 0x%llx\n", test.c_str(),
                    (unsigned long long)cycle, what, (unsigned long long)seen,
                    (unsigned long long)want);
      }
    }
  }

  void compare() {
    dut->eval();
    bool want_valid = enabled && model.predicts();
    expect(dut->gm_ras_valid_p0 == want_valid, "valid", dut->gm_ras_valid_p0, want_valid);
    if (want_valid) {
      expect(dut->gm_ras_top_p0 == model.top, "top", dut->gm_ras_top_p0, model.top);
    }
  }

  // one prediction cycle: block in register at ftq index idx advances with op
  void advance(int idx, int op, uint64_t pc) {
    if (trace) {
      std::printf("%llu advance idx %d op %d pc %llx\n", (unsigned long long)cycle, idx, op,
                  (unsigned long long)pc);
    }
    idle_inputs();
    dut->gm_iag_valid_p0 = 1;
    dut->gm_iag_entry_p0 = 1;
    dut->gm_iag_ftq_idx_p0 = idx;
    dut->gm_iag_adv_p0 = 1;
    dut->gm_iag_ras_op_p0 = op;
    dut->gm_iag_ras_push_pc_p0 = pc & kVaMask;
    model.saved[idx] = model.live();
    if (enabled) model.apply(op, pc & kVaMask);
    tick();
    compare();
  }

  void hold(int idx) {
    idle_inputs();
    dut->gm_iag_valid_p0 = 1;
    dut->gm_iag_entry_p0 = 1;
    dut->gm_iag_ftq_idx_p0 = idx;
    dut->gm_iag_ras_op_p0 = kOpPush;
    dut->gm_iag_ras_push_pc_p0 = 0x123456;
    tick();
    compare();
  }

  // a fault block in the register holds its entry without being valid
  void redirect(int kind, int m, int op, uint64_t pc, int register_idx, bool register_fault = false) {
    if (trace) {
      std::printf("%llu redirect kind %d entry %d op %d\n", (unsigned long long)cycle, kind, m, op);
    }
    idle_inputs();
    dut->gm_iag_valid_p0 = !register_fault;
    dut->gm_iag_entry_p0 = 1;
    dut->gm_iag_ftq_idx_p0 = register_idx;
    dut->gm_iag_rdr_valid = 1;
    dut->gm_iag_rdr_kind = kind;
    dut->gm_iag_rdr_ftq_idx = m;
    dut->gm_iag_rdr_ras_op = op;
    dut->gm_iag_rdr_ras_push_pc = pc & kVaMask;

    // the repeated selection asks whether the state before block m holds a target
    const RasModel::Checkpoint& base = m == register_idx ? model.live() : model.saved[m];
    bool want_rdr_valid = enabled && (model.filled || base.count > 0);
    dut->eval();
    expect(dut->gm_ras_rdr_valid == want_rdr_valid, "redirect valid", dut->gm_ras_rdr_valid,
           want_rdr_valid);

    if (kind != kRdrRefetch) {
      // the block in the register saves the state before it in the repair cycle
      if (m == register_idx) model.saved[m] = model.live();
      model.restore(model.saved[m]);
      if (enabled) model.apply(op, pc & kVaMask);
    }
    tick();
    compare();
  }

  void flush() {
    idle_inputs();
    dut->gm_cfg_flush = 1 << kFlRas;
    model.reset();
    tick();
    compare();
  }
};

using TestFn = bool (*)(Bench&, uint32_t);

bool test_overflow_wrap(Bench& bench, uint32_t) {
  int idx = 0;
  const int total = RAS_N + 3;
  for (int i = 0; i < total; ++i) {
    bench.advance(idx, kOpPush, 0x1000 + 4 * i);
    idx = (idx + 1) % FTQ_N;
  }
  bench.expect(bench.dut->gm_ras_top_p0 == uint64_t(0x1000 + 4 * (total - 1)), "newest",
               bench.dut->gm_ras_top_p0, 0x1000 + 4 * (total - 1));
  // a filled stack keeps predicting past its count, round the ring
  for (int i = 0; i < 2 * RAS_N + 3; ++i) {
    uint64_t want = 0x1000 + 4 * (total - 1 - i % RAS_N);
    bench.expect(bench.dut->gm_ras_valid_p0 && bench.dut->gm_ras_top_p0 == want, "unwind",
                 bench.dut->gm_ras_top_p0, want);
    bench.advance(idx, kOpPop, 0);
    idx = (idx + 1) % FTQ_N;
  }
  return bench.errors == 0;
}

// A return mispredicted to an address that cannot be fetched leaves a fault block in the
// register, which never advances. The trap's serializing commit names it and restores the
// state after the return's pop. The second lap puts the fault block on entry 1, whose
// checkpoint still holds the first lap.
bool test_fault_block(Bench& bench, uint32_t) {
  for (int lap = 0; lap < 2; ++lap) {
    int base = lap * (FTQ_N - 3);
    auto at = [&](int offset) { return (base + offset) % FTQ_N; };
    bench.advance(at(0), kOpPush, 0x100);
    bench.advance(at(1), kOpPush, 0x104);
    bench.advance(at(2), kOpPush, 0x108);
    bench.advance(at(3), kOpNone, 0);
    bench.hold(at(4));
    bench.redirect(kRdrMispred, at(3), kOpPop, 0, at(4));
    bench.redirect(kRdrSerial, at(4), kOpNone, 0, at(4), true);
    bench.expect(bench.dut->gm_ras_valid_p0 && bench.dut->gm_ras_top_p0 == 0x104, "top after the trap",
                 bench.dut->gm_ras_top_p0, 0x104);
    bench.advance(at(5), kOpPop, 0);
    bench.advance(at(6), kOpPop, 0);
    bench.advance(at(7), kOpPush, 0x200);
  }
  return bench.errors == 0;
}

// Filled on a squashed path, kept through the repair, cleared by a flush and by reset.
bool test_filled(Bench& bench, uint32_t) {
  int idx = 0;
  auto step = [&](int op, uint64_t pc) {
    bench.advance(idx, op, pc);
    idx = (idx + 1) % FTQ_N;
  };

  // one short of the depth never fills
  for (int i = 0; i < RAS_N - 1; ++i) step(kOpPush, 0x2000 + 4 * i);
  for (int i = 0; i < RAS_N - 1; ++i) step(kOpPop, 0);
  bench.expect(!bench.dut->gm_ras_valid_p0, "unfilled at zero", bench.dut->gm_ras_valid_p0, 0);
  step(kOpPop, 0);
  bench.expect(!bench.dut->gm_ras_valid_p0, "unfilled past zero", bench.dut->gm_ras_valid_p0, 0);
  step(kOpPush, 0x2ff0);
  step(kOpPop, 0);

  // the last push lands on a path that is squashed
  for (int i = 0; i < RAS_N - 1; ++i) step(kOpPush, 0x3000 + 4 * i);
  int wrong = idx;
  step(kOpPush, 0x3ee0);
  bench.hold(idx);
  bench.redirect(kRdrMispred, wrong, kOpNone, 0, idx);
  idx = (wrong + 1) % FTQ_N;
  bench.expect(bench.dut->gm_ras_top_p0 == uint64_t(0x3000 + 4 * (RAS_N - 2)), "repaired top",
               bench.dut->gm_ras_top_p0, 0x3000 + 4 * (RAS_N - 2));
  for (int i = 0; i < RAS_N - 1; ++i) step(kOpPop, 0);
  bench.expect(bench.dut->gm_ras_valid_p0, "filled at zero", bench.dut->gm_ras_valid_p0, 1);
  bench.expect(bench.dut->gm_ras_top_p0 == 0x3ee0, "squashed slot", bench.dut->gm_ras_top_p0, 0x3ee0);
  step(kOpPop, 0);

  // a repair to a lower count leaves the flag set
  step(kOpPush, 0x4000);
  int lower = idx;
  step(kOpPop, 0);
  step(kOpPop, 0);
  bench.redirect(kRdrMisfetch, lower, kOpPop, 0, idx);
  idx = (lower + 1) % FTQ_N;
  step(kOpPop, 0);
  bench.expect(bench.dut->gm_ras_valid_p0, "filled after repair", bench.dut->gm_ras_valid_p0, 1);

  // flush and reset clear it
  bench.flush();
  bench.expect(!bench.dut->gm_ras_valid_p0, "flushed", bench.dut->gm_ras_valid_p0, 0);
  step(kOpPop, 0);
  bench.expect(!bench.dut->gm_ras_valid_p0, "flushed past zero", bench.dut->gm_ras_valid_p0, 0);
  for (int i = 0; i < RAS_N; ++i) step(kOpPush, 0x5000 + 4 * i);
  for (int i = 0; i < RAS_N + 1; ++i) step(kOpPop, 0);
  bench.expect(bench.dut->gm_ras_valid_p0, "filled again", bench.dut->gm_ras_valid_p0, 1);
  bench.reset();
  bench.hold(0);
  bench.expect(!bench.dut->gm_ras_valid_p0, "reset", bench.dut->gm_ras_valid_p0, 0);
  idx = 0;
  step(kOpPop, 0);
  bench.expect(!bench.dut->gm_ras_valid_p0, "reset past zero", bench.dut->gm_ras_valid_p0, 0);
  return bench.errors == 0;
}

bool test_underflow(Bench& bench, uint32_t) {
  int idx = 0;
  for (int i = 0; i < 3; ++i) {
    bench.advance(idx, kOpPop, 0);
    idx = (idx + 1) % FTQ_N;
    bench.expect(!bench.dut->gm_ras_valid_p0, "pop from empty", bench.dut->gm_ras_valid_p0, 0);
  }
  bench.advance(idx, kOpPush, 0xabc0);
  idx = (idx + 1) % FTQ_N;
  bench.expect(bench.dut->gm_ras_valid_p0 && bench.dut->gm_ras_top_p0 == 0xabc0, "push after underflow",
               bench.dut->gm_ras_top_p0, 0xabc0);
  return bench.errors == 0;
}

bool test_repair(Bench& bench, uint32_t) {
  // call A, call B, then a wrong-path return and call overwrite B's slot
  bench.advance(0, kOpPush, 0xa000);
  bench.advance(1, kOpPush, 0xb000);
  bench.advance(2, kOpPop, 0);
  bench.advance(3, kOpPush, 0xeee0);
  bench.hold(4);
  bench.redirect(kRdrMispred, 2, kOpNone, 0, 4);
  bench.expect(bench.dut->gm_ras_top_p0 == 0xb000, "top repaired", bench.dut->gm_ras_top_p0, 0xb000);
  bench.advance(3, kOpPop, 0);
  bench.expect(bench.dut->gm_ras_top_p0 == 0xa000, "below", bench.dut->gm_ras_top_p0, 0xa000);
  bench.advance(4, kOpPop, 0);
  bench.expect(!bench.dut->gm_ras_valid_p0, "empty", bench.dut->gm_ras_valid_p0, 0);

  // call and return in consecutive blocks, then a misfetch that turns the return into a call
  bench.advance(5, kOpPush, 0xc000);
  bench.advance(6, kOpPop, 0);
  bench.redirect(kRdrMisfetch, 6, kOpPush, 0xd000, 7);
  bench.expect(bench.dut->gm_ras_top_p0 == 0xd000, "corrected push", bench.dut->gm_ras_top_p0, 0xd000);
  bench.advance(7, kOpPop, 0);
  bench.expect(bench.dut->gm_ras_top_p0 == 0xc000, "call below", bench.dut->gm_ras_top_p0, 0xc000);

  // refetch leaves the stack alone
  bench.redirect(kRdrRefetch, 5, kOpPop, 0, 8);
  bench.expect(bench.dut->gm_ras_top_p0 == 0xc000, "refetch", bench.dut->gm_ras_top_p0, 0xc000);

  // serializing restart of the block still in the register uses the live state
  bench.redirect(kRdrSerial, 8, kOpPush, 0xf000, 8);
  bench.expect(bench.dut->gm_ras_top_p0 == 0xf000, "live restore", bench.dut->gm_ras_top_p0, 0xf000);
  return bench.errors == 0;
}

bool test_flush_disable(Bench& bench, uint32_t) {
  bench.advance(0, kOpPush, 0x100);
  bench.advance(1, kOpPush, 0x200);
  bench.flush();
  bench.expect(!bench.dut->gm_ras_valid_p0, "flushed", bench.dut->gm_ras_valid_p0, 0);
  bench.advance(2, kOpPush, 0x300);
  bench.enabled = false;
  bench.advance(3, kOpPush, 0x400);
  bench.expect(!bench.dut->gm_ras_valid_p0, "disabled", bench.dut->gm_ras_valid_p0, 0);
  bench.advance(4, kOpPop, 0);
  bench.enabled = true;
  bench.hold(5);
  bench.expect(bench.dut->gm_ras_valid_p0 && bench.dut->gm_ras_top_p0 == 0x300, "enabled again",
               bench.dut->gm_ras_top_p0, 0x300);
  return bench.errors == 0;
}

// reset in the middle of traffic, then a push in the first cycle after it
bool test_reset_mid_traffic(Bench& bench, uint32_t) {
  for (int i = 0; i < 5; ++i) bench.advance(i, kOpPush, 0x4000 + 0x10 * i);
  bench.redirect(kRdrMispred, 2, kOpPop, 0, 5);
  bench.reset();
  bench.expect(!bench.dut->gm_ras_valid_p0, "empty after reset", bench.dut->gm_ras_valid_p0, 0);
  bench.advance(0, kOpPush, 0x5550);
  bench.expect(bench.dut->gm_ras_valid_p0 && bench.dut->gm_ras_top_p0 == 0x5550, "first push after reset",
               bench.dut->gm_ras_top_p0, 0x5550);
  bench.advance(1, kOpPop, 0);
  bench.expect(!bench.dut->gm_ras_valid_p0, "pop back to empty", bench.dut->gm_ras_valid_p0, 0);
  return bench.errors == 0;
}

// Calls and returns against the architectural stack. Every wrong path pops at most the top
// entry, which is the slot a restore repairs, so every return must be predicted exactly.
bool test_architectural(Bench& bench, uint32_t seed) {
  std::mt19937 rng(seed);
  std::vector<uint64_t> stack;
  const int limit = RAS_N - 4;
  int idx = 0;
  int returns = 0;
  for (int step = 0; step < 20000; ++step) {
    int depth = int(stack.size());
    int op = kOpNone;
    int roll = rng() % 10;
    if (roll < 4 && depth < limit) {
      op = kOpPush;
    } else if (roll < 8 && depth > 0) {
      op = kOpPop;
    }
    uint64_t link = (uint64_t(rng()) << 12 | rng()) & kVaMask & ~1ull;

    // a return reads the top left by the blocks before it
    if (op == kOpPop) {
      ++returns;
      bench.expect(bench.dut->gm_ras_valid_p0 && bench.dut->gm_ras_top_p0 == stack.back(), "return target",
                   bench.dut->gm_ras_top_p0, stack.back());
    }

    int m = idx;
    if (rng() % 4 == 0) {
      // wrong path from block m, then a redirect with the right operation
      int relative = 0;
      for (int wrong = 0; wrong < 1 + int(rng() % 4); ++wrong) {
        int wrong_op = rng() % 3;
        if (wrong_op == kOpPop && relative < 0) wrong_op = kOpPush;
        if (wrong_op == kOpPush && relative > 2) wrong_op = kOpNone;
        if (wrong_op == kOpPush) ++relative;
        if (wrong_op == kOpPop) --relative;
        bench.advance(idx, wrong_op, (uint64_t(rng()) << 8) & kVaMask);
        idx = (idx + 1) % FTQ_N;
      }
      bench.redirect(rng() % 2 ? kRdrMispred : kRdrMisfetch, m, op, link, idx);
      idx = (m + 1) % FTQ_N;
    } else {
      bench.advance(idx, op, link);
      idx = (idx + 1) % FTQ_N;
    }

    if (op == kOpPush) stack.push_back(link);
    if (op == kOpPop) stack.pop_back();
  }
  bench.expect(returns > 1000, "returns checked", returns, 1000);
  return bench.errors == 0;
}

// The encoding left free by push and pop must never arrive, and the checker says so. The
// simulator reports only the first failed assertion of a context, so each port has a case.
bool test_poppush_rejected(Bench& bench, uint32_t repair_port) {
  bench.advance(0, kOpPush, 0x7000);
  bench.advance(1, kOpPop, 0);
  bench.advance(2, kOpPush, 0x7100);
  bench.expect(!bench.context->gotError(), "no assertion on push and pop", bench.context->gotError(), 0);

  bench.idle_inputs();
  bench.dut->gm_iag_valid_p0 = 1;
  bench.dut->gm_iag_entry_p0 = 1;
  bench.dut->gm_iag_ftq_idx_p0 = 3;
  if (repair_port) {
    bench.dut->gm_iag_rdr_valid = 1;
    bench.dut->gm_iag_rdr_kind = kRdrMispred;
    bench.dut->gm_iag_rdr_ftq_idx = 2;
    bench.dut->gm_iag_rdr_ras_op = kOpPopPush;
    bench.dut->gm_iag_rdr_ras_push_pc = 0x7200;
  } else {
    bench.dut->gm_iag_adv_p0 = 1;
    bench.dut->gm_iag_ras_op_p0 = kOpPopPush;
    bench.dut->gm_iag_ras_push_pc_p0 = 0x7200;
  }
  bench.tick();
  bench.expect(bench.context->gotError(), "assertion on pop-push", bench.context->gotError(), 1);
  bench.context->gotError(false);
  return bench.errors == 0;
}

bool test_random(Bench& bench, uint32_t seed) {
  std::mt19937 rng(seed);
  auto chance = [&](int percent) { return int(rng() % 100) < percent; };
  int idx = 0;
  std::vector<int> inflight;
  for (int step = 0; step < 20000; ++step) {
    if (chance(2)) bench.enabled = !bench.enabled || chance(80);
    int roll = rng() % 100;
    if (roll < 60) {
      int op = rng() % 3;
      if (chance(30)) op = kOpPush;
      bench.advance(idx, op, (uint64_t(rng()) << 24 | rng()) & ~1ull);
      inflight.push_back(idx);
      if (int(inflight.size()) > FTQ_N - 2) inflight.erase(inflight.begin());
      idx = (idx + 1) % FTQ_N;
    } else if (roll < 75) {
      bench.hold(idx);
    } else if (roll < 94 && !inflight.empty()) {
      int pick = rng() % inflight.size();
      int m = inflight[pick];
      int kind = rng() % 4;
      int op = rng() % 3;
      bool use_live = chance(5);
      // a fault block is named by a serializing commit or a refetch and has no stack operation
      bool fault = use_live && chance(50);
      if (use_live) m = idx;
      if (fault && kind != kRdrRefetch) kind = kRdrSerial;
      if (fault) op = kOpNone;
      bench.redirect(kind, m, op, (uint64_t(rng()) << 20 | rng()) & ~1ull, idx, fault);
      if (kind != kRdrRefetch) {
        if (!use_live) inflight.resize(pick + 1);
        // a later redirect may name the block again, from the checkpoint it took in the repair
        if (use_live) inflight.push_back(m);
        if (int(inflight.size()) > FTQ_N - 2) inflight.erase(inflight.begin());
        idx = (m + 1) % FTQ_N;
      }
    } else if (roll < 95) {
      bench.flush();
      inflight.clear();
    } else {
      bench.idle_inputs();
      bench.dut->gm_iag_valid_p0 = 0;
      bench.dut->gm_iag_entry_p0 = 0;
      bench.tick();
      bench.compare();
    }
  }
  bench.enabled = true;
  return bench.errors == 0;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  struct Case {
    const char* name;
    TestFn fn;
    uint32_t seed;
  };
  const Case cases[] = {
      {"overflow_wrap", test_overflow_wrap, 0}, {"underflow", test_underflow, 0},
      {"filled", test_filled, 0},                {"fault_block", test_fault_block, 0},
      {"repair", test_repair, 0},               {"flush_disable", test_flush_disable, 0},
      {"reset_mid_traffic", test_reset_mid_traffic, 0},
      {"architectural_1", test_architectural, 7}, {"architectural_2", test_architectural, 8},
      {"poppush_prediction", test_poppush_rejected, 0},
      {"poppush_repair", test_poppush_rejected, 1},
      {"random_1", test_random, 1},             {"random_2", test_random, 2},
      {"random_3", test_random, 3},
  };
  int passed = 0;
  int failed = 0;
  for (const Case& item : cases) {
    Bench bench;
    bench.test = std::string(item.name);
    bench.reset();
    bool ok = item.fn(bench, item.seed) && bench.errors == 0;
    bench.dut->final();
    if (bench.context->gotError()) {
      std::printf("  %s: assertion failed\n", item.name);
      ok = false;
    }
    if (ok && bench.errors == 0) {
      ++passed;
    } else {
      ++failed;
    }
    std::printf("ras%d %s: %s (%d checks, %d errors)\n", RAS_N, item.name,
                ok ? "pass" : "FAIL", bench.checks, bench.errors);
  }
  std::printf("ras%d: %d passed, %d failed\n", RAS_N, passed, failed);
  return failed == 0 ? 0 : 1;
}
