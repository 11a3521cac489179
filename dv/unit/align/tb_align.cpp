#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vgm_align.h"
#include "verilated.h"

namespace {

// FTQ record fields read by the unit (rtl/include/gm_defs.vh)
constexpr int kFrDinfo = 56;
constexpr int kFrExit = 336;
constexpr int kFrNext = 338;
constexpr int kFrFault = 400;

#ifndef FTQ_ENTRIES
#define FTQ_ENTRIES 32
#endif
constexpr int kFtqEntries = FTQ_ENTRIES;
constexpr int kFtqIdxW = kFtqEntries <= 8 ? 3 : kFtqEntries <= 16 ? 4 : kFtqEntries <= 32 ? 5 : 6;
constexpr uint64_t kFetchAhead = kFtqEntries - 4 < 8 ? kFtqEntries - 4 : 8;
constexpr uint64_t kVaMask = (1ull << 56) - 1;

enum Type { kCond = 0, kJump = 1, kCall = 2, kRet = 3, kIjmp = 4, kIcall = 5 };
enum Exit { kFall = 0, kSlot0 = 1, kSlot1 = 2 };
enum Rdr { kSerial = 0, kMispred = 1, kRefetch = 2, kMisfetch = 3 };
enum Mode { kBare = 0, kSv39 = 1, kSv48 = 2 };

// independent RV64GC length and control-transfer decoder
struct Decoded {
  bool rvc;
  bool ct;
  int type;
  bool direct;
  int64_t imm;
};

bool is_link(uint32_t r) { return r == 1 || r == 5; }

int64_t sext(uint64_t v, int bits) {
  uint64_t m = 1ull << (bits - 1);
  v &= (1ull << bits) - 1;
  return static_cast<int64_t>((v ^ m) - m);
}

uint32_t bit(uint32_t w, int b) { return (w >> b) & 1; }
uint32_t bits(uint32_t w, int hi, int lo) { return (w >> lo) & ((1u << (hi - lo + 1)) - 1); }

Decoded decode(uint32_t w) {
  Decoded d{};
  d.rvc = (w & 3) != 3;
  if (d.rvc) {
    uint32_t q = w & 3, f3 = bits(w, 15, 13), rs1 = bits(w, 11, 7), rs2 = bits(w, 6, 2);
    if (q == 1 && f3 == 5) {
      d.ct = true;
      d.type = kJump;
      d.direct = true;
      uint64_t imm = (bit(w, 12) << 11) | (bit(w, 8) << 10) | (bits(w, 10, 9) << 8) |
                     (bit(w, 6) << 7) | (bit(w, 7) << 6) | (bit(w, 2) << 5) | (bit(w, 11) << 4) |
                     (bits(w, 5, 3) << 1);
      d.imm = sext(imm, 12);
    } else if (q == 1 && (f3 == 6 || f3 == 7)) {
      d.ct = true;
      d.type = kCond;
      d.direct = true;
      uint64_t imm = (bit(w, 12) << 8) | (bits(w, 6, 5) << 6) | (bit(w, 2) << 5) |
                     (bits(w, 11, 10) << 3) | (bits(w, 4, 3) << 1);
      d.imm = sext(imm, 9);
    } else if (q == 2 && f3 == 4 && rs1 != 0 && rs2 == 0) {
      d.ct = true;
      if (bit(w, 12)) {
        d.type = kIcall;
      } else {
        d.type = is_link(rs1) ? kRet : kIjmp;
      }
    }
    return d;
  }
  uint32_t op = w & 0x7f, f3 = bits(w, 14, 12), rd = bits(w, 11, 7), rs1 = bits(w, 19, 15);
  if (op == 0x63 && f3 != 2 && f3 != 3) {
    d.ct = true;
    d.type = kCond;
    d.direct = true;
    uint64_t imm = (bit(w, 31) << 12) | (bit(w, 7) << 11) | (bits(w, 30, 25) << 5) |
                   (bits(w, 11, 8) << 1);
    d.imm = sext(imm, 13);
  } else if (op == 0x6f) {
    d.ct = true;
    d.type = is_link(rd) ? kCall : kJump;
    d.direct = true;
    uint64_t imm = (bit(w, 31) << 20) | (bits(w, 19, 12) << 12) | (bit(w, 20) << 11) |
                   (bits(w, 30, 21) << 1);
    d.imm = sext(imm, 21);
  } else if (op == 0x67 && f3 == 0) {
    d.ct = true;
    d.type = is_link(rd) ? kIcall : (is_link(rs1) ? kRet : kIjmp);
  }
  return d;
}

// dinfo {straddle, end, slot1, slot0}, slot {valid, type, offset}
struct Slot {
  bool valid = false;
  int type = 0;
  int off = 0;
  bool operator==(const Slot& o) const {
    return valid == o.valid && (!valid || (type == o.type && off == o.off));
  }
};

struct Dinfo {
  Slot s0, s1;
  int end = 15;
  bool straddle = false;
  uint32_t pack() const {
    auto ps = [](const Slot& s) -> uint32_t {
      return s.valid ? (0x80u | (uint32_t(s.type) << 4) | uint32_t(s.off)) : 0u;
    };
    return ps(s0) | (ps(s1) << 8) | (uint32_t(end) << 16) | (uint32_t(straddle) << 20);
  }
};

struct Inst {
  uint64_t pc;
  uint32_t word;
  int off;
  Decoded d;
};

// program: a linear layout of random instructions, grown on demand
class Program {
 public:
  explicit Program(std::mt19937_64& rng) : rng_(rng) {}

  // a region that reaches limit ends there with a whole instruction
  void add_region(uint64_t base, uint64_t limit = ~0ull) {
    regions_.push_back({base, base, limit});
    grow(regions_.size() - 1, base + 256);
  }

