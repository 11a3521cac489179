#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vgm_tpf.h"
#include "verilated.h"

namespace {

constexpr int kHistory = 2048;
constexpr int kSets = 256;
constexpr int kWays = 8;
constexpr int kWindow = 8;
constexpr uint64_t kLineMask = (1ull << 50) - 1;

int set_of(uint64_t line) { return (int)((line ^ (line >> 8)) & 0xff); }
int tag_of(uint64_t line) { return (int)((line >> 8) & 0x7fff); }

// the prefetcher as the interface specification describes it, with every event settled
struct Model {
  struct Record {
    uint64_t line = 0;
    int owner = 0;
  };
  struct Way {
    bool valid = false;
    int tag = 0;
    int owner = 0;
    int pos = 0;
  };
  Record history[kHistory];
  Way index[kSets][kWays];
  int head = 0;
  bool active = false;
  int next = 0;
  int end = 0;
  int ahead = 0;
  std::deque<uint64_t> window;  // newest first
  std::deque<uint64_t> hints;   // pushed and not yet sent

  void flush_index() {
    for (auto& set : index)
      for (auto& way : set) way.valid = false;
  }
  void clear(bool presented) {
    active = false;
    ahead = 0;
    window.clear();
    while (hints.size() > (presented ? 1u : 0u)) hints.pop_back();
  }
  void record(uint64_t line, int owner) {
    int p = head;
    history[p] = {line, owner};
    head = (head + 1) % kHistory;
    Way* set = index[set_of(line)];
    int pick = -1;
    for (int w = 0; w < kWays && pick < 0; w++)
      if (set[w].valid && set[w].tag == tag_of(line)) pick = w;
    for (int w = 0; w < kWays && pick < 0; w++)
      if (!set[w].valid) pick = w;
    if (pick < 0) {
      int best = -1;
      for (int w = 0; w < kWays; w++) {
        int age = ((p - 1 - set[w].pos) % kHistory + kHistory) % kHistory;
        if (age > best) best = age, pick = w;
      }
    }
    set[pick] = {true, tag_of(line), owner, p};
  }
  // returns whether the trigger is in the window
  bool trigger(uint64_t line, bool part, int owner) {
    for (size_t i = 0; i < window.size(); i++) {
      if (window[i] == line) {
        ahead = (int)i;
        run(part, owner);
        return true;
      }
    }
    Way* set = index[set_of(line)];
    for (int w = 0; w < kWays; w++) {
      const Way& way = set[w];
      if (way.valid && way.tag == tag_of(line) && (!part || way.owner == owner)) {
        window.clear();
        ahead = 0;
        end = head;
        const Record& first = history[way.pos];
        active = first.line == line && (!part || first.owner == owner);
        next = (way.pos + 1) % kHistory;
        run(part, owner);
        return false;
      }
    }
    return false;
  }
  void run(bool part, int owner) {
    while (active && ahead < kWindow && next != end) {
      const Record& rec = history[next];
      if (part && rec.owner != owner) {
        active = false;
        break;
      }
      hints.push_back(rec.line);
      window.push_front(rec.line);
      if (window.size() > kWindow) window.pop_back();
      ahead++;
      next = (next + 1) % kHistory;
    }
  }
};

class Bench {
 public:
  explicit Bench(uint32_t seed) : rng_(seed) {
    dut_ = std::make_unique<Vgm_tpf>(&ctx_);
    dut_->clk = 0;
    dut_->rst_n = 0;
    idle();
    for (int i = 0; i < 4; i++) tick();
    dut_->rst_n = 1;
    tick();
  }

  void idle() {
    dut_->gm_cfg_tpf_en = en_;
    dut_->gm_cfg_tpf_flush = 0;
    dut_->gm_cfg_tpf_end = 0;
    dut_->gm_cfg_part_en = part_;
    dut_->gm_cfg_owner = owner_;
    dut_->gm_icache_tpf_trig_valid = 0;
    dut_->gm_icache_tpf_trig_line = 0;
    dut_->gm_icache_tpf_fill_valid = 0;
    dut_->gm_icache_tpf_fill_line = 0;
    dut_->gm_icache_tpf_fill_owner = 0;
    dut_->gm_icache_tpf_fill_hinted = 0;
    dut_->gm_icache_tpf_fill_rec_en = 0;
    dut_->gm_icache_tpf_fill_l2miss = 0;
  }

