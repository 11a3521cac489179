#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_lp_top.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace {

constexpr int kEntries = 32;
constexpr int kWays = 4;
constexpr int kSets = 8;
constexpr int kCountW = 12;
constexpr int kCountMax = (1 << kCountW) - 1;
constexpr int kConfMax = 3;
constexpr int kAgeMax = 3;
constexpr int kMetaSlotW = 19 + kCountW;
constexpr uint64_t kMetaMask = (1ull << (2 * kMetaSlotW)) - 1;
constexpr int kFlushLp = 9;
constexpr int kTypeCond = 0;
constexpr int kTypeJump = 1;
constexpr uint64_t kVaMask = (1ull << 56) - 1;

// decode information {straddle, end, slot1, slot0}, slot {valid, type, last halfword offset}
int slot_field(bool valid, int type, int off) {
  return valid ? (1 << 7) | ((type & 7) << 4) | (off & 15) : 0;
}
uint32_t make_dinfo(int slot0, int slot1, int end) {
  return (uint32_t)slot0 | ((uint32_t)slot1 << 8) | ((uint32_t)(end & 15) << 16);
}
bool slot_cond(uint32_t dinfo, int s) {
  int f = (dinfo >> (8 * s)) & 0xff;
  return ((f >> 7) & 1) && (((f >> 4) & 7) == kTypeCond);
}
int slot_off(uint32_t dinfo, int s) { return (dinfo >> (8 * s)) & 15; }

// per-slot loop metadata {set, count seen, allocation number, offset, way, override used, hit}
struct SlotMeta {
  bool hit = false;
  bool ovr = false;
  int way = 0;
  int off = 0;
  int alloc = 0;
  int count = 0;
  int set = 0;
};

uint64_t pack_slot(const SlotMeta& m) {
  return (uint64_t)m.hit | ((uint64_t)m.ovr << 1) | ((uint64_t)(m.way & 3) << 2) |
         ((uint64_t)(m.off & 15) << 4) | ((uint64_t)(m.alloc & 255) << 8) |
         ((uint64_t)(m.count & kCountMax) << 16) | ((uint64_t)(m.set & 7) << (16 + kCountW));
}
SlotMeta unpack_slot(uint64_t v) {
  SlotMeta m;
  m.hit = v & 1;
  m.ovr = (v >> 1) & 1;
  m.way = (v >> 2) & 3;
  m.off = (v >> 4) & 15;
  m.alloc = (v >> 8) & 255;
  m.count = (v >> 16) & kCountMax;
  m.set = (v >> (16 + kCountW)) & 7;
  return m;
}
uint64_t pack_meta(const SlotMeta& m0, const SlotMeta& m1) {
  return pack_slot(m0) | (pack_slot(m1) << kMetaSlotW);
}
SlotMeta meta_slot(uint64_t meta, int s) {
  return unpack_slot((meta >> (kMetaSlotW * s)) & ((1ull << kMetaSlotW) - 1));
}

// The branch address keeps the block's line and wraps the halfword index inside it.
void branch_index(uint64_t pc, int off, int* set, int* tag) {
  uint64_t hw = ((pc >> 1) + (uint64_t)off) & 31;
  uint64_t addr = (pc & ~63ull) | (hw << 1);
  *set = (int)(((addr >> 1) ^ (addr >> 6)) & 7);
  *tag = (int)(((addr >> 4) ^ (addr >> 16)) & 0xfff);
}

struct Entry {
  bool valid = false;
  int owner = 0;
  int tag = 0;
  bool dir = false;
  int trip = 0;
  int conf = 0;
  int age = 0;
  bool synced = false;
  int count = 0;
  int alloc = 0;
  bool operator==(const Entry& o) const {
    return valid == o.valid && owner == o.owner && tag == o.tag && dir == o.dir &&
           trip == o.trip && conf == o.conf && age == o.age && synced == o.synced &&
           count == o.count && alloc == o.alloc;
  }
};

struct Rec {
  uint64_t pc = 0;
  uint32_t pdi = 0;
  bool pdiv = true;
  int ptaken = 0;
  int rtaken = 0;
  int rvalid = 0;
  int owner = 0;
  int cbp = 0;
  uint64_t meta = 0;
};

struct Inputs {
  bool lp_en = true;
  bool part_en = false;
  int owner = 0;
  int flush = 0;
  uint64_t pc = 0;
  bool dinfo_valid = false;
  uint32_t dinfo = 0;
  bool adv = false;
  int reach = 0;
  int taken = 0;
  bool load = false;
  int counts[kEntries] = {};
  bool fix = false;
  uint64_t fix_meta = 0;
  int fix_owner = 0;
  int fix_reach = 0;
  int fix_taken = 0;
  // misfetch lookup of corrected slots
  uint64_t fix_pc = 0;
  int fix_look = 0;
  int fix_look_off[2] = {0, 0};
  int fix_look_reach = 0;
  int fix_look_taken = 0;
  bool trn_valid = false;
  Rec trn;
  uint64_t fill = 0;
};

struct Look {
  int hit = 0;
  int ovr = 0;
  int dir = 0;
  uint64_t meta = 0;
  int entry[2] = {-1, -1};
};

// Loop predictor as the interface specification describes it, one cycle per call.
struct Model {
  Entry ent[kEntries];
  int next_alloc = 0;
  // a record trains at the end of the cycle after the one that takes it
  bool pend_valid = false;
  Rec pend;
  // PART_EN as the record was taken, when its branch's own entry is searched
  bool pend_part_en = false;
  long corrections = 0;
  long alias_meets = 0;
  long decays = 0;
  long replacements = 0;
  long alloc_meets_count = 0;
  long train_meets_repair = 0;
  long turn_meets_update = 0;
  long desyncs = 0;
  long found_fixes = 0;

  // the misfetch lookup: lowest way with the tag and, with PART_EN set, the record's owner, and the
  // count that the load gives the entry as the count seen
  uint64_t found(const Inputs& in, int* ovr = nullptr, int* dir = nullptr) const {
    SlotMeta m[2];
    if (ovr) *ovr = 0;
    if (dir) *dir = 0;
    for (int s = 0; s < 2; ++s) {
      if (!in.lp_en || !((in.fix_look >> s) & 1)) continue;
      int set, tag;
      branch_index(in.fix_pc, in.fix_look_off[s], &set, &tag);
      for (int w = 0; w < kWays; ++w) {
        const Entry& e = ent[set * kWays + w];
        if (!e.valid || e.tag != tag || (in.part_en && e.owner != in.fix_owner)) continue;
        m[s].hit = true;
        m[s].way = w;
        m[s].off = in.fix_look_off[s];
        m[s].alloc = e.alloc;
        m[s].count = in.load ? in.counts[set * kWays + w] : e.count;
        m[s].set = set;
        // the override as a lookup gives it at the count the entry is set back to
        m[s].ovr = e.conf == kConfMax && e.synced && m[s].count < kCountMax;
        bool exit = m[s].count + 1 == e.trip;
        if (ovr) *ovr |= (int)m[s].ovr << s;
        if (dir && m[s].ovr) *dir |= (int)(exit ? !e.dir : e.dir) << s;
        break;
      }
    }
    return pack_meta(m[0], m[1]);
  }

  // the count of an entry after this cycle's load and correction, before any update; a lookup
  // in the cycle of a repair records it
  int base_count(const Inputs& in, int e) const {
    int count = in.load ? in.counts[e] : ent[e].count;
    if (in.fix) {
      for (int s = 1; s >= 0; --s) {
        SlotMeta m = meta_slot(in.fix_meta, s);
        if (!m.hit || m.set * kWays + m.way != e) continue;
        const Entry& x = ent[e];
        if (!(x.valid && x.alloc == m.alloc && (!in.part_en || x.owner == in.fix_owner))) continue;
        if (!((in.fix_reach >> s) & 1)) {
          count = m.count;
        } else if (((in.fix_taken >> s) & 1) == (int)x.dir) {
          count = sat_inc(m.count);
        } else {
          count = 0;
        }
      }
    }
    return count;
  }

  Look lookup(const Inputs& in) const {
    Look lk;
    SlotMeta m[2];
    for (int s = 0; s < 2; ++s) {
      if (!in.lp_en || !in.dinfo_valid || !slot_cond(in.dinfo, s)) continue;
      int set, tag;
      branch_index(in.pc, slot_off(in.dinfo, s), &set, &tag);
      for (int w = 0; w < kWays; ++w) {
        const Entry& e = ent[set * kWays + w];
        if (e.valid && e.tag == tag && (!in.part_en || e.owner == in.owner)) {
          lk.entry[s] = set * kWays + w;
          break;
        }
      }
    }
    if (lk.entry[1] >= 0 && lk.entry[1] == lk.entry[0]) lk.entry[1] = -1;
    for (int s = 0; s < 2; ++s) {
      if (lk.entry[s] < 0) continue;
      const Entry& e = ent[lk.entry[s]];
      bool ovr = e.conf == kConfMax && e.synced && e.count < kCountMax;
      bool exit = e.count + 1 == e.trip;
      lk.hit |= 1 << s;
      lk.ovr |= (int)ovr << s;
      lk.dir |= (int)(exit ? !e.dir : e.dir) << s;
      m[s].hit = true;
      m[s].ovr = ovr;
      m[s].way = lk.entry[s] % kWays;
      m[s].off = slot_off(in.dinfo, s);
      m[s].alloc = e.alloc;
      m[s].count = base_count(in, lk.entry[s]);
      m[s].set = lk.entry[s] / kWays;
    }
    lk.meta = pack_meta(m[0], m[1]);
    return lk;
  }