  uint16_t hw(uint64_t a) {
    ensure(a);
    auto it = mem_.find(a & kVaMask);
    if (it != mem_.end()) return it->second;
    return static_cast<uint16_t>(hash(a));
  }

  bool is_start(uint64_t a) {
    ensure(a);
    return starts_.count(a & kVaMask) != 0;
  }

  uint64_t random_start() {
    const auto& r = regions_[rng_() % regions_.size()];
    uint64_t span = r.top - r.base;
    uint64_t a = r.base + ((rng_() % span) & ~1ull);
    while (!starts_.count(a)) a -= 2;
    return a;
  }

 private:
  struct Region {
    uint64_t base;
    uint64_t top;
    uint64_t limit;
  };

  static uint64_t hash(uint64_t a) {
    a ^= a >> 33;
    a *= 0xff51afd7ed558ccdull;
    a ^= a >> 29;
    return a;
  }

  void ensure(uint64_t a) {
    for (size_t i = 0; i < regions_.size(); ++i) {
      if (a >= regions_[i].base && a < regions_[i].top + 0x4000 && a + 128 > regions_[i].top) {
        grow(i, a + 128);
      }
    }
  }

  uint32_t random_ct() {
    static const uint32_t kLinks[] = {0, 1, 5, 1, 5, 7, 9, 2};
    uint32_t rd = kLinks[rng_() % 8], rs1 = kLinks[rng_() % 8];
    uint32_t r = static_cast<uint32_t>(rng_());
    switch (rng_() % 10) {
      case 0:
      case 1:  // branch
        return (r & 0xfe000f80u) | ((rng_() % 8) << 12) | 0x63u | (r & 0x000f8000u);
      case 2:  // jal
        return (r & 0xfffff000u) | (rd << 7) | 0x6fu;
      case 3:  // jalr
        return (r & 0xfff00000u) | (rs1 << 15) | (rd << 7) | 0x67u;
      case 4:  // c.j
        return 0xa001u | (r & 0x1ffcu);
      case 5:
      case 6:  // c.beqz, c.bnez
        return ((6u + (rng_() & 1)) << 13) | (r & 0x1ffcu) | 1u;
      case 7:  // c.jr
        return 0x8002u | ((rs1 ? rs1 : 1) << 7);
      case 8:  // c.jalr
        return 0x9002u | ((rs1 ? rs1 : 1) << 7);
      default:
        return 0x00000013u;
    }
  }

  void grow(size_t i, uint64_t upto) {
    Region& r = regions_[i];
    while (r.top < upto && r.top < r.limit) {
      uint32_t w;
      int p = static_cast<int>(rng_() % 100);
      if (p < 14) {
        w = random_ct();
      } else if (p < 55) {
        w = static_cast<uint32_t>(rng_()) | 3u;
      } else {
        w = static_cast<uint32_t>(rng_()) & 0xffffu;
        if ((w & 3) == 3) w &= ~1u;
      }
      if (r.limit - r.top == 2 && (w & 3) == 3) w = 0x0001u;
      starts_.insert(r.top);
      mem_[r.top] = static_cast<uint16_t>(w);
      if ((w & 3) == 3) {
        mem_[r.top + 2] = static_cast<uint16_t>(w >> 16);
        r.top += 4;
      } else {
        r.top += 2;
      }
    }
  }

  std::mt19937_64& rng_;
  std::vector<Region> regions_;
  std::map<uint64_t, uint16_t> mem_;
  std::set<uint64_t> starts_;
};

// predecode of one block from the program
struct Block {
  uint64_t seq;
  uint64_t start;
  bool sin;
  std::vector<Inst> insts;
  bool so;
  int lim;
  Dinfo d;
  uint64_t target0, target1;
  // record as predicted, and as corrected
  Dinfo p;
  int taken0, taken1, ijpv;
  int exit, fexit;
  uint64_t next, fnext;
  // the corrected next address is past the end of the 56 bits
  bool fnext_end;
  bool misfetch;
  int fault;  // 0 none, 1 access, 2 page
  bool bad;
  uint64_t bad_pc;
};

int exit_of(const Dinfo& di, const Block& b) {
  if (di.s0.valid && b.taken0) return kSlot0;
  if (di.s1.valid) {
    int t = di.s1.type;
    bool tk = t == kCond ? b.taken1 : (t == kIjmp || t == kIcall) ? b.ijpv : 1;
    if (tk) return kSlot1;
  }
  return kFall;
}

bool matches(const Dinfo& p, const Dinfo& d, int exit) {
  if (exit == kSlot0) return p.s0.valid && p.s0 == d.s0;
  if (exit == kSlot1) return p.s1.valid && p.s0 == d.s0 && p.s1 == d.s1;
  return p.s0 == d.s0 && p.s1 == d.s1 && p.end == d.end;
}

// a translated address extends from bit 55, which keeps a sum that ran past the lower half
uint64_t extend(uint64_t a, int mode) {
  a &= kVaMask;
  if (mode == kBare) return a;
  return static_cast<uint64_t>(sext(a, 56));
}

// A direct offset reaches at most 1 MiB, so a 56-bit direct target in the first 2 MiB of a block in the last 2 MiB
// ran past the top, and one in the last 2 MiB of a block in the first 2 MiB ran below zero.
bool direct_wrapped(uint64_t base, uint64_t target) {
  const uint64_t window = 1ull << 21;
  bool base_top = base >= kVaMask + 1 - window, base_bottom = base < window;
  return (base_top && target < window) || (base_bottom && target >= kVaMask + 1 - window);
}

// the whole address that a wrapped 56-bit address stands for: above the space from the lower half, below zero
// from the upper half
uint64_t whole_past_end(uint64_t a) { return ((a >> 55) & 1) ? (a | ~kVaMask) : (a | (1ull << 56)); }

// the address after an instruction, whose carry out of Bare's 56 bits is kept
uint64_t after(uint64_t pc, unsigned length, int mode) {
  uint64_t sum = (pc & kVaMask) + length;
  return mode == kBare ? sum : extend(sum, mode);
}

struct Expect {
  uint64_t seq;
  uint64_t pc;
  uint32_t instr;
  bool rvc;
  int idx;
  int off;
  bool slotv;
  int slot;
  bool taken;
  uint64_t target;
  bool exc;
  int cause;
  uint64_t tval;
  // the instruction is the last one before the end of the 56 bits
  bool end;
  bool bare;
};

class Bench {
 public:
  Bench(uint64_t seed, int policy_bias, int redirect_rate, int stall_rate, bool space_end = false)
      : rng_(seed), prog_(rng_), policy_bias_(policy_bias), redirect_rate_(redirect_rate),
        stall_rate_(stall_rate), space_end_(space_end) {
    ctx_ = std::make_unique<VerilatedContext>();
    ctx_->randSeed(static_cast<int>(seed));
    dut_ = std::make_unique<Vgm_align>(ctx_.get());
    prog_.add_region(0x80000000ull);
    prog_.add_region(0x00ffffffffff0000ull);
    prog_.add_region(0x00007ffffffff000ull);
    prog_.add_region(0x0000004000000000ull);
    prog_.add_region(0x0000800010000000ull);
    // code that runs to the end of the 56 bits, and the start of the space it wraps to, which also
    // takes the place of the region near zero
    if (space_end_) {
      prog_.add_region(0x00ffffffffffff00ull, 1ull << 56);
      prog_.add_region(0);
    } else {
      prog_.add_region(0x0000000000000100ull);
    }
  }