  // one clock; the hint port is sampled before the edge
  void tick() {
    dut_->gm_ifu_hint_ready = ready_percent_ >= 100 || (int)(rng_() % 100) < ready_percent_;
    dut_->eval();
    if (dut_->rst_n && dut_->gm_ifu_hint_valid && dut_->gm_ifu_hint_ready) {
      uint64_t line = (dut_->gm_ifu_hint_addr >> 6) & kLineMask;
      sent_++;
      if (model_.hints.empty()) {
        fail("unexpected hint " + hex(line));
      } else if (model_.hints.front() != line) {
        fail("hint " + hex(line) + ", expected " + hex(model_.hints.front()));
        model_.hints.pop_front();
      } else {
        model_.hints.pop_front();
      }
    }
    presented_ = dut_->gm_ifu_hint_valid && !dut_->gm_ifu_hint_ready;
    dut_->clk = 1;
    dut_->eval();
    dut_->clk = 0;
    dut_->eval();
    cycle_++;
  }

  // one clock without the model, counting sent hints
  void tick_unchecked() {
    dut_->gm_ifu_hint_ready = ready_percent_ >= 100 || (int)(rng_() % 100) < ready_percent_;
    dut_->eval();
    if (dut_->rst_n && dut_->gm_ifu_hint_valid && dut_->gm_ifu_hint_ready) {
      sent_++;
      recent_.push_front((dut_->gm_ifu_hint_addr >> 6) & kLineMask);
      if (recent_.size() > kWindow) recent_.pop_back();
    }
    dut_->clk = 1;
    dut_->eval();
    dut_->clk = 0;
    dut_->eval();
    cycle_++;
  }

  // wait until the hint queue is empty and stays so
  void settle() {
    int quiet = 0;
    for (int i = 0; i < 4000 && quiet < 12; i++) {
      idle();
      tick();
      quiet = dut_->gm_ifu_hint_valid ? 0 : quiet + 1;
    }
    if (!model_.hints.empty()) fail(std::to_string(model_.hints.size()) + " expected hints not sent");
  }

  void fill(uint64_t line, bool l2miss = true, bool hinted = false, bool rec_en = true) {
    idle();
    dut_->gm_icache_tpf_fill_valid = 1;
    dut_->gm_icache_tpf_fill_line = line;
    dut_->gm_icache_tpf_fill_owner = owner_;
    dut_->gm_icache_tpf_fill_l2miss = l2miss;
    dut_->gm_icache_tpf_fill_hinted = hinted;
    dut_->gm_icache_tpf_fill_rec_en = rec_en;
    tick();
    if (en_ && rec_en && (l2miss || hinted)) model_.record(line, owner_);
    for (int i = 0; i < 3; i++) {
      idle();
      tick();
    }
  }

  // the answer of the window check must match the model's
  void trigger(uint64_t line) {
    for (int i = 0; i < 6; i++) {
      idle();
      tick();
    }
    idle();
    dut_->gm_icache_tpf_trig_valid = 1;
    dut_->gm_icache_tpf_trig_line = line;
    dut_->eval();
    bool hit = dut_->gm_tpf_trig_hit;
    bool expect = en_ && model_.trigger(line, part_, owner_);
    if (hit != expect) fail("window answer for " + hex(line) + " was " + std::to_string(hit));
    tick();
  }

  // a change applied by a serializing commit: flush, enable, owner or partitioning
  void change(bool flush, bool en, bool part, int owner) {
    idle();
    bool end = part != part_ || owner != owner_;
    dut_->gm_cfg_tpf_flush = flush;
    dut_->gm_cfg_tpf_end = end;
    dut_->gm_cfg_tpf_en = en;
    dut_->eval();
    bool presented = dut_->gm_ifu_hint_valid;
    tick();
    // the hint sent in the change cycle has left the model already
    bool kept = presented && presented_;
    if (flush || end) model_.clear(kept);
    if (flush) model_.flush_index();
    if (!en && en_) model_.clear(kept);
    en_ = en;
    part_ = part;
    owner_ = owner;
    idle();
    tick();
  }

  void fail(const std::string& what) {
    if (failures_ < 10) std::printf("  cycle %llu: %s\n", (unsigned long long)cycle_, what.c_str());
    failures_++;
  }
  static std::string hex(uint64_t v) {
    char text[32];
    std::snprintf(text, sizeof text, "0x%llx", (unsigned long long)v);
    return text;
  }