  static int sat_inc(int count) { return count < kCountMax ? count + 1 : kCountMax; }

  void stats(const Inputs& in, int* ovr, int* wrong) const {
    *ovr = 0;
    *wrong = 0;
    if (!in.trn_valid) return;
    for (int s = 0; s < 2; ++s) {
      if (meta_slot(in.trn.meta, s).ovr && ((in.trn.rvalid >> s) & 1) && in.trn.pdiv &&
          slot_cond(in.trn.pdi, s)) {
        *ovr |= 1 << s;
        if (((in.trn.rtaken ^ in.trn.ptaken) >> s) & 1) *wrong |= 1 << s;
      }
    }
  }

  // repair marks the cycle of a repair, whose corrections are counted
  void step(const Inputs& in, bool repair = false) {
    const Look lk = lookup(in);
    Entry next[kEntries];
    std::copy(ent, ent + kEntries, next);

    // speculative update of a selection that stands
    bool updated[kEntries] = {};

    // repair: the load sets every count back, then the correction of the hit slots
    if (in.load) {
      for (int e = 0; e < kEntries; ++e) next[e].count = in.counts[e];
    }
    // entries found by the misfetch lookup, below the hit slots' corrections
    if (in.fix) {
      uint64_t fm = found(in);
      for (int s = 1; s >= 0; --s) {
        SlotMeta m = meta_slot(fm, s);
        if (!m.hit) continue;
        int e = m.set * kWays + m.way;
        ++found_fixes;
        if (!((in.fix_look_reach >> s) & 1)) {
          next[e].count = m.count;
        } else if (((in.fix_look_taken >> s) & 1) == (int)ent[e].dir) {
          next[e].count = sat_inc(m.count);
        } else {
          next[e].count = 0;
        }
      }
    }
    // only the entry that the lookup named, by set and way, and only while it holds the number
    if (in.fix) {
      auto holds = [&](const Entry& x, const SlotMeta& m) {
        return x.valid && x.alloc == m.alloc && (!in.part_en || x.owner == in.fix_owner);
      };
      for (int s = 1; s >= 0; --s) {
        SlotMeta m = meta_slot(in.fix_meta, s);
        if (!m.hit) continue;
        for (int set = 0; set < kSets; ++set) {
          if (set != m.set && holds(ent[set * kWays + m.way], m)) ++alias_meets;
        }
        int e = m.set * kWays + m.way;
        const Entry& old = ent[e];
        if (!holds(old, m)) continue;
        if (repair) ++corrections;
        if (!((in.fix_reach >> s) & 1)) {
          next[e].count = m.count;
        } else if (((in.fix_taken >> s) & 1) == (int)old.dir) {
          next[e].count = sat_inc(m.count);
        } else {
          next[e].count = 0;
        }
      }
    }

    // the update of a standing selection lands on the loaded and corrected count
    if (in.adv) {
      for (int s = 0; s < 2; ++s) {
        int e = lk.entry[s];
        if (e < 0 || !((in.reach >> s) & 1)) continue;
        updated[e] = true;
        next[e].count = (((in.taken >> s) & 1) == (int)ent[e].dir) ? sat_inc(next[e].count) : 0;
      }
    }

    // training
    bool flush = (in.flush >> kFlushLp) & 1;
    bool take = pend_valid && in.lp_en && !flush;
    bool rise[kEntries] = {};
    bool zero[kEntries] = {};
    bool fall[kEntries] = {};
    int victim = -1;
    int victim_slot = -1;
    int victim_tag = 0;
    const Rec r = pend;
    const bool r_part_en = pend_part_en;
    pend_valid = in.trn_valid && !flush;
    pend = in.trn;
    pend_part_en = in.part_en;
    if (take) {
      bool cond[2];
      bool trained[2] = {false, false};
      int own[2] = {-1, -1};
      for (int s = 0; s < 2; ++s) {
        cond[s] = r.pdiv && slot_cond(r.pdi, s) && ((r.rvalid >> s) & 1);
        // the branch's own entry, as it stands after the edge at which the record was taken
        int set, tag;
        branch_index(r.pc, slot_off(r.pdi, s), &set, &tag);
        for (int w = kWays - 1; w >= 0; --w) {
          const Entry& x = ent[set * kWays + w];
          if (x.valid && x.tag == tag && (!r_part_en || x.owner == r.owner)) own[s] = set * kWays + w;
        }
        SlotMeta m = meta_slot(r.meta, s);
        if (!cond[s] || !m.hit || slot_off(r.pdi, s) != m.off) continue;
        int e = m.set * kWays + m.way;
        const Entry& old = ent[e];
        if (!old.valid || old.alloc != m.alloc || (in.part_en && old.owner != r.owner)) continue;
        trained[s] = true;
        bool out = (r.rtaken >> s) & 1;
        int n = m.count;
        if (out == old.dir) {
          if (old.synced && n + 1 >= old.trip) next[e].conf = 0;
        } else if (!old.synced) {
          next[e].synced = true;
        } else if (n == 0) {
          // a second exit in a row turns the entry, and an update in this cycle has already
          // compared with the old direction
          if (updated[e] && !in.load && !in.fix) ++turn_meets_update;
          next[e].dir = out;
          next[e].trip = 0;
          next[e].conf = 0;
          next[e].synced = false;
        } else if (n == kCountMax) {
          next[e].conf = 0;
        } else if (old.trip == n + 1) {
          next[e].conf = std::min(old.conf + 1, kConfMax);
        } else {
          next[e].trip = n + 1;
          next[e].conf = 0;
        }
        if (m.ovr && ((r.ptaken >> s) & 1) == (int)out && ((r.cbp >> s) & 1) != (int)out) {
          rise[e] = true;
        }
        // an entry that stops predicting its loop is the first to go
        zero[e] = old.conf == kConfMax && next[e].conf != kConfMax;
      }
      // a branch that ran without its entry counting it takes the entry out of sync
      for (int s = 0; s < 2; ++s) {
        if (!cond[s] || trained[s] || own[s] < 0) continue;
        next[own[s]].synced = false;
        ++desyncs;
      }
      for (int s = 0; s < 2 && victim_slot < 0; ++s) {
        if (cond[s] && own[s] < 0 && (((r.rtaken ^ r.ptaken) >> s) & 1)) {
          victim_slot = s;
        }
      }
      if (victim_slot >= 0) {
        int set;
        branch_index(r.pc, slot_off(r.pdi, victim_slot), &set, &victim_tag);
        for (int w = 0; w < kWays && victim < 0; ++w) {
          if (!ent[set * kWays + w].valid) victim = set * kWays + w;
        }
        for (int w = 0; w < kWays && victim < 0 && in.part_en; ++w) {
          if (ent[set * kWays + w].owner != r.owner) victim = set * kWays + w;
        }
        for (int w = 0; w < kWays && victim < 0; ++w) {
          if (ent[set * kWays + w].age == 0) victim = set * kWays + w;
        }
        if (victim < 0) {
          // confident entries keep their age
          for (int w = 0; w < kWays; ++w) {
            const Entry& x = ent[set * kWays + w];
            fall[set * kWays + w] = x.valid && x.age != 0 && !(x.conf == kConfMax && x.synced);
          }
          ++decays;
        }
      }
    }
    // a rise and a fall in one record cancel
    for (int e = 0; e < kEntries; ++e) {
      if (rise[e] && !fall[e]) next[e].age = std::min(ent[e].age + 1, kAgeMax);
      if (fall[e] && !rise[e]) next[e].age = std::max(ent[e].age - 1, 0);
      if (zero[e]) next[e].age = 0;
    }
    if (take && (in.load || in.fix)) ++train_meets_repair;
    if (victim >= 0) {
      replacements += ent[victim].valid;
      alloc_meets_count += in.load || in.fix || (in.adv && (lk.entry[0] == victim || lk.entry[1] == victim));
      Entry& v = next[victim];
      v.valid = true;
      v.owner = r.owner;
      v.tag = victim_tag;
      v.dir = !((r.rtaken >> victim_slot) & 1);
      v.trip = 0;
      v.conf = 0;
      v.age = kAgeMax;
      v.synced = false;
      v.count = 0;
      v.alloc = next_alloc;
      next_alloc = (next_alloc + 1) & 255;
    }
    if (flush) {
      for (Entry& e : next) e.valid = false;
    }
    std::copy(next, next + kEntries, ent);
  }
};

template <typename W>
uint32_t get_bits(const W& w, int lsb, int width) {
  uint64_t v = 0;
  for (int i = 0; i < width; ++i) {
    int b = lsb + i;
    v |= (uint64_t)((w[b / 32] >> (b % 32)) & 1) << i;
  }
  return (uint32_t)v;
}

uint32_t get_bits(uint64_t w, int lsb, int width) {
  return (uint32_t)((w >> lsb) & ((1ull << width) - 1));
}

template <typename W>
void set_bits(W& w, int lsb, int width, uint32_t value) {
  for (int i = 0; i < width; ++i) {
    int b = lsb + i;
    uint32_t mask = 1u << (b % 32);
    w[b / 32] = ((value >> i) & 1) ? (w[b / 32] | mask) : (w[b / 32] & ~mask);
  }
}

struct Pending {
  Rec rec;
  long due = 0;
};