  bool run(int cycles);
  std::string error;

 private:
  Block make_block(uint64_t seq, uint64_t start);
  void predecode(Block& b);
  void push_expect(const Block& b, int from);
  void restart(uint64_t seq, uint64_t start);
  void restart_after(Block& b);
  void set_record(int idx);
  bool kept_done() const;
  void set_window(const Block& b, bool junk);
  bool check_lanes();
  bool check_pd();
  bool fail(const char* what, uint64_t a = 0, uint64_t b = 0) {
    char buf[512];
    snprintf(buf, sizeof buf, "cycle %llu: %s (%llx, %llx)", (unsigned long long)cycle_, what,
             (unsigned long long)a, (unsigned long long)b);
    error = buf;
    return false;
  }

  std::mt19937_64 rng_;
  Program prog_;
  int policy_bias_, redirect_rate_, stall_rate_;
  bool space_end_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vgm_align> dut_;
  uint64_t cycle_ = 0;

  std::map<uint64_t, Block> blocks_;
  uint64_t fseq_ = 0;
  int foff_ = 0;
  uint64_t last_seq_ = 0;
  int epoch_ = 0;
  int mode_ = kBare;
  int policy_ = 0;
  std::deque<Expect> expect_;
  std::deque<std::pair<uint64_t, int>> history_;
  uint64_t delivered_seq_ = 0;
  bool halted_ = false;
  bool fault_seen_ = false;
  int junk_left_ = 0;
  uint64_t junk_start_ = 0;
  int junk_seq_ = 0;
  int stale_left_ = 0;
  bool mf_pending_ = false;
  bool resend_ = false;
  uint64_t resend_seq_ = 0;
  int resend_off_ = 0;
  bool resend_late_ = false;
  bool copy_pending_ = false;
  bool released_ = false;
  int held_ = 0;
  uint64_t resends_ = 0;
  uint64_t late_resends_ = 0;
  uint64_t mf_seq_ = 0;
  struct Ftq {
    Dinfo p;
    int exit = 0;
    uint64_t next = 0;
    bool fault = false;
    bool sv = false;
    uint16_t shw = 0;
    uint64_t seq = ~0ull;
  } ftq_[kFtqEntries];
  uint64_t idle_ = 0;
  uint64_t insts_ = 0;
  uint64_t misfetches_ = 0;
  uint64_t straddles_ = 0;
  uint64_t refetches_ = 0;
  uint64_t faults_ = 0;
  uint64_t straddle_faults_ = 0;
  uint64_t straddle_slots_ = 0;
  uint64_t straddle_refetches_ = 0;
  uint64_t refetch_faults_ = 0;
  uint64_t refetch_cleared_ = 0;
  uint64_t refetch_faults_wide_ = 0;
  uint64_t refetch_faults_line_end_ = 0;
  uint64_t refetch_faults_page_end_ = 0;
  uint64_t end_bare_ = 0;
  uint64_t end_translated_ = 0;
  uint64_t end_faults_ = 0;
  uint64_t wrapped_targets_ = 0;