  Model model_;
  std::mt19937 rng_;
  VerilatedContext ctx_;
  std::unique_ptr<Vgm_tpf> dut_;
  bool en_ = true;
  bool part_ = false;
  int owner_ = 0x30;
  int ready_percent_ = 100;
  bool presented_ = false;
  std::deque<uint64_t> recent_;
  uint64_t cycle_ = 0;
  uint64_t sent_ = 0;
  int failures_ = 0;
};

uint64_t line_at(int i) { return 0x40000ull + (uint64_t)i * 3; }

int report(const char* name, Bench& bench) {
  bench.settle();
  std::printf("%s %s (%llu hints)\n", bench.failures_ ? "FAIL" : "PASS", name,
              (unsigned long long)bench.sent_);
  return bench.failures_ ? 1 : 0;
}

// a recorded sequence replays 8 ahead of the misses
int test_replay(uint32_t seed) {
  Bench b(seed);
  for (int i = 0; i < 24; i++) b.fill(line_at(i));
  b.trigger(line_at(0));
  b.settle();
  for (int i = 1; i < 24; i++) {
    b.trigger(line_at(i));
    b.settle();
  }
  if (b.sent_ != 23) b.fail("expected 23 hints, saw " + std::to_string(b.sent_));
  return report("tpf_replay", b);
}

// the end is latched at the head when the stream starts
int test_end(uint32_t seed) {
  Bench b(seed);
  for (int i = 0; i < 12; i++) b.fill(line_at(i));
  b.trigger(line_at(8));
  for (int i = 12; i < 20; i++) b.fill(line_at(i));
  b.trigger(line_at(9));
  b.trigger(line_at(10));
  b.trigger(line_at(11));
  if (b.sent_ != 3) b.fail("expected 3 hints, saw " + std::to_string(b.sent_));
  return report("tpf_end_latched", b);
}

// two sequences share a line, and the latest record of that line decides
int test_shared(uint32_t seed) {
  Bench b(seed);
  uint64_t shared = line_at(100);
  for (int i = 0; i < 4; i++) b.fill(line_at(i));
  b.fill(shared);
  for (int i = 10; i < 14; i++) b.fill(line_at(i));
  b.fill(shared);
  for (int i = 20; i < 24; i++) b.fill(line_at(i));
  b.trigger(shared);
  return report("tpf_shared_line", b);
}

// 2,048 later records overwrite a line's record without touching its index entry
int test_wrap(uint32_t seed) {
  Bench b(seed);
  uint64_t first = line_at(0);
  b.fill(first);
  b.fill(line_at(1));
  for (int i = 0; i < kHistory; i++) {
    uint64_t line = 0x900000ull + ((uint64_t)i << 16) + 0x77;
    if (set_of(line) == set_of(first)) line += 1;
    b.fill(line);
  }
  b.trigger(first);
  if (b.sent_ != 0) b.fail("stale record was replayed");
  return report("tpf_history_wrap", b);
}

// flush, disable and owner change while the port is held not ready
int test_changes(uint32_t seed) {
  Bench b(seed);
  for (int i = 0; i < 16; i++) b.fill(line_at(i));
  b.ready_percent_ = 0;
  b.trigger(line_at(0));
  for (int i = 0; i < 300; i++) {
    b.idle();
    b.tick();
  }
  b.change(true, true, false, b.owner_);
  for (int i = 0; i < 50; i++) {
    b.idle();
    b.tick();
  }
  b.ready_percent_ = 100;
  b.settle();
  if (b.sent_ != 1) b.fail("expected only the presented hint after the flush, saw " + std::to_string(b.sent_));
  b.trigger(line_at(0));
  b.settle();
  if (b.sent_ != 1) b.fail("a record from before the flush was replayed");

  for (int i = 0; i < 16; i++) b.fill(line_at(i));
  b.ready_percent_ = 0;
  b.trigger(line_at(0));
  for (int i = 0; i < 100; i++) {
    b.idle();
    b.tick();
  }
  b.change(false, false, false, b.owner_);
  b.ready_percent_ = 100;
  b.settle();
  b.trigger(line_at(0));
  b.change(false, true, false, b.owner_);

  b.ready_percent_ = 0;
  b.trigger(line_at(0));
  for (int i = 0; i < 100; i++) {
    b.idle();
    b.tick();
  }
  b.change(false, true, false, 0x31);
  b.ready_percent_ = 100;
  return report("tpf_changes_while_presented", b);
}

// with partitioning on, another owner's records start nothing and stop a stream
int test_owner(uint32_t seed) {
  Bench b(seed);
  b.change(false, true, true, 0x10);
  for (int i = 0; i < 6; i++) b.fill(line_at(i));
  b.change(false, true, true, 0x31);
  for (int i = 6; i < 10; i++) b.fill(line_at(i));
  b.change(false, true, true, 0x10);
  b.trigger(line_at(7));
  b.trigger(line_at(0));
  b.settle();
  b.change(false, true, true, 0x31);
  b.trigger(line_at(6));
  return report("tpf_owner_rule", b);
}

// fills in consecutive cycles, with triggers queued behind them
int test_burst(uint32_t seed) {
  Bench b(seed);
  for (int i = 0; i < 8; i++) b.fill(line_at(i));
  b.settle();
  for (int i = 0; i < 4; i++) {
    b.idle();
    b.dut_->gm_icache_tpf_fill_valid = 1;
    b.dut_->gm_icache_tpf_fill_line = line_at(200 + i);
    b.dut_->gm_icache_tpf_fill_owner = b.owner_;
    b.dut_->gm_icache_tpf_fill_l2miss = 1;
    b.dut_->gm_icache_tpf_fill_rec_en = 1;
    b.tick();
    b.model_.record(line_at(200 + i), b.owner_);
  }
  int drops = 0;
  for (int i = 0; i < 6; i++) {
    b.idle();
    b.dut_->gm_icache_tpf_trig_valid = 1;
    b.dut_->gm_icache_tpf_trig_line = line_at(300 + i);
    b.dut_->eval();
    drops += b.dut_->gm_tpf_stat_drop;
    b.tick();
  }
  if (drops == 0) b.fail("no trigger was dropped behind six misses");
  b.settle();
  for (int i = 200; i < 204; i++) {
    b.trigger(line_at(i));
    b.settle();
  }
  return report("tpf_burst", b);
}

// random fills and triggers over a small set of lines, with random port stalls and changes
int test_random(uint32_t seed) {
  Bench b(seed);
  std::mt19937 rng(seed * 7919u);
  b.ready_percent_ = 60;
  for (int step = 0; step < 3000; step++) {
    int pick = (int)(rng() % 100);
    uint64_t line = line_at((int)(rng() % 40));
    if (pick < 45) {
      b.fill(line, rng() % 4 != 0, rng() % 3 == 0, rng() % 16 != 0);
    } else if (pick < 90) {
      b.settle();
      b.trigger(line);
    } else if (pick < 92) {
      b.change(true, b.en_, b.part_, b.owner_);
    } else if (pick < 95) {
      b.change(false, b.en_, !b.part_, b.owner_);
    } else if (pick < 98) {
      b.change(false, b.en_, b.part_, 0x10 + (int)(rng() % 2));
    } else {
      b.change(false, !b.en_, b.part_, b.owner_);
    }
  }
  return report(("tpf_random_seed" + std::to_string(seed)).c_str(), b);
}

// events in every cycle with no settling, checked by the bound checker alone
int test_stress(uint32_t seed) {
  Bench b(seed);
  std::mt19937 rng(seed * 104729u);
  b.ready_percent_ = 50;
  // read beats the channel has delivered and no fill has used yet: one per cycle, at most two
  // for each of the four MSHRs, and two for every fill
  int beats = 0;
  for (int cycle = 0; cycle < 40000; cycle++) {
    b.idle();
    int pick = (int)(rng() % 100);
    beats = beats < 8 ? beats + 1 : 8;
    if (pick < 30 && beats >= 2) {
      beats -= 2;
      b.dut_->gm_icache_tpf_fill_valid = 1;
      b.dut_->gm_icache_tpf_fill_line = line_at((int)(rng() % 24));
      b.dut_->gm_icache_tpf_fill_owner = 0x10 + (int)(rng() % 2);
      b.dut_->gm_icache_tpf_fill_l2miss = rng() % 2;
      b.dut_->gm_icache_tpf_fill_hinted = rng() % 2;
      b.dut_->gm_icache_tpf_fill_rec_en = rng() % 8 != 0;
    }
    // half of the triggers are lines hinted lately, so they meet the window at every depth
    if (pick % 3 == 0) {
      b.dut_->gm_icache_tpf_trig_valid = 1;
      b.dut_->gm_icache_tpf_trig_line = line_at((int)(rng() % 24));
      if (!b.recent_.empty() && rng() % 2 == 0)
        b.dut_->gm_icache_tpf_trig_line = b.recent_[rng() % b.recent_.size()];
    }
    if (rng() % 500 == 0) b.dut_->gm_cfg_tpf_flush = 1;
    if (rng() % 300 == 0) {
      b.dut_->gm_cfg_tpf_end = 1;
      b.part_ = !b.part_;
    }
    if (rng() % 700 == 0) b.en_ = !b.en_;
    b.dut_->gm_cfg_tpf_en = b.en_;
    b.ready_percent_ = (rng() % 8 == 0) ? 0 : 90;
    b.tick_unchecked();
  }
  std::printf("PASS tpf_stress_seed%u (%llu hints)\n", seed, (unsigned long long)b.sent_);
  return 0;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  int failed = 0;
  int passed = 0;
  auto count = [&](int result) { (result ? failed : passed)++; };
  count(test_replay(1));
  count(test_end(2));
  count(test_shared(3));
  count(test_wrap(4));
  count(test_changes(5));
  count(test_owner(6));
  count(test_burst(7));
  for (uint32_t seed = 1; seed <= 3; seed++) count(test_random(seed));
  for (uint32_t seed = 1; seed <= 2; seed++) count(test_stress(seed));
  std::printf("tpf: %d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