struct Bench {
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vtb_lp_top> dut;
  Model model;
  std::mt19937_64 rng;
  std::deque<Pending> queue;
  std::string test;
  long now = 0;
  int checks = 0;
  int errors = 0;
  // stimulus controls shared by the tests
  bool lp_en = true;
  bool part_en = false;
  int owner = 0;
  int train_delay = 3;
  bool random_fill = true;
  // figures
  long cover_ovr = 0;
  long cover_wrong = 0;
  long cover_alloc = 0;
  long cover_restore = 0;
  long cover_found_ovr = 0;
  long cover_both = 0;
  long cover_sat = 0;

  Bench() : context(new VerilatedContext), dut(new Vtb_lp_top(context.get())), rng(1) {
    context->fatalOnError(false);
  }

  uint64_t rand64() { return rng(); }
  int rand_int(int n) { return (int)(rng() % (uint64_t)n); }
  bool chance(int n) { return rand_int(n) == 0; }

  void fail(const char* what) {
    if (errors < 20) std::printf("  %s: cycle %ld: %s\n", test.c_str(), now, what);
    ++errors;
  }
  void check(bool ok, const char* what) {
    ++checks;
    if (!ok) fail(what);
  }

  void reset() {
    dut->clk = 0;
    dut->rst_n = 0;
    dut->eval();
    context->timeInc(1);
    dut->clk = 1;
    dut->eval();
    context->timeInc(1);
    dut->clk = 0;
    dut->eval();
    context->timeInc(1);
    dut->rst_n = 1;
    dut->eval();
    model = Model();
    queue.clear();
  }

  Inputs base() {
    Inputs in;
    in.lp_en = lp_en;
    in.part_en = part_en;
    in.owner = owner;
    in.fill = random_fill ? rand64() : 0;
    // other structures' flush bits must not matter
    if (random_fill && chance(50)) in.flush = rand_int(1 << kFlushLp);
    return in;
  }

  void drive(const Inputs& in) {
    dut->lp_en = in.lp_en;
    dut->part_en = in.part_en;
    dut->owner = in.owner;
    dut->flush = in.flush;
    dut->pc = in.pc & kVaMask;
    dut->dinfo_valid = in.dinfo_valid;
    dut->dinfo = in.dinfo;
    dut->adv = in.adv;
    dut->reach = in.reach;
    dut->taken = in.taken;
    dut->load = in.load;
    for (int e = 0; e < kEntries; ++e) set_bits(dut->counts, e * kCountW, kCountW, in.counts[e]);
    dut->fix = in.fix;
    dut->fix_meta = in.fix_meta;
    dut->fix_owner = in.fix_owner;
    dut->fix_reach = in.fix_reach;
    dut->fix_taken = in.fix_taken;
    dut->fix_pc = in.fix_pc & kVaMask;
    dut->fix_look = in.fix_look;
    dut->fix_look_off = (in.fix_look_off[0] & 15) | ((in.fix_look_off[1] & 15) << 4);
    dut->fix_look_reach = in.fix_look_reach;
    dut->fix_look_taken = in.fix_look_taken;
    dut->trn_valid = in.trn_valid;
    dut->trn_pc = in.trn.pc & kVaMask;
    dut->trn_pdi = in.trn.pdi;
    dut->trn_pdiv = in.trn.pdiv;
    dut->trn_ptaken = in.trn.ptaken;
    dut->trn_rtaken = in.trn.rtaken;
    dut->trn_rvalid = in.trn.rvalid;
    dut->trn_owner = in.trn.owner;
    dut->trn_cbp_taken = in.trn.cbp;
    dut->trn_meta = in.trn.meta;
    dut->trn_fill = in.fill;
  }

  // first half of a cycle: lookup outputs against the model
  Look begin(const Inputs& in) {
    drive(in);
    dut->eval();
    Look want = model.lookup(in);
    Look got;
    got.hit = dut->hit;
    got.ovr = dut->ovr;
    got.dir = dut->dir;
    got.meta = dut->meta;
    got.entry[0] = want.entry[0];
    got.entry[1] = want.entry[1];
    check(got.hit == want.hit, "hit differs from the model");
    check(got.ovr == want.ovr, "override differs from the model");
    check((got.dir & want.hit) == (want.dir & want.hit), "direction differs from the model");
    check(got.meta == want.meta, "metadata differs from the model");
    if (got.hit == 3) ++cover_both;
    return want;
  }

  // second half: late inputs, status, the edge and the whole state against the model
  void finish(Inputs& in, bool repair = false) {
    if (!in.trn_valid && !queue.empty() && queue.front().due <= now) {
      in.trn_valid = true;
      in.trn = queue.front().rec;
      queue.pop_front();
    }
    drive(in);
    dut->eval();
    int want_ovr, want_wrong;
    model.stats(in, &want_ovr, &want_wrong);
    check(dut->stat_ovr == want_ovr, "override status differs from the model");
    check(dut->stat_wrong == want_wrong, "wrong-override status differs from the model");
    check(dut->trn_ready == 1, "training not ready");
    int want_found_ovr, want_found_dir;
    uint64_t want_found = model.found(in, &want_found_ovr, &want_found_dir);
    check(dut->found_meta == want_found, "misfetch lookup differs from the model");
    check(dut->found_ovr == want_found_ovr, "misfetch override differs from the model");
    check((dut->found_dir & want_found_ovr) == want_found_dir, "misfetch override direction differs from the model");
    cover_found_ovr += __builtin_popcount(want_found_ovr);
    cover_ovr += __builtin_popcount(want_ovr);
    cover_wrong += __builtin_popcount(want_wrong);
    int before = model.next_alloc;
    if (in.load || in.fix) ++cover_restore;
    model.step(in, repair);
    cover_alloc += model.next_alloc != before;
    if ((in.flush >> kFlushLp) & 1) queue.clear();
    context->timeInc(1);
    dut->clk = 1;
    dut->eval();
    context->timeInc(1);
    dut->clk = 0;
    dut->eval();
    ++now;
    compare_state();
  }

  void cycle(Inputs& in) {
    begin(in);
    finish(in);
  }

  void idle(int n = 1) {
    for (int i = 0; i < n; ++i) {
      Inputs in = base();
      cycle(in);
    }
  }

  Entry dut_entry(int e) const {
    Entry x;
    x.valid = (dut->st_valid >> e) & 1;
    x.owner = get_bits(dut->st_owner, e * 6, 6);
    x.tag = get_bits(dut->st_tag, e * 12, 12);
    x.dir = (dut->st_dir >> e) & 1;
    x.trip = get_bits(dut->st_trip, e * kCountW, kCountW);
    x.conf = get_bits(dut->st_conf, e * 2, 2);
    x.age = get_bits(dut->st_age, e * 2, 2);
    x.synced = (dut->st_synced >> e) & 1;
    x.count = get_bits(dut->snap, e * kCountW, kCountW);
    x.alloc = get_bits(dut->st_alloc, e * 8, 8);
    return x;
  }

  void compare_state() {
    bool same = true;
    for (int e = 0; e < kEntries; ++e) {
      Entry x = dut_entry(e);
      if (x.count == kCountMax && x.valid) ++cover_sat;
      if (!(x == model.ent[e])) {
        if (same && errors < 20) {
          const Entry& m = model.ent[e];
          std::printf("  %s: cycle %ld: entry %d rtl v%d o%d t%03x d%d trip%d c%d a%d s%d n%d #%d"
                      " model v%d o%d t%03x d%d trip%d c%d a%d s%d n%d #%d\n",
                      test.c_str(), now, e, x.valid, x.owner, x.tag, x.dir, x.trip, x.conf, x.age,
                      x.synced, x.count, x.alloc, m.valid, m.owner, m.tag, m.dir, m.trip, m.conf,
                      m.age, m.synced, m.count, m.alloc);
        }
        same = false;
      }
    }
    check(same, "entry state differs from the model");
    check(dut->st_next_alloc == model.next_alloc, "allocation counter differs from the model");
  }

  int find_entry(uint64_t pc, int off, int want_owner = -1) const {
    int set, tag;
    branch_index(pc, off, &set, &tag);
    for (int w = 0; w < kWays; ++w) {
      Entry x = dut_entry(set * kWays + w);
      if (x.valid && x.tag == tag && (want_owner < 0 || x.owner == want_owner)) {
        return set * kWays + w;
      }
    }
    return -1;
  }

  void enqueue(const Rec& rec, int delay) { queue.push_back({rec, now + delay}); }
  // the queue empties and its last record trains
  void drain() {
    int guard = 0;
    while (!queue.empty() && guard++ < 1000) idle();
    idle();
  }
};

// front end: runs blocks of conditional branches, predicts with the override where it applies,
// repairs mispredictions and queues the committed records

struct BlockResult {
  bool mispredict = false;
  int misp_slot = -1;
  int ovr_used = 0;
  int hit = 0;
  int pred = 0;
};

struct Front {
  Bench& b;
  int wrong_path_max = 0;
  int repeat_one_in = 0;
  int fix_reach_noise = 0;
  long blocks = 0;
  long mispredicts = 0;
  std::vector<uint64_t> noise_pcs;

  explicit Front(Bench& bench) : b(bench) {}