 public:
  std::string stats;
};

void Bench::predecode(Block& b) {
  uint64_t line_end = (b.start | 63) + 1;
  uint64_t limit = std::min(b.start + 32, line_end);
  b.lim = static_cast<int>((limit - b.start) / 2) - 1;
  b.sin = !prog_.is_start(b.start);
  uint64_t pc = b.sin ? b.start - 2 : b.start;
  b.so = false;
  b.insts.clear();
  while (pc < limit) {
    uint32_t w = prog_.hw(pc);
    bool rvc = (w & 3) != 3;
    if (!rvc) {
      if (pc + 2 >= limit) {
        b.so = true;
        break;
      }
      w |= static_cast<uint32_t>(prog_.hw(pc + 2)) << 16;
    }
    Inst in;
    in.pc = pc;
    in.word = w;
    in.d = decode(w);
    in.off = static_cast<int>((pc + (rvc ? 0 : 2) - b.start) / 2);
    b.insts.push_back(in);
    pc += rvc ? 2 : 4;
  }

  // slots under the fetch-block policy
  Dinfo d;
  d.end = b.lim;
  d.straddle = b.sin;
  std::vector<const Inst*> cts;
  for (const auto& in : b.insts)
    if (in.d.ct) cts.push_back(&in);
  b.target0 = b.target1 = 0;
  if (!cts.empty()) {
    if (policy_ == 0 && cts[0]->d.type == kCond) {
      d.s0 = {true, kCond, cts[0]->off};
      b.target0 = (cts[0]->pc + cts[0]->d.imm) & kVaMask;
      if (cts.size() > 1) {
        d.s1 = {true, cts[1]->d.type, cts[1]->off};
        d.end = cts[1]->off;
        if (cts[1]->d.direct) b.target1 = (cts[1]->pc + cts[1]->d.imm) & kVaMask;
      }
    } else {
      d.s1 = {true, cts[0]->d.type, cts[0]->off};
      d.end = cts[0]->off;
      if (cts[0]->d.direct) b.target1 = (cts[0]->pc + cts[0]->d.imm) & kVaMask;
    }
  }
  b.d = d;
}

Block Bench::make_block(uint64_t seq, uint64_t start) {
  Block b{};
  b.seq = seq;
  b.start = start & kVaMask;
  predecode(b);

  // prediction, correct most of the time
  b.p = b.d;
  int corrupt = static_cast<int>(rng_() % 100);
  if (corrupt < 4) {
    b.p = Dinfo{};
    b.p.end = b.lim;
  } else if (corrupt < 7) {
    b.p.s1 = Slot{};
    b.p.end = b.lim;
  } else if (corrupt < 9 && b.p.s1.valid) {
    b.p.s1.type = static_cast<int>(rng_() % 6);
  } else if (corrupt < 11) {
    b.p.s0 = {true, kCond, static_cast<int>(rng_() % (b.lim + 1))};
  } else if (corrupt < 13) {
    b.p.end = static_cast<int>(rng_() % (b.lim + 1));
  } else if (corrupt < 14) {
    b.p.s1 = {true, static_cast<int>(rng_() % 6), static_cast<int>(rng_() % (b.lim + 1))};
    b.p.end = b.p.s1.off;
  }
  b.taken0 = static_cast<int>(rng_() % 3 == 0);
  b.taken1 = static_cast<int>(rng_() % 2);
  b.ijpv = static_cast<int>(rng_() % 4 != 0);
  b.exit = exit_of(b.p, b);
  b.next = b.exit == kFall ? b.start + 2 * (b.p.end + 1) : prog_.random_start();
  b.misfetch = !matches(b.p, b.d, b.exit);
  if (b.misfetch) {
    b.fexit = exit_of(b.d, b);
    b.fnext = b.fexit == kFall ? b.start + 2 * (b.d.end + 1) : prog_.random_start();
  } else {
    b.fexit = b.exit;
    b.fnext = b.next;
  }
  b.fnext_end = (b.fnext >> 56) != 0;
  b.next &= kVaMask;
  b.fnext &= kVaMask;

  int f = static_cast<int>(rng_() % 1000);
  b.fault = f < 12 ? 2 : f < 20 ? 1 : 0;
  b.bad = f < 4;
  b.bad_pc = rng_() | (1ull << 60);
  return b;
}

void Bench::push_expect(const Block& b, int from) {
  int idx = static_cast<int>(b.seq % kFtqEntries);
  if (b.fault) {
    Expect e{};
    bool join = b.sin && from == 0;
    if (join) ++straddle_faults_;
    // the lane names the instruction whose last halfword is at the start offset
    uint64_t pc = join ? b.start - 2 : b.start + 2 * from;
    for (const auto& in : b.insts)
      if (from > 0 && in.off == from && !in.d.rvc) pc = in.pc;
    // a joined first half keeps its own address, and only tval is the full one
    e.pc = b.bad && !join ? b.bad_pc : extend(pc, mode_);
    e.tval = b.bad ? b.bad_pc : extend(join ? b.start : pc, mode_);
    e.seq = b.seq;
    e.exc = true;
    e.cause = b.fault == 2 ? 12 : 1;
    e.idx = idx;
    e.off = from;
    e.rvc = !join;
    expect_.push_back(e);
    return;
  }
  int last = (b.fexit == kSlot0) ? b.d.s0.off : b.d.end;
  for (const auto& in : b.insts) {
    if (in.off < from || in.off > last) continue;
    Expect e{};
    e.seq = b.seq;
    e.pc = extend(in.pc, mode_);
    e.rvc = in.d.rvc;
    e.instr = e.rvc ? (in.word & 0xffff) : in.word;
    e.idx = idx;
    e.off = in.off;
    e.slotv = (b.d.s0.valid && b.d.s0.off == in.off) || (b.d.s1.valid && b.d.s1.off == in.off);
    e.slot = (b.d.s1.valid && b.d.s1.off == in.off) ? 1 : 0;
    e.taken = (b.fexit == kSlot0 && b.d.s0.off == in.off) ||
              (b.fexit == kSlot1 && b.d.s1.valid && b.d.s1.off == in.off);
    e.target = e.taken ? extend(b.fnext, mode_) : after(in.pc, e.rvc ? 2 : 4, mode_);
    e.end = !e.taken && (((in.pc & kVaMask) + (e.rvc ? 2 : 4)) >> 56) != 0;
    e.bare = mode_ == kBare;
    // a taken direct exit whose target wrapped around an end of Bare's space predicts it whole
    bool direct = e.slot == 0 || b.d.s1.type == kCond || b.d.s1.type == kJump || b.d.s1.type == kCall;
    if (e.taken && direct && mode_ == kBare && direct_wrapped(b.start, b.fnext)) {
      e.target = whole_past_end(b.fnext);
      ++wrapped_targets_;
    }
    expect_.push_back(e);
  }
}

bool Bench::kept_done() const {
  for (const Expect& e : expect_)
    if (e.seq == resend_seq_) return false;
  return true;
}

void Bench::set_record(int idx) {
  const Ftq& f = ftq_[idx];
  auto& rec = dut_->gm_ftq_al_rec;
  for (size_t i = 0; i < sizeof(rec) / sizeof(rec[0]); ++i) rec[i] = static_cast<uint32_t>(rng_());
  auto put = [&](int lsb, int width, uint64_t v) {
    for (int i = 0; i < width; ++i) {
      int b = lsb + i;
      uint32_t m = 1u << (b % 32);
      if ((v >> i) & 1)
        rec[b / 32] |= m;
      else
        rec[b / 32] &= ~m;
    }
  };
  put(kFrDinfo, 21, f.p.pack());
  put(kFrExit, 2, static_cast<uint64_t>(f.exit));
  put(kFrNext, 56, f.next);
  put(kFrFault, 1, f.fault);
  dut_->gm_ftq_al_straddle_valid = f.sv;
  dut_->gm_ftq_al_straddle_hw = f.shw;
  // once the corrected block has left the decode port its entry can be committed and released,
  // which clears the settled bit while the copy sent again by the restart still waits
  bool released = copy_pending_ && idx == static_cast<int>(resend_seq_ % kFtqEntries) &&
                  f.seq == resend_seq_ && kept_done();
  released_ = released;
  dut_->gm_ftq_al_settled = !released;
}

void Bench::set_window(const Block& b, bool junk) {
  uint64_t line_end = (b.start | 63) + 1;
  for (int i = 0; i < 16; ++i) {
    uint64_t a = b.start + 2 * i;
    uint16_t h = (a < line_end && !junk) ? prog_.hw(a) : static_cast<uint16_t>(rng_());
    uint32_t& w = dut_->gm_icache_data_f1[i / 2];
    if (i & 1)
      w = (w & 0xffffu) | (static_cast<uint32_t>(h) << 16);
    else
      w = (w & 0xffff0000u) | h;
  }
  dut_->gm_icache_pc_f1 = b.start;
}

void Bench::restart(uint64_t seq, uint64_t start) {
  for (auto it = blocks_.upper_bound(seq - 1); it != blocks_.end();) it = blocks_.erase(it);
  Block b = make_block(seq, start);
  blocks_[seq] = b;
  last_seq_ = seq;
}

void Bench::restart_after(Block& b) {
  for (auto it = blocks_.upper_bound(b.seq); it != blocks_.end();) it = blocks_.erase(it);
  b.misfetch = false;
  b.p = b.d;
  b.exit = b.fexit;
  b.next = b.fnext;
  fseq_ = b.seq + 1;
  foff_ = 0;
}

bool Bench::check_lanes() {
  if (!dut_->gm_ifu_dec_ready) return true;
  uint8_t v = dut_->gm_ifu_dec_valid;
  for (int l = 0; l < 8; ++l) {
    if (!((v >> l) & 1)) break;
    if (expect_.empty()) return fail("unexpected instruction", l);
    Expect e = expect_.front();
    expect_.pop_front();
    auto lane64 = [&](const VlWide<16>& w) {
      return (static_cast<uint64_t>(w[2 * l + 1]) << 32) | w[2 * l];
    };
    uint64_t pc = lane64(dut_->gm_ifu_dec_pc);
    bool exc = (dut_->gm_ifu_dec_exc >> l) & 1;
    if (pc != e.pc) return fail("pc", pc, e.pc);
    if (exc != e.exc) return fail("exception flag", exc, e.exc);
    int idx = static_cast<int>((static_cast<uint64_t>(dut_->gm_ifu_dec_ftq_idx) >> (kFtqIdxW * l)) &
                               (kFtqEntries - 1));
    int off = static_cast<int>((dut_->gm_ifu_dec_offset >> (4 * l)) & 15);
    if (idx != e.idx) return fail("ftq index", idx, e.idx);
    if (off != e.off) return fail("offset", off, e.off);
    if (exc) {
      if (dut_->gm_ifu_dec_exc_cause != e.cause) return fail("cause", dut_->gm_ifu_dec_exc_cause, e.cause);
      if (dut_->gm_ifu_dec_exc_tval != e.tval) return fail("tval", dut_->gm_ifu_dec_exc_tval, e.tval);
      fault_seen_ = true;
      ++faults_;
      if (e.tval >> 56 == 1) ++end_faults_;
      history_.push_back({e.seq, off});
      continue;
    }
    uint32_t instr = dut_->gm_ifu_dec_instr[l];
    bool rvc = (dut_->gm_ifu_dec_rvc >> l) & 1;
    bool slotv = (dut_->gm_ifu_dec_slot_valid >> l) & 1;
    int slot = (dut_->gm_ifu_dec_slot >> l) & 1;
    bool taken = (dut_->gm_ifu_dec_pred_taken >> l) & 1;
    uint64_t target = lane64(dut_->gm_ifu_dec_pred_target);
    if (instr != e.instr) return fail("instruction", instr, e.instr);
    if (rvc != e.rvc) return fail("rvc", rvc, e.rvc);
    if (slotv != e.slotv) return fail("slot valid", slotv, e.slotv);
    if (slotv && slot != e.slot) return fail("slot", slot, e.slot);
    if (taken != e.taken) return fail("predicted taken", taken, e.taken);
    if (target != e.target) return fail("predicted target", target, e.target);
    history_.push_back({e.seq, off});
    ++insts_;
    if (e.end) ++(e.bare ? end_bare_ : end_translated_);
  }
  return true;
}

bool Bench::check_pd() {
  int idx = dut_->gm_align_pd_idx;
  Ftq& f = ftq_[idx];
  // the carried first half is written back by every delivery, a fault lane included
  if (dut_->gm_align_pd_straddle_valid) {
    auto st = blocks_.find(f.seq);
    if (st == blocks_.end()) return fail("straddle write-back for an unknown entry", idx);
    if (!st->second.sin) return fail("straddle write-back for a block without a carried half", idx);
    if (dut_->gm_align_pd_straddle_hw != prog_.hw(st->second.start - 2))
      return fail("write-back straddle half", dut_->gm_align_pd_straddle_hw, prog_.hw(st->second.start - 2));
    f.sv = true;
    f.shw = dut_->gm_align_pd_straddle_hw;
  }
  if (!dut_->gm_align_pd_valid) return true;
  auto it = blocks_.find(f.seq);
  if (it == blocks_.end()) return fail("write-back for an unknown entry", idx);
  const Block& b = it->second;
  if (dut_->gm_align_pd_dinfo != b.d.pack()) return fail("write-back dinfo", dut_->gm_align_pd_dinfo, b.d.pack());
  if (dut_->gm_align_pd_target0 != b.target0) return fail("write-back target 0", dut_->gm_align_pd_target0, b.target0);
  if (dut_->gm_align_pd_target1 != b.target1) return fail("write-back target 1", dut_->gm_align_pd_target1, b.target1);
  if (dut_->gm_align_pd_straddle_valid != b.sin) return fail("write-back straddle", dut_->gm_align_pd_straddle_valid, b.sin);
  delivered_seq_ = std::max(delivered_seq_, b.seq);
  if (b.sin) ++straddles_;
  if (b.sin && ((b.d.s0.valid && b.d.s0.off == 0) || (b.d.s1.valid && b.d.s1.off == 0)))
    ++straddle_slots_;
  return true;
}

bool Bench::run(int cycles) {
  auto& d = *dut_;
  d.clk = 0;
  d.rst_n = 0;
  d.gm_icache_valid_f1 = 1;
  d.gm_ifu_dec_ready = 1;
  d.eval();
  for (int i = 0; i < 3; ++i) {
    d.clk = 1;
    d.eval();
    if (d.gm_align_ready_f1) return fail("ready in reset");
    d.clk = 0;
    d.eval();
  }
  d.rst_n = 1;
  restart(0, prog_.random_start());
  for (int i = 0; i < kFtqEntries; ++i) ftq_[i] = Ftq{};
  auto alloc = [&](const Block& b) {
    Ftq& f = ftq_[b.seq % kFtqEntries];
    f = Ftq{};
    f.p = b.p;
    f.exit = b.exit;
    f.next = b.next;
    f.fault = b.bad;
    f.seq = b.seq;
  };
  alloc(blocks_[0]);
  fseq_ = 0;
  foff_ = 0;

  int rdr_next = -1;
  int rdr_next_idx = 0;
  for (cycle_ = 0; cycle_ < static_cast<uint64_t>(cycles); ++cycle_) {
    // final selection: answer a misfetch, or inject a back-end redirect
    d.gm_iag_rdr_valid = 0;
    d.gm_iag_rdr_kind = 0;
    d.gm_iag_rdr_ftq_idx = 0;
    bool backend = false;
    bool want_backend = static_cast<int>(rng_() % 1000) < redirect_rate_ ||
                        (fault_seen_ && expect_.empty());
    if (want_backend) {
      backend = true;
    } else if (rdr_next >= 0) {
      d.gm_iag_rdr_valid = 1;
      d.gm_iag_rdr_kind = kMisfetch;
      d.gm_iag_rdr_ftq_idx = rdr_next_idx;
    }
    if (backend) {
      d.gm_iag_rdr_valid = 1;
      int kind = static_cast<int>(rng_() % 3);
      d.gm_iag_rdr_kind = kind == 0 ? kSerial : kind == 1 ? kMispred : kRefetch;
    }

    d.gm_ifu_dec_ready = static_cast<int>(rng_() % 100) >= stall_rate_;
    d.gm_iag_epoch = epoch_;
    d.gm_cfg_mode = mode_;
    d.gm_cfg_policy = policy_;

    // cache output
    bool present = false;
    bool junk = false;
    if (stale_left_ > 0 && rng_() % 2) {
      Block s = make_block(0, prog_.random_start());
      set_window(s, true);
      d.gm_icache_epoch_f1 = (epoch_ + 15) & 15;
      d.gm_icache_ftq_idx_f1 = static_cast<int>(rng_() % kFtqEntries);
      d.gm_icache_offset_f1 = 0;
      d.gm_icache_exc_f1 = 0;
      present = true;
      junk = true;
    } else if (junk_left_ > 0 && rng_() % 2) {
      Block s = make_block(0, junk_start_);
      set_window(s, true);
      d.gm_icache_epoch_f1 = epoch_;
      d.gm_icache_ftq_idx_f1 = junk_seq_ % kFtqEntries;
      d.gm_icache_offset_f1 = 0;
      d.gm_icache_exc_f1 = 0;
      present = true;
      junk = true;
    } else if (resend_ && (!resend_late_ || kept_done()) && rng_() % 2) {
      // the corrected block sent again by the restart must not be delivered twice
      const Block& b = blocks_[resend_seq_];
      set_window(b, false);
      d.gm_icache_epoch_f1 = epoch_;
      d.gm_icache_ftq_idx_f1 = static_cast<int>(b.seq % kFtqEntries);
      d.gm_icache_offset_f1 = resend_off_;
      d.gm_icache_exc_f1 = 0;
      present = true;
      junk = true;
    } else if (!halted_ && !mf_pending_ && !resend_ && junk_left_ == 0 &&
               fseq_ <= delivered_seq_ + kFetchAhead &&
               rng_() % 5) {
      if (!blocks_.count(fseq_)) {
        const Block& prev = blocks_[fseq_ - 1];
        bool past_end = prev.fnext_end && mode_ == kBare;
        blocks_[fseq_] = make_block(fseq_, prev.fnext);
        // Bare's sequential address past the end is kept whole, and the block there faults
        if (past_end) {
          Block& b = blocks_[fseq_];
          b.fault = 1;
          b.bad = true;
          b.bad_pc = (1ull << 56) | b.start;
        }
        last_seq_ = fseq_;
        alloc(blocks_[fseq_]);
      }
      const Block& b = blocks_[fseq_];
      set_window(b, false);
      d.gm_icache_epoch_f1 = epoch_;
      d.gm_icache_ftq_idx_f1 = static_cast<int>(b.seq % kFtqEntries);
      d.gm_icache_offset_f1 = foff_;
      d.gm_icache_exc_f1 = b.fault;
      present = true;
    }
    d.gm_icache_valid_f1 = present;
    d.gm_iag_bad_pc = 0;

    d.eval();
    int rd = d.gm_align_ftq_rd_idx;
    set_record(rd);
    d.gm_iag_bad_pc = blocks_.count(ftq_[rd].seq) ? blocks_[ftq_[rd].seq].bad_pc : 0;
    d.eval();

    // sample the port
    if (!check_lanes()) return false;
    if (!check_pd()) return false;
    bool mf = d.gm_align_mf_valid;
    int mf_idx = d.gm_align_mf_ftq_idx;
    bool fire = present && d.gm_align_ready_f1;
    uint32_t mf_dinfo = d.gm_align_mf_dinfo;
    uint64_t mf_t0 = d.gm_align_mf_target0, mf_t1 = d.gm_align_mf_target1;

    d.clk = 1;
    d.eval();
    d.clk = 0;
    d.eval();

    // cache side bookkeeping
    if (fire && !d.gm_iag_rdr_valid) {
      if (stale_left_ > 0 && junk) {
        --stale_left_;
      } else if (resend_ && junk) {
        resend_ = false;
        copy_pending_ = true;
        ++resends_;
        if (resend_late_) ++late_resends_;
      } else if (junk) {
        --junk_left_;
        ++junk_seq_;
      } else {
        const Block& b = blocks_[fseq_];
        push_expect(b, foff_);
        if (b.fault) {
          halted_ = true;
          junk_left_ = static_cast<int>(rng_() % 3);
          junk_start_ = b.next;
          junk_seq_ = static_cast<int>(fseq_ + 1);
        } else if (b.misfetch) {
          junk_left_ = 1 + static_cast<int>(rng_() % 3);
          junk_start_ = b.next;
          junk_seq_ = static_cast<int>(fseq_ + 1);
          mf_pending_ = true;
          mf_seq_ = fseq_;
        }
        ++fseq_;
        foff_ = 0;
      }
    } else if (fire && stale_left_ > 0 && junk) {
      --stale_left_;
    }

    // redirect applied at the end of this cycle
    if (d.gm_iag_rdr_valid) {
      epoch_ = (epoch_ + 1) & 15;
      rdr_next = -1;
      copy_pending_ = false;
      if (backend) {
        expect_.clear();
        // misfetched block not yet delivered is dropped with everything else
        mf_pending_ = false;
        resend_ = false;
        junk_left_ = 0;
        halted_ = false;
        fault_seen_ = false;
        stale_left_ = static_cast<int>(rng_() % 3);
        int kind = d.gm_iag_rdr_kind;
        uint64_t seq = fseq_ ? fseq_ - 1 : 0;
        int off = 0;
        if (!history_.empty()) {
          auto pick = history_.size() > 16 ? history_.end() - 16 : history_.begin();
          pick += static_cast<long>(rng_() % static_cast<uint64_t>(history_.end() - pick));
          // prefer a straddling instruction at offset zero for refetches
          for (auto it = pick; it != history_.end(); ++it) {
            if (it->second == 0 && blocks_.count(it->first) && blocks_[it->first].sin &&
                rng_() % 3 == 0) {
              pick = it;
              break;
            }
          }
          seq = pick->first;
          off = pick->second;
        } else {
          kind = kMispred;
        }
        history_.clear();
        if (kind == kRefetch && blocks_.count(seq) && !blocks_[seq].bad &&
            ftq_[seq % kFtqEntries].seq == seq) {
          fseq_ = seq;
          foff_ = off;
          for (auto it = blocks_.upper_bound(seq); it != blocks_.end();) it = blocks_.erase(it);
          ++refetches_;
          if (off == 0 && blocks_[seq].sin) ++straddle_refetches_;
          // a fault may clear when the block is fetched again, and the translation of a
          // delivered block may fault
          if (blocks_[seq].fault) {
            if (rng_() % 2) {
              blocks_[seq].fault = 0;
              ++refetch_cleared_;
            }
          } else if (rng_() % 4 == 0) {
            Block& r = blocks_[seq];
            r.fault = rng_() % 2 ? 2 : 1;
            ++refetch_faults_;
            uint64_t after = r.start + 2 * (off + 1);
            for (const auto& in : r.insts) {
              if (in.off != off || in.d.rvc) continue;
              ++refetch_faults_wide_;
              if (after % 64 == 0) ++refetch_faults_line_end_;
              if (after % 4096 == 0) ++refetch_faults_page_end_;
            }
          }
        } else {
          if (kind == kSerial) {
            mode_ = static_cast<int>(rng_() % 3);
            policy_ = static_cast<int>(rng_() % 100) < policy_bias_;
          }
          restart(seq + 1, prog_.random_start());
          alloc(blocks_[seq + 1]);
          fseq_ = seq + 1;
          foff_ = 0;
        }
        delivered_seq_ = fseq_ ? fseq_ - 1 : 0;
      } else {
        // misfetch: the corrected block is delivered and the stream continues from it
        Block& b = blocks_[mf_seq_];
        Ftq& f = ftq_[b.seq % kFtqEntries];
        f.p = b.d;
        f.exit = b.fexit;
        f.next = b.fnext;
        mf_pending_ = false;
        junk_left_ = 0;
        restart_after(b);
        f.seq = b.seq;
        if (rng_() % 3 == 0) {
          resend_ = true;
          resend_seq_ = b.seq;
          resend_off_ = static_cast<int>(rng_() % 16);
          resend_late_ = rng_() % 2;
        }
        ++misfetches_;
      }
    }

    // misfetch request seen in this cycle
    if (mf) {
      if (!mf_pending_) return fail("misfetch not expected", mf_idx);
      const Block& b = blocks_[mf_seq_];
      if (mf_idx != static_cast<int>(b.seq % kFtqEntries)) return fail("misfetch entry", mf_idx, b.seq % kFtqEntries);
      if (mf_dinfo != b.d.pack()) return fail("misfetch dinfo", mf_dinfo, b.d.pack());
      if (mf_t0 != b.target0) return fail("misfetch target 0", mf_t0, b.target0);
      if (mf_t1 != b.target1) return fail("misfetch target 1", mf_t1, b.target1);
      rdr_next = 1;
      rdr_next_idx = mf_idx;
    }

    // the copy drops whole and needs no record, so a released entry must not hold it
    if (released_ && !fire) {
      if (++held_ > 200) return fail("copy of a corrected block held by its released entry", rd);
    } else {
      held_ = 0;
    }

    // progress
    if (d.gm_ifu_dec_valid && d.gm_ifu_dec_ready) idle_ = 0;
    if (++idle_ > 3000) return fail("no progress");
  }
  if (insts_ < static_cast<uint64_t>(cycles) / 4) return fail("too few instructions", insts_);
  if (space_end_ && (end_bare_ == 0 || end_translated_ == 0 || end_faults_ == 0))
    return fail("no last instruction of the space in Bare and translated modes, or no fault past it",
                end_bare_ * 1000 + end_translated_, end_faults_);
  if (!wrapped_targets_) return fail("no taken direct target past an end of Bare's space");
  char buf[512];
  snprintf(buf, sizeof buf,
           "%llu instructions, %llu misfetches, %llu straddles (%llu in a slot, %llu faulting), "
           "%llu refetches (%llu into a straddle, %llu faulting, %llu of them on a 32-bit "
           "instruction, %llu at a line end, %llu at a page end, %llu after a fault that cleared), "
           "%llu faults, %llu resends (%llu after the corrected block left the decode port), "
           "%llu taken direct targets past an end of Bare's space",
           (unsigned long long)insts_, (unsigned long long)misfetches_,
           (unsigned long long)straddles_, (unsigned long long)straddle_slots_,
           (unsigned long long)straddle_faults_, (unsigned long long)refetches_,
           (unsigned long long)straddle_refetches_, (unsigned long long)refetch_faults_,
           (unsigned long long)refetch_faults_wide_, (unsigned long long)refetch_faults_line_end_,
           (unsigned long long)refetch_faults_page_end_, (unsigned long long)refetch_cleared_,
           (unsigned long long)faults_,
           (unsigned long long)resends_, (unsigned long long)late_resends_,
           (unsigned long long)wrapped_targets_);
  stats = buf;
  if (space_end_) {
    snprintf(buf, sizeof buf,
             ", %llu last instructions of the space in Bare and %llu translated, %llu faults past the end",
             (unsigned long long)end_bare_, (unsigned long long)end_translated_,
             (unsigned long long)end_faults_);
    stats += buf;
  }
  return true;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  struct Run {
    const char* name;
    uint64_t seed;
    int policy_bias;
    int redirect_rate;
    int stall_rate;
    int cycles;
    bool space_end;
  };
  const Run runs[] = {
      {"bypass, few redirects", 1, 0, 2, 20, 40000},
      {"no bypass", 2, 100, 2, 20, 40000},
      {"mixed policy, many redirects", 3, 50, 12, 30, 40000},
      {"heavy decode stalls", 4, 50, 4, 75, 40000},
      {"no stalls", 5, 30, 3, 0, 40000},
      {"long run", 6, 50, 5, 40, 120000},
      {"end of the address space", 7, 50, 5, 30, 40000, true},
  };
  int passed = 0, failed = 0;
  for (const Run& r : runs) {
    Bench bench(r.seed, r.policy_bias, r.redirect_rate, r.stall_rate, r.space_end);
    bool ok = bench.run(r.cycles);
    printf("ftq %d, %s: %s: %s\n", kFtqEntries, r.name, ok ? "pass" : "FAIL", ok ? bench.stats.c_str() : bench.error.c_str());
    (ok ? passed : failed)++;
  }
  printf("unit-align: %d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