  // actual: resolved direction per slot; cbp: conditional predictor's own direction per slot
  BlockResult run(uint64_t pc, uint32_t dinfo, int actual, int cbp) {
    BlockResult res;
    Inputs in = b.base();
    in.pc = pc;
    in.dinfo_valid = true;
    in.dinfo = dinfo;
    if (repeat_one_in && b.chance(repeat_one_in)) {
      // a selection repeated before it stands
      Inputs again = in;
      b.begin(again);
      b.finish(again);
      in.fill = b.rand64();
      in.flush = again.flush & ~(1 << kFlushLp);
    }
    Look lk = b.begin(in);
    bool cond[2] = {slot_cond(dinfo, 0), slot_cond(dinfo, 1)};
    int pred = 0;
    for (int s = 0; s < 2; ++s) {
      bool p = ((lk.ovr >> s) & 1) ? ((lk.dir >> s) & 1) : ((cbp >> s) & 1);
      pred |= (int)(cond[s] && p) << s;
    }
    int reach = (cond[0] ? 1 : 0) | ((cond[1] && !(pred & 1)) ? 2 : 0);
    int taken = pred & reach;
    in.adv = true;
    in.reach = reach;
    in.taken = taken;
    b.finish(in);
    int snap[kEntries];
    for (int e = 0; e < kEntries; ++e) snap[e] = get_bits(b.dut->snap, e * kCountW, kCountW);
    ++blocks;

    int areach = (cond[0] ? 1 : 0) | ((cond[1] && !(cond[0] && (actual & 1))) ? 2 : 0);
    int ataken = actual & areach;
    bool misp = false;
    if (cond[0] && ((taken ^ ataken) & 1)) {
      misp = true;
      res.misp_slot = 0;
    } else if ((areach & 2) && ((taken ^ ataken) & 2)) {
      misp = true;
      res.misp_slot = 1;
    }

    Rec rec;
    rec.pc = pc;
    rec.pdi = dinfo;
    rec.pdiv = true;
    // the record keeps the final direction of every conditional slot, reached or not
    rec.ptaken = pred;
    rec.rtaken = ataken;
    rec.rvalid = areach;
    rec.owner = b.owner;
    rec.cbp = cbp;
    rec.meta = lk.meta;
    b.enqueue(rec, b.train_delay);

    if (misp) {
      ++mispredicts;
      int wrong = wrong_path_max ? b.rand_int(wrong_path_max + 1) : 0;
      for (int i = 0; i < wrong; ++i) {
        // the predicted path goes on: the same block again, or an unrelated one
        Inputs w = b.base();
        w.pc = (i & 1) && !noise_pcs.empty() ? noise_pcs[b.rand_int((int)noise_pcs.size())] : pc;
        w.dinfo_valid = true;
        w.dinfo = dinfo;
        Look wl = b.begin(w);
        w.adv = b.chance(4) ? false : true;
        w.reach = (cond[0] ? 1 : 0) | (cond[1] && !(wl.dir & wl.ovr & 1) ? 2 : 0);
        w.taken = (wl.dir & wl.ovr) & w.reach;
        b.finish(w);
      }
      Inputs r = b.base();
      r.load = true;
      std::copy(snap, snap + kEntries, r.counts);
      r.fix = true;
      r.fix_meta = lk.meta;
      r.fix_owner = b.owner;
      r.fix_reach = areach;
      if (fix_reach_noise && b.chance(fix_reach_noise)) r.fix_reach &= b.rand_int(4);
      r.fix_taken = ataken;
      b.begin(r);
      b.finish(r, true);
    }
    res.mispredict = misp;
    res.ovr_used = lk.ovr;
    res.hit = lk.hit;
    res.pred = taken;
    return res;
  }
};

// a loop closed by one conditional branch, continuing when taken
struct Loop {
  uint64_t line = 0;
  int hw = 0;
  int trip = 1;
  int start = 0;
  int alt_start = -1;
  int if_hw = -1;

  uint64_t block_pc(int start_hw) const { return line | ((uint64_t)(start_hw & 31) << 1); }
  int off_from(int start_hw) const { return (hw - start_hw) & 31; }
};

struct LoopRun {
  int mispredicts = 0;
  bool exit_by_override = false;
  bool override_wrong = false;
};

// one complete run of the loop: trip - 1 continues and an exit
LoopRun run_loop(Front& f, const Loop& l, int if_one_in = 0) {
  LoopRun run;
  Bench& b = f.b;
  for (int i = 0; i < l.trip; ++i) {
    bool cont = i + 1 < l.trip;
    BlockResult res;
    int slot = 0;
    if (l.if_hw >= 0) {
      // body with a forward branch ahead of the loop branch in the same block
      bool if_taken = if_one_in && b.chance(if_one_in);
      uint32_t d = make_dinfo(slot_field(true, kTypeCond, (l.if_hw - l.start) & 31),
                              slot_field(true, kTypeCond, l.off_from(l.start)), l.off_from(l.start));
      res = f.run(l.block_pc(l.start), d, (if_taken ? 1 : 0) | (cont ? 2 : 0), 2);
      run.mispredicts += res.misp_slot == 1;
      slot = 1;
      if (if_taken) {
        // the loop branch is then fetched in the block that starts at the forward target
        int s2 = l.alt_start;
        uint32_t d2 = make_dinfo(slot_field(true, kTypeCond, l.off_from(s2)), 0, l.off_from(s2));
        res = f.run(l.block_pc(s2), d2, cont ? 1 : 0, 1);
        run.mispredicts += res.misp_slot == 0;
        slot = 0;
      }
    } else {
      int st = (l.alt_start >= 0 && b.chance(3)) ? l.alt_start : l.start;
      uint32_t d = make_dinfo(slot_field(true, kTypeCond, l.off_from(st)),
                              slot_field(b.chance(4), kTypeCond, 15), l.off_from(st));
      res = f.run(l.block_pc(st), d, cont ? 1 : 0, 1 | (b.rand_int(2) << 1));
      run.mispredicts += res.misp_slot == 0;
    }
    if (!cont && ((res.ovr_used >> slot) & 1)) {
      run.exit_by_override = !((res.pred >> slot) & 1);
    }
    if (((res.ovr_used >> slot) & 1) && (((res.pred >> slot) & 1) != (int)cont)) {
      run.override_wrong = true;
    }
  }
  return run;
}

using TestFn = bool (*)(Bench&, uint32_t);

Loop make_loop(uint64_t line, int hw, int trip, int start) {
  Loop l;
  l.line = line & ~63ull;
  l.hw = hw;
  l.trip = trip;
  l.start = start;
  return l;
}

// a loop of a given trip count becomes confident and predicts its exit from then on
bool loop_case(Bench& b, int trip, int delay, bool with_if) {
  Front f(b);
  f.wrong_path_max = 3;
  b.train_delay = delay;
  Loop l = make_loop(0x80001040ull, 9, trip, 2);
  if (with_if) {
    l.if_hw = 5;
    l.alt_start = 6;
  }
  const int runs = 12;
  int late_misp = 0;
  int late_exit_ovr = 0;
  for (int r = 0; r < runs; ++r) {
    LoopRun run = run_loop(f, l, with_if ? 5 : 0);
    if (r >= 8) {
      late_misp += run.mispredicts;
      late_exit_ovr += run.exit_by_override;
    }
  }
  b.drain();
  int e = b.find_entry(l.block_pc(l.start), l.off_from(l.start));
  b.check(e >= 0, "loop branch has no entry");
  if (e >= 0) {
    Entry x = b.dut_entry(e);
    b.check(x.trip == trip, "trip count not learned");
    b.check(x.conf == kConfMax, "loop not confident");
    b.check(x.synced, "entry not synced");
    b.check(x.dir, "continuing direction is not taken");

    // a misfetch that finds the branch in the exit iteration and in the first one
    for (int k = 0; k < 2; ++k) {
      Inputs in = b.base();
      in.fix = true;
      in.fix_owner = b.owner;
      in.load = true;
      for (int i = 0; i < kEntries; ++i) in.counts[i] = b.model.ent[i].count;
      in.counts[e] = k == 0 ? trip - 1 : 0;
      in.fix_pc = l.block_pc(l.start);
      in.fix_look = 1;
      in.fix_look_off[0] = l.off_from(l.start);
      in.fix_look_reach = 1;
      in.fix_look_taken = k == 0 ? 0 : 1;
      long before = b.cover_found_ovr;
      b.cycle(in);
      b.check(b.cover_found_ovr == before + 1, "misfetch lookup does not override a confident loop");
    }
  }
  b.check(late_misp == 0, "confident loop still mispredicted");
  b.check(late_exit_ovr == runs - 8, "exit not predicted by the override");
  return true;
}

bool test_loop_3(Bench& b, uint32_t) { return loop_case(b, 3, 2, false); }
bool test_loop_17(Bench& b, uint32_t) { return loop_case(b, 17, 6, false); }
bool test_loop_100(Bench& b, uint32_t) { return loop_case(b, 100, 9, false); }
bool test_loop_if(Bench& b, uint32_t) { return loop_case(b, 17, 4, true); }

// An entry allocated at a mispredicted continue starts with the exit as its continuing
// direction, turns at its second hit record and then learns the loop.
bool test_turn(Bench& b, uint32_t) {
  Front f(b);
  b.train_delay = 3;
  Loop l = make_loop(0x80003080ull, 7, 6, 1);
  uint32_t d = make_dinfo(slot_field(true, kTypeCond, l.off_from(l.start)), 0,
                          l.off_from(l.start));
  int e = -1;
  bool wrong_dir_seen = false;
  bool turned = false;
  int late_misp = 0;
  int late_exit_ovr = 0;
  const int runs = 12;
  for (int r = 0; r < runs; ++r) {
    for (int i = 0; i < l.trip; ++i) {
      bool cont = i + 1 < l.trip;
      // the conditional predictor says not taken throughout
      BlockResult res = f.run(l.block_pc(l.start), d, cont ? 1 : 0, 0);
      if (e < 0) e = b.find_entry(l.block_pc(l.start), l.off_from(l.start));
      if (e >= 0) {
        Entry x = b.dut_entry(e);
        if (!x.dir && !wrong_dir_seen) wrong_dir_seen = true;
        if (x.dir && wrong_dir_seen) turned = true;
      }
      if (r >= 8) {
        late_misp += res.mispredict;
        if (!cont && (res.ovr_used & 1)) late_exit_ovr += !(res.pred & 1);
      }
    }
  }
  b.drain();
  b.check(wrong_dir_seen, "entry not allocated with the exit as its continuing direction");
  b.check(turned, "entry did not turn");
  b.check(e >= 0, "loop branch has no entry");
  if (e >= 0) {
    Entry x = b.dut_entry(e);
    b.check(x.dir, "continuing direction is not taken");
    b.check(x.trip == l.trip, "trip count not learned after the turn");
    b.check(x.conf == kConfMax, "loop not confident after the turn");
  }
  b.check(late_misp == 0, "turned loop still mispredicted");
  b.check(late_exit_ovr == runs - 8, "exit not predicted by the override after the turn");
  return true;
}

// both slots name one branch: slot 0 keeps the entry
bool test_both_slots(Bench& b, uint32_t) {
  Front f(b);
  Loop l = make_loop(0x80002000ull, 12, 5, 4);
  for (int r = 0; r < 3; ++r) run_loop(f, l);
  b.drain();
  int off = l.off_from(l.start);
  Inputs in = b.base();
  in.pc = l.block_pc(l.start);
  in.dinfo_valid = true;
  in.dinfo = make_dinfo(slot_field(true, kTypeCond, off), slot_field(true, kTypeCond, off), off);
  Look lk = b.begin(in);
  b.check(b.dut->hit == 1, "slot 1 hit slot 0's entry");
  b.check(lk.hit == 1, "model: slot 1 hit slot 0's entry");
  b.finish(in);
  // a second branch in slot 1 of the same block hits its own entry
  Loop l2 = make_loop(0x80002000ull, 14, 4, 4);
  for (int r = 0; r < 3; ++r) run_loop(f, l2);
  b.drain();
  in = b.base();
  in.pc = l.block_pc(l.start);
  in.dinfo_valid = true;
  in.dinfo = make_dinfo(slot_field(true, kTypeCond, off),
                        slot_field(true, kTypeCond, l2.off_from(l.start)), l2.off_from(l.start));
  b.begin(in);
  b.check(b.dut->hit == 3, "two branches of one block do not both hit");
  in.adv = true;
  in.reach = 3;
  in.taken = 0;
  b.finish(in);
  return true;
}

// a record of a replaced branch trains and corrects nothing
bool test_stale_record(Bench& b, uint32_t) {
  Front f(b);
  b.train_delay = 0;
  // five branches of one set: line bits 8:6 and halfword bits 3:1 chosen to give set 3
  std::vector<Loop> loops;
  for (int i = 0; i < 5; ++i) {
    uint64_t line = 0x80010000ull + ((uint64_t)i << 12) + (1ull << 6);
    loops.push_back(make_loop(line, 2, 3, 0));
  }
  int set0, tag0;
  branch_index(loops[0].block_pc(0), 2, &set0, &tag0);
  for (int i = 1; i < 5; ++i) {
    int set, tag;
    branch_index(loops[i].block_pc(0), 2, &set, &tag);
    b.check(set == set0, "stale-record branches are not in one set");
  }
  // first branch allocates, and one of its records is held back
  run_loop(f, loops[0]);
  b.drain();
  int e0 = b.find_entry(loops[0].block_pc(0), 2);
  b.check(e0 >= 0, "first branch not allocated");
  Inputs in = b.base();
  in.pc = loops[0].block_pc(0);
  in.dinfo_valid = true;
  in.dinfo = make_dinfo(slot_field(true, kTypeCond, 2), 0, 2);
  Look held = b.begin(in);
  b.check(held.hit == 1, "first branch misses");
  b.finish(in);
  // three more fill the set, then the fifth ages the set down until a way is free
  for (int i = 1; i < 4; ++i) {
    run_loop(f, loops[i]);
    b.drain();
  }
  int tries = 0;
  while (b.find_entry(loops[4].block_pc(0), 2) < 0 && tries++ < 12) {
    run_loop(f, loops[4]);
    b.drain();
  }
  b.check(b.find_entry(loops[0].block_pc(0), 2) < 0, "first branch survived");
  int e4 = b.find_entry(loops[4].block_pc(0), 2);
  b.check(e4 == e0, "fifth branch did not take the first branch's way");
  if (e4 < 0) return true;
  Entry before = b.dut_entry(e4);
  // stale exit record and stale correction for the first branch
  Rec rec;
  rec.pc = loops[0].block_pc(0);
  rec.pdi = in.dinfo;
  rec.ptaken = 1;
  rec.rtaken = 0;
  rec.rvalid = 1;
  rec.owner = b.owner;
  rec.cbp = 1;
  rec.meta = held.meta;
  Inputs t = b.base();
  t.trn_valid = true;
  t.trn = rec;
  t.fix = true;
  t.fix_meta = held.meta;
  t.fix_owner = b.owner;
  t.fix_reach = 1;
  t.fix_taken = 1;
  b.begin(t);
  b.finish(t);
  b.idle();
  Entry after = b.dut_entry(e4);
  b.check(after == before, "stale record changed the new occupant");
  return true;
}

// with partitioning on, another owner neither hits, trains nor keeps its way against a newcomer
bool test_owner(Bench& b, uint32_t) {
  Front f(b);
  b.train_delay = 1;
  b.part_en = true;
  b.owner = 5;
  Loop l = make_loop(0x80003000ull, 7, 4, 3);
  for (int r = 0; r < 8; ++r) run_loop(f, l);
  b.drain();
  int e = b.find_entry(l.block_pc(l.start), l.off_from(l.start));
  b.check(e >= 0 && b.dut_entry(e).conf == kConfMax, "owner 5 loop not confident");
  Inputs in = b.base();
  in.pc = l.block_pc(l.start);
  in.dinfo_valid = true;
  in.dinfo = make_dinfo(slot_field(true, kTypeCond, l.off_from(l.start)), 0, 0);
  Look mine = b.begin(in);
  b.check(b.dut->hit == 1 && b.dut->ovr == 1, "owner 5 does not hit its own entry");
  b.finish(in);
  b.owner = 9;
  in = b.base();
  in.pc = l.block_pc(l.start);
  in.dinfo_valid = true;
  in.dinfo = make_dinfo(slot_field(true, kTypeCond, l.off_from(l.start)), 0, 0);
  b.begin(in);
  b.check(b.dut->hit == 0, "owner 9 hits owner 5's entry");
  b.finish(in);
  // a record of owner 9 that names the entry does not train it
  Entry before = b.dut_entry(e);
  Rec rec;
  rec.pc = in.pc;
  rec.pdi = in.dinfo;
  rec.ptaken = 0;
  rec.rtaken = 0;
  rec.rvalid = 1;
  rec.owner = 9;
  rec.cbp = 1;
  rec.meta = mine.meta;
  Inputs t = b.base();
  t.trn_valid = true;
  t.trn = rec;
  b.begin(t);
  b.finish(t);
  b.idle();
  Entry after = b.dut_entry(e);
  b.check(after.trip == before.trip && after.conf == before.conf && after.age == before.age,
          "owner 9 record trained owner 5's entry");
  // owner 9's loop in the same set replaces the foreign way before any way of age zero
  Loop l9 = make_loop(0x80003000ull + (1ull << 20), 7, 4, 3);
  int set5, set9, tag;
  branch_index(l.block_pc(l.start), l.off_from(l.start), &set5, &tag);
  branch_index(l9.block_pc(l9.start), l9.off_from(l9.start), &set9, &tag);
  b.check(set5 == set9, "owner test loops are not in one set");
  for (int w = 0; w < kWays; ++w) {
    b.check(b.dut_entry(set5 * kWays + w).valid == (set5 * kWays + w == e), "set not as expected");
  }
  run_loop(f, l9);
  b.drain();
  int e9 = b.find_entry(l9.block_pc(l9.start), l9.off_from(l9.start), 9);
  b.check(e9 >= 0 && e9 != e, "owner 9 did not take an invalid way first");
  // partitioning off: owner 9 hits owner 5's entry
  b.part_en = false;
  in = b.base();
  in.pc = l.block_pc(l.start);
  in.dinfo_valid = true;
  in.dinfo = make_dinfo(slot_field(true, kTypeCond, l.off_from(l.start)), 0, 0);
  b.begin(in);
  b.check(b.dut->hit == 1, "partitioning off: entry of owner 5 missed");
  b.finish(in);
  return true;
}

// fill a set with the other owner, then a newcomer takes the first foreign way over age zero
bool test_foreign_victim(Bench& b, uint32_t) {
  Front f(b);
  b.train_delay = 0;
  b.part_en = true;
  std::vector<Loop> loops;
  for (int i = 0; i < 5; ++i) {
    loops.push_back(make_loop(0x80020000ull + ((uint64_t)i << 12) + (2ull << 6), 4, 3, 0));
  }
  b.owner = 1;
  for (int i = 0; i < 2; ++i) run_loop(f, loops[i]);
  b.owner = 2;
  for (int i = 2; i < 4; ++i) run_loop(f, loops[i]);
  b.drain();
  int set, tag;
  branch_index(loops[0].block_pc(0), 4, &set, &tag);
  for (int w = 0; w < kWays; ++w) b.check(b.dut_entry(set * kWays + w).valid, "set not full");
  // owner 2 allocates: ways 0 and 1 belong to owner 1, so way 0 is taken
  run_loop(f, loops[4]);
  b.drain();
  int e = b.find_entry(loops[4].block_pc(0), 4, 2);
  b.check(e == set * kWays, "foreign way 0 not taken first");
  return true;
}

// allocation by ages: a full set ages down by one per failed allocation, then way of age zero
bool test_ages(Bench& b, uint32_t) {
  Front f(b);
  b.train_delay = 0;
  std::vector<Loop> loops;
  for (int i = 0; i < 6; ++i) {
    loops.push_back(make_loop(0x80030000ull + ((uint64_t)i << 12) + (5ull << 6), 6, 2, 0));
  }
  int set, tag;
  branch_index(loops[0].block_pc(0), 6, &set, &tag);
  for (int i = 0; i < 4; ++i) {
    run_loop(f, loops[i]);
    b.drain();
  }
  for (int w = 0; w < kWays; ++w) {
    Entry x = b.dut_entry(set * kWays + w);
    b.check(x.valid && x.age == kAgeMax, "new entry not at the highest age");
  }
  // each missed mispredicted exit of the fifth branch ages the set by one
  Inputs in;
  for (int want = kAgeMax - 1; want >= 0; --want) {
    Rec rec;
    rec.pc = loops[4].block_pc(0);
    rec.pdi = make_dinfo(slot_field(true, kTypeCond, 6), 0, 6);
    rec.ptaken = 1;
    rec.rtaken = 0;
    rec.rvalid = 1;
    rec.owner = b.owner;
    rec.cbp = 1;
    in = b.base();
    in.trn_valid = true;
    in.trn = rec;
    b.begin(in);
    b.finish(in);
    b.idle();
    for (int w = 0; w < kWays; ++w) {
      b.check(b.dut_entry(set * kWays + w).age == want, "set did not age by one");
    }
    b.check(b.find_entry(loops[4].block_pc(0), 6) < 0, "allocated into a set without a free way");
  }
  // now every way is of age zero: the first one is taken
  b.begin(in);
  b.finish(in);
  b.idle();
  b.check(b.find_entry(loops[4].block_pc(0), 6) == set * kWays, "way 0 of age zero not taken");
  b.check(b.dut_entry(set * kWays).age == kAgeMax, "new entry age");
  b.check(b.dut_entry(set * kWays + 1).age == 0, "other ways changed");
  return true;
}

// a flush clears every valid bit in one cycle and a record of that cycle does nothing
bool test_flush(Bench& b, uint32_t) {
  Front f(b);
  std::vector<Loop> loops;
  for (int i = 0; i < 10; ++i) loops.push_back(make_loop(0x80040000ull + ((uint64_t)i << 6), 3 + i, 3, 1));
  for (int r = 0; r < 2; ++r) {
    for (Loop& l : loops) run_loop(f, l);
  }
  b.drain();
  // five of the ten share set 5, so one of them may have no way
  b.check(__builtin_popcount(b.dut->st_valid) >= 9, "entries not allocated");
  Rec rec;
  rec.pc = loops[0].block_pc(0) + 0x100000;
  rec.pdi = make_dinfo(slot_field(true, kTypeCond, 3), 0, 3);
  rec.ptaken = 1;
  rec.rtaken = 0;
  rec.rvalid = 1;
  // one record just before the flush and one with it
  Inputs in = b.base();
  in.trn_valid = true;
  in.trn = rec;
  int before_alloc = b.dut->st_next_alloc;
  b.cycle(in);
  in = b.base();
  in.flush = 1 << kFlushLp;
  in.trn_valid = true;
  rec.pc += 0x100000;
  in.trn = rec;
  b.cycle(in);
  b.check(b.dut->st_valid == 0, "flush left valid entries");
  b.idle();
  b.check(b.dut->st_valid == 0, "record of the flush cycle allocated after it");
  b.check(b.dut->st_next_alloc == before_alloc, "record next to the flush allocated");
  in = b.base();
  in.pc = loops[0].block_pc(loops[0].start);
  in.dinfo_valid = true;
  in.dinfo = make_dinfo(slot_field(true, kTypeCond, loops[0].off_from(loops[0].start)), 0, 0);
  b.begin(in);
  b.check(b.dut->hit == 0, "hit after a flush");
  b.finish(in);
  // other flush bits leave the entries alone
  run_loop(f, loops[1]);
  b.drain();
  unsigned valid = b.dut->st_valid;
  in = b.base();
  in.flush = (1 << kFlushLp) - 1;
  b.begin(in);
  b.finish(in);
  b.check(b.dut->st_valid == valid && valid != 0, "another structure's flush cleared entries");
  return true;
}

// disabled: no hit, no training, no allocation; entries come back when enabled
bool test_disable(Bench& b, uint32_t) {
  Front f(b);
  Loop l = make_loop(0x80050000ull, 11, 6, 5);
  for (int r = 0; r < 8; ++r) run_loop(f, l);
  b.drain();
  int e = b.find_entry(l.block_pc(l.start), l.off_from(l.start));
  b.check(e >= 0, "loop not allocated");
  b.lp_en = false;
  int allocs = b.dut->st_next_alloc;
  Entry before = e >= 0 ? b.dut_entry(e) : Entry();
  Loop other = make_loop(0x80058000ull, 3, 5, 0);
  for (int r = 0; r < 3; ++r) {
    LoopRun run = run_loop(f, l);
    b.check(!run.exit_by_override, "override while disabled");
    run_loop(f, other);
  }
  b.drain();
  b.check(b.dut->st_next_alloc == allocs, "allocation while disabled");
  if (e >= 0) {
    Entry after = b.dut_entry(e);
    b.check(after.trip == before.trip && after.conf == before.conf &&
                after.synced == before.synced && after.age == before.age,
            "training while disabled");
  }
  b.lp_en = true;
  LoopRun run = run_loop(f, l);
  run = run_loop(f, l);
  b.check(run.exit_by_override && run.mispredicts == 0, "no override after enabling again");
  return true;
}

// counts saturate at 4095, a saturated entry does not override and trains no trip
bool test_saturation(Bench& b, uint32_t) {
  Front f(b);
  b.train_delay = 2;
  Loop l = make_loop(0x80060000ull, 13, 6, 7);
  for (int r = 0; r < 8; ++r) run_loop(f, l);
  b.drain();
  int e = b.find_entry(l.block_pc(l.start), l.off_from(l.start));
  b.check(e >= 0 && b.dut_entry(e).conf == kConfMax, "loop not confident");
  if (e < 0) return true;
  // a long run: the override predicts the exit at 6 and is wrong, the loop goes on past 4095
  Loop longer = l;
  longer.trip = 4200;
  LoopRun run = run_loop(f, longer);
  b.drain();
  b.check(run.override_wrong, "override not wrong on the longer run");
  Entry x = b.dut_entry(e);
  b.check(x.trip == 6, "trip count changed by a saturated exit");
  b.check(x.conf == 0, "confidence kept after a saturated exit");
  b.check(x.count == 0, "count not cleared by the exit");
  // a count loaded at 4095 holds there and the entry does not override even when confident
  for (int r = 0; r < 8; ++r) run_loop(f, l);
  b.drain();
  b.check(b.dut_entry(e).conf == kConfMax, "loop not confident again");
  Inputs in = b.base();
  for (int i = 0; i < kEntries; ++i) in.counts[i] = get_bits(b.dut->snap, i * kCountW, kCountW);
  in.load = true;
  in.counts[e] = kCountMax;
  b.begin(in);
  b.finish(in);
  in = b.base();
  in.pc = l.block_pc(l.start);
  in.dinfo_valid = true;
  in.dinfo = make_dinfo(slot_field(true, kTypeCond, l.off_from(l.start)), 0, 0);
  b.begin(in);
  b.check(b.dut->hit == 1 && b.dut->ovr == 0, "saturated entry overrides");
  in.adv = true;
  in.reach = 1;
  in.taken = 1;
  b.finish(in);
  b.check(b.dut_entry(e).count == kCountMax, "count left 4095 on a continue");
  return true;
}

// load, correction, update and training meet on entries in one cycle
bool test_meet(Bench& b, uint32_t) {
  Front f(b);
  b.train_delay = 0;
  Loop la = make_loop(0x80070000ull, 9, 7, 2);
  Loop lb = make_loop(0x80070040ull, 9, 5, 2);
  for (int r = 0; r < 8; ++r) {
    run_loop(f, la);
    run_loop(f, lb);
  }
  b.drain();
  int ea = b.find_entry(la.block_pc(la.start), la.off_from(la.start));
  int eb = b.find_entry(lb.block_pc(lb.start), lb.off_from(lb.start));
  b.check(ea >= 0 && eb >= 0 && ea != eb, "meet loops not allocated");
  if (ea < 0 || eb < 0) return true;

  // lookup of A gives a record; it trains A while a load and a correction of A arrive
  Inputs in = b.base();
  in.pc = la.block_pc(la.start);
  in.dinfo_valid = true;
  in.dinfo = make_dinfo(slot_field(true, kTypeCond, la.off_from(la.start)), 0, 0);
  for (int i = 0; i < 3; ++i) {
    Look lk = b.begin(in);
    in.adv = true;
    in.reach = 1;
    in.taken = 1;
    b.finish(in);
    in.adv = false;
    (void)lk;
  }
  Look seen = b.begin(in);
  b.finish(in);
  Rec rec;
  rec.pc = in.pc;
  rec.pdi = in.dinfo;
  rec.ptaken = 1;
  rec.rtaken = 0;
  rec.rvalid = 1;
  rec.owner = b.owner;
  rec.cbp = 1;
  rec.meta = seen.meta;
  // the record is taken one cycle ahead, so its training meets the repair
  Inputs t = b.base();
  t.trn_valid = true;
  t.trn = rec;
  b.cycle(t);
  t = b.base();
  t.load = true;
  for (int i = 0; i < kEntries; ++i) t.counts[i] = (i * 37) & kCountMax;
  t.fix = true;
  t.fix_meta = seen.meta;
  t.fix_owner = b.owner;
  t.fix_reach = 1;
  t.fix_taken = 1;
  b.begin(t);
  b.finish(t);
  Entry a1 = b.dut_entry(ea);
  int n = meta_slot(seen.meta, 0).count;
  b.check(a1.count == std::min(n + 1, kCountMax), "correction did not set the count");
  b.check(a1.trip == n + 1 && a1.conf == 0, "training of the exit not applied beside the correction");
  b.check(b.dut_entry(eb).count == ((eb * 37) & kCountMax), "load did not set another count");

  // fill A's set, age it down, and allocate over a way whose branch is looked up, updated,
  // loaded and corrected in the same cycle
  int set = ea / kWays;
  struct Branch {
    uint64_t pc;
    int off;
  };
  std::vector<Branch> branches = {{la.block_pc(la.start), la.off_from(la.start)}};
  for (uint64_t k = 1; k < 4096 && branches.size() < 5; ++k) {
    uint64_t line = 0x80070000ull + (k << 12);
    for (int hw = 0; hw < 32; ++hw) {
      int s, tg;
      branch_index(line | ((uint64_t)hw << 1), 0, &s, &tg);
      if (s == set) {
        branches.push_back({line | ((uint64_t)hw << 1), 0});
        break;
      }
    }
  }
  auto miss_record = [&](const Branch& br) {
    Rec r;
    r.pc = br.pc;
    r.pdi = make_dinfo(slot_field(true, kTypeCond, br.off), 0, br.off);
    r.ptaken = 1;
    r.rtaken = 0;
    r.rvalid = 1;
    r.owner = b.owner;
    r.cbp = 1;
    return r;
  };
  for (size_t i = 1; i < 4; ++i) {
    if (b.find_entry(branches[i].pc, 0) >= 0) continue;
    Inputs u = b.base();
    u.trn_valid = true;
    u.trn = miss_record(branches[i]);
    b.cycle(u);
    b.idle();
  }
  const Branch& newcomer = branches[4];
  auto young_way = [&]() {
    for (int w = 0; w < kWays; ++w) {
      if (b.dut_entry(set * kWays + w).valid && b.dut_entry(set * kWays + w).age == 0) return w;
    }
    return -1;
  };
  int guard = 0;
  while (young_way() < 0 && guard++ < 8) {
    Inputs u = b.base();
    u.trn_valid = true;
    u.trn = miss_record(newcomer);
    b.cycle(u);
    b.idle();
  }
  int victim = set * kWays + young_way();
  b.check(young_way() >= 0, "no way aged to zero");
  Entry occupant = b.dut_entry(victim);
  const Branch* hit = nullptr;
  for (const Branch& br : branches) {
    int s, tg;
    branch_index(br.pc, br.off, &s, &tg);
    if (tg == occupant.tag) hit = &br;
  }
  b.check(hit != nullptr, "occupant of the victim way not known");
  if (!hit) return true;
  Inputs u = b.base();
  u.trn_valid = true;
  u.trn = miss_record(newcomer);
  b.cycle(u);
  u = b.base();
  u.pc = hit->pc;
  u.dinfo_valid = true;
  u.dinfo = make_dinfo(slot_field(true, kTypeCond, hit->off), 0, hit->off);
  Look lk = b.begin(u);
  b.check(lk.hit == 1 && lk.entry[0] == victim, "victim's branch does not hit");
  u.adv = true;
  u.reach = 1;
  u.taken = occupant.dir;
  u.load = true;
  for (int i = 0; i < kEntries; ++i) u.counts[i] = 500;
  u.fix = true;
  u.fix_meta = lk.meta;
  u.fix_owner = b.owner;
  u.fix_reach = 1;
  u.fix_taken = occupant.dir;
  b.finish(u);
  int en = b.find_entry(newcomer.pc, 0);
  b.check(en == victim, "newcomer not allocated over the victim");
  if (en >= 0) b.check(b.dut_entry(en).count == 0, "allocated entry kept a written count");
  for (int e = 0; e < kEntries; ++e) {
    if (e != victim) b.check(b.dut_entry(e).count == 500, "load did not set every other count");
  }
  return true;
}

// A correction writes the looked-up entry alone. An entry of another set in the same way that
// got the same allocation number 256 allocations later keeps its count.
bool test_fix_one_set(Bench& b, uint32_t) {
  b.train_delay = 0;
  b.part_en = true;
  b.owner = 1;
  const uint64_t line = 0x80090000ull;
  auto pc_in_set = [&](int want) {
    for (int hw = 0; hw < 32; ++hw) {
      int set, tag;
      branch_index(line | ((uint64_t)hw << 1), 0, &set, &tag);
      if (set == want) return line | ((uint64_t)hw << 1);
    }
    return line;
  };
  // a missed and mispredicted branch allocates in its set
  auto allocate = [&](uint64_t pc, int rec_owner) {
    Rec r;
    r.pc = pc;
    r.pdi = make_dinfo(slot_field(true, kTypeCond, 0), 0, 0);
    r.ptaken = 1;
    r.rtaken = 0;
    r.rvalid = 1;
    r.owner = rec_owner;
    r.cbp = 1;
    Inputs in = b.base();
    in.trn_valid = true;
    in.trn = r;
    b.cycle(in);
    b.idle();
  };
  const uint64_t pc_x = pc_in_set(1);
  const uint64_t pc_fill = pc_in_set(2);
  const uint64_t pc_y = pc_in_set(3) + (1ull << 20);
  allocate(pc_x, 1);
  int ex = b.find_entry(pc_x, 0);
  b.check(ex == 1 * kWays, "first branch not in way 0 of set 1");
  // 255 allocations of different branches in set 2, where the two owners take each other's ways
  for (int i = 1; i < 256; ++i) allocate(pc_fill + ((uint64_t)i << 16), 1 + (i & 1));
  b.check(b.dut->st_next_alloc == 0, "allocation counter has not wrapped");
  allocate(pc_y, 1);
  int ey = b.find_entry(pc_y, 0);
  b.check(ey == 3 * kWays, "second branch not in way 0 of set 3");
  if (ex < 0 || ey < 0) return true;
  Entry x = b.dut_entry(ex);
  Entry y = b.dut_entry(ey);
  b.check(x.valid && y.valid && x.alloc == y.alloc && x.owner == y.owner,
          "the two entries do not share way, number and owner");

  // distinct counts, then a lookup of the first branch and its correction
  Inputs in = b.base();
  in.load = true;
  for (int e = 0; e < kEntries; ++e) in.counts[e] = 100 + e;
  b.cycle(in);
  in = b.base();
  in.pc = pc_x;
  in.dinfo_valid = true;
  in.dinfo = make_dinfo(slot_field(true, kTypeCond, 0), 0, 0);
  Look lk = b.begin(in);
  b.check(lk.hit == 1 && b.dut->hit == 1, "first branch misses");
  b.finish(in);
  Inputs t = b.base();
  t.fix = true;
  t.fix_meta = lk.meta;
  t.fix_owner = 1;
  t.fix_reach = 1;
  t.fix_taken = x.dir;
  b.begin(t);
  b.finish(t, true);
  b.check(b.dut_entry(ex).count == 100 + ex + 1, "looked-up entry not corrected");
  b.check(b.dut_entry(ey).count == 100 + ey, "entry of another set corrected");
  for (int e = 0; e < kEntries; ++e) {
    if (e != ex) b.check(b.dut_entry(e).count == 100 + e, "count of another entry changed");
  }
  return true;
}

// random traffic: loops with forward branches, noise blocks, stale and garbage records, repairs
// with wrong paths, random loads and corrections, flushes, enable, partition and owner changes
bool test_random(Bench& b, uint32_t seed) {
  b.rng.seed(seed);
  Front f(b);
  f.wrong_path_max = 3;
  f.repeat_one_in = 6;
  f.fix_reach_noise = 10;
  std::vector<Loop> loops;
  for (int i = 0; i < 28; ++i) {
    Loop l;
    l.line = 0x80100000ull + ((uint64_t)b.rand_int(24) << 6) + ((uint64_t)b.rand_int(4) << 14);
    l.hw = 8 + b.rand_int(24);
    l.start = l.hw - b.rand_int(8);
    const int trips[] = {1, 2, 3, 5, 8, 17, 33, 100, 250};
    l.trip = trips[b.rand_int(9)];
    if (b.chance(3)) {
      l.if_hw = l.start + b.rand_int(std::max(1, l.hw - l.start));
      if (l.if_hw >= l.hw) l.if_hw = -1;
    }
    l.alt_start = l.if_hw >= 0 ? l.if_hw + 1 : (b.chance(2) ? l.hw - b.rand_int(3) : -1);
    loops.push_back(l);
    f.noise_pcs.push_back(l.block_pc(l.start));
  }
  const long cycles = 150000;
  int owners[3] = {0, 17, 42};
  while (b.now < cycles && b.errors == 0) {
    b.train_delay = b.rand_int(10);
    int pick = b.rand_int((int)loops.size());
    Loop& l = loops[pick];
    if (b.chance(40)) {
      // a run of another length
      Loop odd = l;
      odd.trip = 1 + b.rand_int(40);
      run_loop(f, odd, 4);
    } else {
      run_loop(f, l, 4);
    }
    // noise between runs
    int k = b.rand_int(4);
    for (int i = 0; i < k; ++i) {
      Inputs in = b.base();
      in.pc = 0x80100000ull + ((uint64_t)b.rand_int(1 << 12) << 1);
      in.dinfo_valid = !b.chance(8);
      int t0 = b.chance(4) ? kTypeJump : kTypeCond;
      in.dinfo = make_dinfo(slot_field(!b.chance(5), t0, b.rand_int(16)),
                            slot_field(b.chance(2), kTypeCond, b.rand_int(16)), 15);
      if (b.chance(3)) {
        // a loop block looked up again, with or without standing
        Loop& o = loops[b.rand_int((int)loops.size())];
        in.pc = o.block_pc(o.start);
        in.dinfo = make_dinfo(slot_field(true, kTypeCond, o.off_from(o.start)),
                              slot_field(b.chance(3), kTypeCond, b.rand_int(16)), 15);
      }
      Look lk = b.begin(in);
      in.adv = !b.chance(3);
      in.reach = b.rand_int(4);
      in.taken = b.rand_int(4);
      if (b.chance(12)) {
        in.load = true;
        for (int e = 0; e < kEntries; ++e) {
          in.counts[e] = b.chance(8) ? kCountMax : b.rand_int(kCountMax + 1);
        }
      }
      if (b.chance(10)) {
        // a correction from a random or recent record
        in.fix = true;
        in.fix_meta = b.chance(2) ? lk.meta : (b.rand64() & kMetaMask);
        if (b.chance(2)) {
          int e = b.rand_int(kEntries);
          SlotMeta m;
          m.hit = true;
          m.way = e % kWays;
          m.set = e / kWays;
          m.alloc = b.model.ent[e].alloc;
          m.count = b.rand_int(kCountMax + 1);
          in.fix_meta = pack_meta(m, meta_slot(in.fix_meta, 1));
        }
        in.fix_owner = b.chance(4) ? owners[b.rand_int(3)] : b.owner;
        in.fix_reach = b.rand_int(4);
        in.fix_taken = b.rand_int(4);
        if (b.chance(2)) {
          // a misfetch that looks up corrected slots, often a loop branch
          // mostly a loop whose entry is confident, so the override of the lookup is exercised
          const Loop* pick_loop = &loops[b.rand_int((int)loops.size())];
          for (int tries = 0; tries < 8; ++tries) {
            const Loop& c = loops[b.rand_int((int)loops.size())];
            int ce = b.find_entry(c.block_pc(c.start), c.off_from(c.start));
            if (ce >= 0 && b.model.ent[ce].conf == kConfMax && b.model.ent[ce].synced) {
              pick_loop = &c;
              break;
            }
          }
          const Loop& o = *pick_loop;
          bool loop_pc = b.chance(2);
          in.fix_pc = loop_pc ? o.block_pc(o.start) : in.pc;
          in.fix_look = 1 + b.rand_int(3);
          for (int s = 0; s < 2; ++s) in.fix_look_off[s] = b.rand_int(16);
          if (loop_pc) in.fix_look_off[b.rand_int(2)] = o.off_from(o.start);
          in.fix_look_reach = b.rand_int(4);
          in.fix_look_taken = b.rand_int(4);
        }
      }
      if (b.queue.empty() && b.chance(2)) {
        // a garbage or stale record
        Rec r;
        r.pc = in.pc;
        r.pdiv = !b.chance(10);
        r.pdi = b.chance(2) ? in.dinfo : (uint32_t)b.rand_int(1 << 21);
        r.ptaken = b.rand_int(4);
        r.rtaken = b.rand_int(4);
        r.rvalid = b.rand_int(4);
        r.owner = b.chance(3) ? owners[b.rand_int(3)] : b.owner;
        r.cbp = b.rand_int(4);
        r.meta = b.chance(2) ? lk.meta : (b.rand64() & kMetaMask);
        in.trn_valid = true;
        in.trn = r;
      }
      b.finish(in);
    }
    // configuration events
    if (b.chance(300)) {
      Inputs in = b.base();
      in.flush = 1 << kFlushLp;
      b.cycle(in);
    }
    if (b.chance(150)) b.lp_en = !b.lp_en;
    if (!b.lp_en && b.chance(4)) b.lp_en = true;
    if (b.chance(120)) b.part_en = !b.part_en;
    if (b.chance(60)) b.owner = owners[b.rand_int(3)];
  }
  b.drain();
  std::printf("  %s: %ld cycles, %ld blocks, %ld mispredicts, %ld entries corrected by repairs,"
              " %ld times another set held a corrected slot's way and number\n",
              b.test.c_str(), b.now, f.blocks, f.mispredicts, b.model.corrections,
              b.model.alias_meets);
  return true;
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
      {"loop_trip3", test_loop_3, 0},
      {"loop_trip17", test_loop_17, 0},
      {"loop_trip100", test_loop_100, 0},
      {"loop_forward_branch", test_loop_if, 0},
      {"turn", test_turn, 0},
      {"both_slots", test_both_slots, 0},
      {"stale_record", test_stale_record, 0},
      {"owner_partition", test_owner, 0},
      {"foreign_victim", test_foreign_victim, 0},
      {"ages", test_ages, 0},
      {"flush", test_flush, 0},
      {"disable", test_disable, 0},
      {"saturation", test_saturation, 0},
      {"meet", test_meet, 0},
      {"fix_one_set", test_fix_one_set, 0},
      {"random_1", test_random, 1},
      {"random_2", test_random, 2},
      {"random_3", test_random, 3},
  };
  int passed = 0;
  int failed = 0;
  long cov[12] = {};
  long cov_found = 0;
  long cov_found_ovr = 0;
  for (const Case& item : cases) {
    Bench bench;
    bench.test = std::string(item.name);
    bench.rng.seed(1000 + item.seed);
    bench.reset();
    bool ok = item.fn(bench, item.seed) && bench.errors == 0;
    bench.dut->final();
#if VM_COVERAGE
    bench.context->coveragep()->write(("coverage_" + bench.test + ".dat").c_str());
#endif
    if (bench.context->gotError()) {
      std::printf("  %s: assertion failed\n", item.name);
      ok = false;
    }
    ok ? ++passed : ++failed;
    std::printf("lp %s: %s (%d checks, %d errors, %ld cycles)\n", item.name, ok ? "pass" : "FAIL",
                bench.checks, bench.errors, bench.now);
    cov[0] += bench.cover_ovr;
    cov[1] += bench.cover_wrong;
    cov[2] += bench.cover_alloc;
    cov[3] += bench.cover_restore;
    cov[4] += bench.cover_both;
    cov[5] += bench.cover_sat;
    cov[6] += bench.model.decays;
    cov[7] += bench.model.replacements;
    cov[8] += bench.model.alloc_meets_count;
    cov[9] += bench.model.train_meets_repair;
    cov[10] += bench.model.turn_meets_update;
    cov[11] += bench.model.desyncs;
    cov_found += bench.model.found_fixes;
    cov_found_ovr += bench.cover_found_ovr;
  }
  std::printf("lp cover: %ld overrides used, %ld wrong, %ld allocations, %ld repairs, %ld lookups"
              " with both slots hit, %ld entry-cycles at 4095\n",
              cov[0], cov[1], cov[2], cov[3], cov[4], cov[5]);
  std::printf("lp meets: %ld failed allocations that aged a set, %ld allocations over a valid entry,"
              " %ld allocations in a cycle with a load, correction or update, %ld trainings in a"
              " repair cycle, %ld count updates in the cycle their entry turns, %ld branches that"
              " ran uncounted and took their entry out of sync\n",
              cov[6], cov[7], cov[8], cov[9], cov[10], cov[11]);
  if (cov[10] == 0) {
    std::printf("lp: no count update met a turn of its entry\n");
    ++failed;
  }
  std::printf("lp: %ld entries corrected by a misfetch lookup, %ld misfetch lookups with the override\n",
              cov_found, cov_found_ovr);
  if (cov_found == 0 || cov_found_ovr == 0) {
    std::printf("lp: no misfetch lookup corrected an entry or overrode a slot\n");
    ++failed;
  }
  if (cov[11] == 0) {
    std::printf("lp: no branch took its entry out of sync\n");
    ++failed;
  }
  std::printf("lp: %d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
