#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vgm_ftq.h"
#include "layout.h"
#include "verilated.h"

#ifndef FTQ_N
#define FTQ_N 32
#endif
#ifndef GM_INCLUDE_DIR
#define GM_INCLUDE_DIR "rtl/include"
#endif

namespace {

constexpr int kVa = 56;
constexpr uint64_t kVaMask = (1ull << kVa) - 1;
constexpr int kExitFall = 0;
constexpr int kExitSlot0 = 1;
constexpr int kExitSlot1 = 2;
constexpr uint64_t kDsrcRedirect = 5;
constexpr int kRdrSerial = 0;
constexpr int kRdrMispred = 1;
constexpr int kRdrRefetch = 2;
constexpr int kRdrMisfetch = 3;
constexpr int kResResolved = 0;
constexpr int kResMispredict = 1;
constexpr int kResRefetch = 2;
constexpr int kPfLines = 4;

Layout layout;

int wrap(int index) { return ((index % FTQ_N) + FTQ_N) % FTQ_N; }

template <typename Wide>
void to_port(Wide& port, const Bits& bits) {
  for (size_t i = 0; i < bits.words.size(); ++i) port[i] = bits.words[i];
}

template <typename Wide>
Bits from_port(const Wide& port, int width) {
  Bits bits(width);
  for (size_t i = 0; i < bits.words.size(); ++i) bits.words[i] = port[i];
  return bits;
}

// One fetch target queue entry as the specification describes it.
struct Entry {
  bool allocated = false;
  bool written = false;
  Bits rec;
  int pred_taken = 0;
  int pred_exit = 0;
  uint64_t pred_next = 0;
  bool pdi_valid = false;
  uint32_t pdi = 0;
  uint64_t pd_target[2] = {0, 0};
  bool straddle_valid = false;
  uint16_t straddle = 0;
  bool res_valid[2] = {false, false};
  bool res_taken[2] = {false, false};
  uint64_t res_target[2] = {0, 0};
  bool fetched = false;
  bool commit_presented = false;
};

struct Resolve {
  int idx;
  int slot;
  int kind;
  bool taken;
  uint64_t target;
};

struct Prev {
  bool valid = false;
  uint64_t pc = 0;
  int exit = 0;
  int hit = 0;
  int ways = 0;
  Bits btbm;
  uint32_t ftdi = 0;
  bool ftdiv = false;
};

// Inputs of one cycle.
struct Stim {
  bool adv = false;
  bool rdr = false;
  int rdr_kind = 0;
  int rdr_m = 0;
  int fetch_idx = 0;
  int fetch_offset = 0;
  bool ser_req = false;
  bool ser_accept = false;
  int lanes = 0;
  std::vector<Resolve> resolves;
  bool pd = false;
  int pd_idx = 0;
  uint32_t pd_dinfo = 0;
  uint64_t pd_target[2] = {0, 0};
  bool pd_straddle = false;
  uint16_t pd_straddle_hw = 0;
  bool ready = true;
  bool pf_ready = true;
  int rd_idx = 0;
  int al_idx = 0;
  bool fast = false;
  uint64_t fast_pc = 0;
};

class Bench {
 public:
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vgm_ftq> dut;
  std::mt19937_64 rng;
  std::string test;
  int checks = 0;
  int errors = 0;
  uint64_t cycle = 0;

  // model state
  std::vector<Entry> ent = std::vector<Entry>(FTQ_N);
  std::deque<int> order;
  int head = 0;
  int alloc = 0;
  int fcount = 0;
  int foff = 0;
  int epoch = 0;
  std::vector<int> pending_commit;
  std::vector<Resolve> pending_resolves;
  std::deque<Bits> expected_trn;
  Prev prev;

  // final-selection register as driven by the testbench
  bool reg_valid = false;
  int reg_idx = 0;
  Bits reg_rec;
  bool halted = false;
  bool waiting = false;

  // prefetch bookkeeping
  std::deque<std::pair<int, uint64_t>> pf_issued;
  bool pf_last_valid = false;
  uint64_t pf_last_line = 0;

  // counters for coverage
  int fires = 0;
  int pf_fires = 0;
  int trn_seen = 0;
  int redirects = 0;
  int bypass_hits = 0;
  int serials = 0;
  int refetches = 0;
  int full_redirects = 0;
  int fault_fetches = 0;
  int refetch_fault_fetches = 0;
  int meetings = 0;
  // entry whose mispredict was presented with its commit, redirected in the next cycle
  int meet_m = -1;
  bool trace = std::getenv("GM_TRACE") != nullptr;

  explicit Bench(uint64_t seed) : context(new VerilatedContext), dut(new Vgm_ftq(context.get())), rng(seed) {
    context->fatalOnError(false);
  }

  uint64_t rand64() { return rng(); }
  int rand_int(int bound) { return int(rng() % uint64_t(bound)); }
  bool chance(int percent) { return rand_int(100) < percent; }

  void expect(bool ok, const char* what, uint64_t seen, uint64_t want) {
    ++checks;
    if (!ok) {
      ++errors;
      if (errors <= 12) {
        std::printf("  %s: cycle %llu: %s: seen 0x%llx expected 0x%llx\n", test.c_str(),
                    (unsigned long long)cycle, what, (unsigned long long)seen,
                    (unsigned long long)want);
      }
    }
  }

  // records
  Bits random_record(uint64_t pc, bool fault) {
    Bits rec(layout("GM_FR_W"));
    for (auto& word : rec.words) word = uint32_t(rand64());
    int tail = layout("GM_FR_W") % 32;
    if (tail) rec.words.back() &= (1u << tail) - 1;
    rec.set(layout("GM_FR_PC_LSB"), kVa, pc & kVaMask);
    rec.set(layout("GM_FR_EXIT_LSB"), 2, rand_int(3));
    rec.set(layout("GM_FR_NEXT_LSB"), kVa, (rand64() & kVaMask) & ~1ull);
    rec.set(layout("GM_FR_FAULT_BIT"), 1, fault);
    return rec;
  }

  uint64_t random_pc() { return (rand64() & 0xffffffffffull) & ~1ull; }

  bool rec_fault(const Bits& rec) const { return rec.get(layout("GM_FR_FAULT_BIT"), 1); }
  uint64_t rec_pc(const Bits& rec) const { return rec.get(layout("GM_FR_PC_LSB"), kVa); }

  // reset
  void drive_idle() {
    dut->gm_iag_adv_p0 = 0;
    dut->gm_iag_valid_p0 = 0;
    dut->gm_iag_pc_p0 = 0;
    dut->gm_iag_ftq_idx_p0 = 0;
    dut->gm_iag_rdr_valid = 0;
    dut->gm_iag_rdr_kind = 0;
    dut->gm_iag_rdr_ftq_idx = 0;
    dut->gm_iag_rdr_slot = 0;
    dut->gm_iag_rdr_offset = 0;
    dut->gm_iag_rdr_cold = 0;
    dut->gm_iag_ftq_wr_p0 = 0;
    dut->gm_iag_ftq_wr_idx_p0 = 0;
    dut->gm_iag_alloc_idx = 0;
    dut->gm_iag_rdr_fetch_idx = 0;
    dut->gm_iag_rdr_fetch_offset = 0;
    dut->gm_iag_epoch = 0;
    dut->gm_iag_ftq_rd_idx = 0;
    dut->gm_iag_ftq_fix_wr = 0;
    dut->gm_iag_ftq_fix_idx = 0;
    dut->gm_iag_ftq_fix_exit = 0;
    dut->gm_iag_ftq_fix_next = 0;
    dut->gm_iag_ftq_pre_idx = 0;
    dut->gm_icache_fetch_ready_f0 = 1;
    dut->gm_icache_pf_ready = 1;
    dut->gm_align_ftq_rd_idx = 0;
    dut->gm_align_pd_valid = 0;
    dut->gm_align_pd_straddle_valid = 0;
    dut->gm_ifu_res_valid = 0;
    dut->gm_ifu_cmt_valid = 0;
    dut->gm_cfg_ser_req = 0;
    dut->gm_iag_ser_accept = 0;
  }

  void clock() {
    dut->clk = 0;
    dut->eval();
    context->timeInc(1);
    dut->clk = 1;
    dut->eval();
    context->timeInc(1);
    ++cycle;
  }

  void reset(bool noisy) {
    dut->rst_n = 0;
    drive_idle();
    for (int i = 0; i < 3; ++i) {
      if (noisy) {
        // commit and resolve traffic in reset must be ignored
        dut->gm_ifu_cmt_valid = 3;
        dut->gm_ifu_res_valid = 3;
        dut->gm_align_pd_valid = 1;
      }
      clock();
      dut->eval();
      expect(!dut->gm_ftq_fetch_valid_f0 && !dut->gm_ftq_pf_valid && dut->gm_ftq_trn_valid == 0,
             "quiet in reset", dut->gm_ftq_fetch_valid_f0, 0);
    }
    drive_idle();
    dut->rst_n = 1;
    for (auto& entry : ent) entry = Entry();
    order.clear();
    head = alloc = fcount = foff = 0;
    epoch = 0;
    pending_commit.clear();
    pending_resolves.clear();
    expected_trn.clear();
    prev = Prev();
    pf_issued.clear();
    pf_last_valid = false;
    halted = false;
    waiting = false;
    meet_m = -1;
    enter_register(random_pc(), false);
  }

  void enter_register(uint64_t pc, bool fault) {
    reg_valid = true;
    reg_idx = alloc;
    alloc = wrap(alloc + 1);
    reg_rec = random_record(pc, fault);
    ent[reg_idx] = Entry();
    ent[reg_idx].allocated = true;
    order.push_back(reg_idx);
  }

  int position(int idx) const {
    for (size_t i = 0; i < order.size(); ++i) {
      if (order[i] == idx) return int(i);
    }
    return -1;
  }

  int used() const { return int(order.size()); }
  bool room() const { return FTQ_N - used() >= 2; }

  // expected fetch request
  struct Fetch {
    bool valid = false;
    int idx = 0;
    uint64_t pc = 0;
    bool fault = false;
  };

  Fetch expected_fetch() const {
    Fetch fetch;
    if (fcount >= used()) return fetch;
    int idx = order[fcount];
    const Entry& entry = ent[idx];
    fetch.idx = idx;
    if (entry.fetched) return fetch;
    if (entry.written) {
      fetch.valid = true;
      fetch.pc = rec_pc(entry.rec);
      fetch.fault = rec_fault(entry.rec);
    } else if (reg_valid && reg_idx == idx) {
      fetch.valid = true;
      fetch.pc = rec_pc(reg_rec);
      fetch.fault = rec_fault(reg_rec);
    }
    return fetch;
  }

  // training record of a committed block, from the rules in the specification
  Bits training(int idx) {
    Entry entry = ent[idx];
    for (const Resolve& res : pending_resolves) {
      if (res.idx == idx && res.kind != kResRefetch && entry.written) {
        entry.res_valid[res.slot] = true;
        entry.res_taken[res.slot] = res.taken;
        entry.res_target[res.slot] = res.target & kVaMask;
        ++bypass_hits;
      }
    }
    const Bits& rec = entry.rec;
    int rec_exit = int(rec.get(layout("GM_FR_EXIT_LSB"), 2));
    uint64_t rec_next = rec.get(layout("GM_FR_NEXT_LSB"), kVa);
    uint64_t pc = rec_pc(rec);
    bool taken[2];
    for (int slot = 0; slot < 2; ++slot) {
      taken[slot] = entry.res_valid[slot] ? entry.res_taken[slot] : rec_exit == (slot == 0 ? kExitSlot0 : kExitSlot1);
    }
    int exit = taken[0] ? kExitSlot0 : taken[1] ? kExitSlot1 : kExitFall;
    uint64_t target[2];
    for (int slot = 0; slot < 2; ++slot) {
      uint32_t slot_field = (entry.pdi >> (slot * 8)) & 0xff;
      bool direct = entry.pdi_valid && (slot_field & 0x80) && ((slot_field >> 4) & 7) <= 2;
      if (entry.res_valid[slot] && entry.res_taken[slot]) {
        target[slot] = entry.res_target[slot];
      } else if (direct) {
        target[slot] = entry.pd_target[slot];
      } else {
        target[slot] = rec.get(layout(slot == 0 ? "GM_FR_TGT0_LSB" : "GM_FR_TGT1_LSB"), kVa);
      }
    }
    uint32_t dinfo = uint32_t(rec.get(layout("GM_FR_DINFO_LSB"), 21));
    int end = entry.pdi_valid ? (entry.pdi >> 16) & 15 : (dinfo >> 16) & 15;
    uint64_t fallthrough = (pc + 2 * (end + 1)) & kVaMask;
    uint64_t next;
    if (exit == kExitSlot0 && entry.res_valid[0]) {
      next = target[0];
    } else if (exit == kExitSlot1 && entry.res_valid[1]) {
      next = target[1];
    } else if (exit == rec_exit) {
      next = rec_next;
    } else if (exit == kExitSlot0) {
      next = target[0];
    } else if (exit == kExitSlot1) {
      next = target[1];
    } else {
      next = fallthrough;
    }

    Bits trn(layout("GM_TR_W"));
    trn.set(layout("GM_TR_PC_LSB"), kVa, pc);
    trn.set(layout("GM_TR_PDI_LSB"), 21, entry.pdi_valid ? entry.pdi : 0);
    trn.set(layout("GM_TR_PDIV_BIT"), 1, entry.pdi_valid);
    trn.set(layout("GM_TR_DINFO_LSB"), 21, dinfo);
    trn.copy(layout("GM_TR_DSRC_LSB"), rec, layout("GM_FR_DSRC_LSB"), 3);
    trn.set(layout("GM_TR_PTAKEN_LSB"), 2, entry.pred_taken);
    trn.set(layout("GM_TR_PEXIT_LSB"), 2, entry.pred_exit);
    trn.set(layout("GM_TR_RTAKEN_LSB"), 2, (taken[1] ? 2 : 0) | (taken[0] ? 1 : 0));
    trn.set(layout("GM_TR_RVALID_LSB"), 2, (entry.res_valid[1] ? 2 : 0) | (entry.res_valid[0] ? 1 : 0));
    trn.set(layout("GM_TR_REXIT_LSB"), 2, exit);
    trn.set(layout("GM_TR_TGT0_LSB"), kVa, target[0]);
    trn.set(layout("GM_TR_TGT1_LSB"), kVa, target[1]);
    trn.set(layout("GM_TR_NEXT_LSB"), kVa, next);
    trn.set(layout("GM_TR_MISP_BIT"), 1, exit != entry.pred_exit || next != entry.pred_next);
    // the exit slot's target read from the entry, unless a misfetch repair replaced it, was right
    bool entry_targets = rec.get(layout("GM_FR_DSRC_LSB"), 3) != kDsrcRedirect;
    for (int slot = 0; slot < 2; ++slot) {
      bool read = rec.get(layout("GM_FR_TGTV_LSB") + slot, 1);
      uint64_t seen = rec.get(layout(slot == 0 ? "GM_FR_TGT0_LSB" : "GM_FR_TGT1_LSB"), kVa);
      if (exit == (slot == 0 ? kExitSlot0 : kExitSlot1) && entry_targets && read && seen == target[slot])
        trn.set(layout("GM_TR_TGTOK_BIT"), 1, 1);
    }
    trn.copy(layout("GM_TR_OWNER_LSB"), rec, layout("GM_FR_OWNER_LSB"), 6);
    trn.copy(layout("GM_TR_REACH_LSB"), rec, layout("GM_FR_REACH_LSB"), 2);
    trn.copy(layout("GM_TR_WAYS_LSB"), rec, layout("GM_FR_WAYS_LSB"), 3);
    trn.copy(layout("GM_TR_BTBHIT_LSB"), rec, layout("GM_FR_BTBHIT_LSB"), 2);
    trn.copy(layout("GM_TR_FTDI_LSB"), rec, layout("GM_FR_FTDI_LSB"), 21);
    trn.copy(layout("GM_TR_FTDIV_BIT"), rec, layout("GM_FR_FTDIV_BIT"), 1);
    trn.copy(layout("GM_TR_CBPM_LSB"), rec, layout("GM_FR_CBPM_LSB"), layout("GM_CBP_META_W"));
    trn.copy(layout("GM_TR_BTBM_LSB"), rec, layout("GM_FR_BTBM_LSB"), layout("GM_BTB_META_W"));
    trn.copy(layout("GM_TR_IJPM_LSB"), rec, layout("GM_FR_IJPM_LSB"), layout("GM_IJP_META_W"));
    trn.copy(layout("GM_TR_DIPM_LSB"), rec, layout("GM_FR_DIPM_LSB"), layout("GM_DIP_META_W"));
    trn.copy(layout("GM_TR_LPM_LSB"), rec, layout("GM_FR_LPM_LSB"), layout("GM_LP_META_W"));

    // the predecessor fields are those of the block committed before this one
    trn.set(layout("GM_TR_PREVV_BIT"), 1, prev.valid);
    if (prev.valid) {
      trn.set(layout("GM_TR_PREV_PC_LSB"), kVa, prev.pc);
      trn.set(layout("GM_TR_PREV_EXIT_LSB"), 2, prev.exit);
      trn.set(layout("GM_TR_PREV_HIT_LSB"), 2, prev.hit);
      trn.set(layout("GM_TR_PREV_WAYS_LSB"), 3, prev.ways);
      trn.copy(layout("GM_TR_PREV_BTBM_LSB"), prev.btbm, 0, layout("GM_BTB_META_W"));
      trn.set(layout("GM_TR_PREV_FTDI_LSB"), 21, prev.ftdi);
      trn.set(layout("GM_TR_PREV_FTDIV_BIT"), 1, prev.ftdiv);
    }
    prev.valid = true;
    prev.pc = pc;
    prev.exit = exit;
    prev.hit = int(rec.get(layout("GM_FR_BTBHIT_LSB"), 2));
    prev.ways = int(rec.get(layout("GM_FR_WAYS_LSB"), 3));
    prev.btbm = Bits(layout("GM_BTB_META_W"));
    prev.btbm.copy(0, rec, layout("GM_FR_BTBM_LSB"), layout("GM_BTB_META_W"));
    prev.ftdi = uint32_t(rec.get(layout("GM_FR_FTDI_LSB"), 21));
    prev.ftdiv = rec.get(layout("GM_FR_FTDIV_BIT"), 1);
    return trn;
  }

  // prefetch properties
  void check_prefetch(const Stim& stim) {
    if (!dut->gm_ftq_pf_valid) return;
    uint64_t pc = dut->gm_ftq_pf_pc;
    int found = -1;
    for (int pos = fcount + 1; pos < used(); ++pos) {
      const Entry& entry = ent[order[pos]];
      if (entry.written && rec_pc(entry.rec) == pc && !rec_fault(entry.rec)) found = pos;
    }
    expect(found >= 0, "prefetch names a written entry ahead of fetch", pc, 0);
    int ahead = 0;
    for (auto& issued : pf_issued) {
      if (position(issued.first) >= fcount) ++ahead;
    }
    expect(ahead < kPfLines, "prefetch lines ahead", ahead, kPfLines - 1);
    if (found > 0) {
      int before = order[found - 1];
      bool known = ent[before].written || (reg_valid && reg_idx == before);
      uint64_t before_pc = ent[before].written ? rec_pc(ent[before].rec) : rec_pc(reg_rec);
      expect(!known || (before_pc >> 6) != (pc >> 6), "prefetch repeats the line of the block before",
             pc >> 6, before_pc >> 6);
    }
    if (found >= 0 && stim.pf_ready) {
      pf_issued.push_back({order[found], pc >> 6});
      pf_last_valid = true;
      pf_last_line = pc >> 6;
      ++pf_fires;
    }
  }

  void free_entry(int idx) {
    ent[idx] = Entry();
    for (auto it = pf_issued.begin(); it != pf_issued.end();) {
      it = it->first == idx ? pf_issued.erase(it) : it + 1;
    }
  }

  // one clock cycle: drive, compare, update the model, clock
  void step(Stim stim) {
    // drive
    dut->gm_iag_valid_p0 = reg_valid;
    dut->gm_iag_pc_p0 = reg_valid ? rec_pc(reg_rec) : 0;
    dut->gm_iag_ftq_idx_p0 = reg_idx;
    dut->gm_iag_alloc_idx = alloc;
    dut->gm_iag_epoch = epoch;
    dut->gm_iag_adv_p0 = stim.adv;
    dut->gm_iag_ftq_wr_p0 = stim.adv || (stim.rdr && stim.rdr_kind != kRdrRefetch);
    dut->gm_iag_rdr_valid = stim.rdr;
    // the restart block of a redirect, offered when its entry is the named one or is free
    int rdr_before = stim.rdr ? position(stim.rdr_m) : -1;
    stim.fast = stim.rdr && (stim.fetch_idx == stim.rdr_m || rdr_before + 1 < FTQ_N) &&
                chance(fast_percent);
    stim.fast_pc = random_pc();
    dut->gm_iag_fast_valid = stim.fast;
    dut->gm_iag_fast_pc = stim.fast_pc;
    dut->gm_iag_rdr_kind = stim.rdr_kind;
    dut->gm_iag_rdr_ftq_idx = stim.rdr_m;
    dut->gm_iag_rdr_fetch_idx = stim.fetch_idx;
    dut->gm_iag_rdr_fetch_offset = stim.fetch_offset;
    dut->gm_iag_rdr_slot = rand_int(2);
    dut->gm_iag_rdr_offset = rand_int(16);
    dut->gm_iag_rdr_cold = rand_int(2);
    Bits rewrite;
    if (stim.rdr && stim.rdr_kind != kRdrRefetch) {
      const Bits& old = ent[stim.rdr_m].written ? ent[stim.rdr_m].rec : reg_rec;
      rewrite = random_record(rec_pc(old), rec_fault(old));
      dut->gm_iag_ftq_wr_idx_p0 = stim.rdr_m;
      to_port(dut->gm_iag_ftq_rec_p0, rewrite);
    } else {
      dut->gm_iag_ftq_wr_idx_p0 = reg_idx;
      to_port(dut->gm_iag_ftq_rec_p0, reg_rec);
    }
    dut->gm_icache_fetch_ready_f0 = stim.ready;
    dut->gm_icache_pf_ready = stim.pf_ready;
    // address generation reads the redirected entry in a redirect cycle
    if (stim.rdr) stim.rd_idx = stim.rdr_m;
    dut->gm_iag_ftq_rd_idx = stim.rd_idx;
    dut->gm_align_ftq_rd_idx = stim.al_idx;

    dut->gm_align_pd_valid = stim.pd;
    dut->gm_align_pd_idx = stim.pd_idx;
    dut->gm_align_pd_dinfo = stim.pd_dinfo;
    dut->gm_align_pd_target0 = stim.pd_target[0];
    dut->gm_align_pd_target1 = stim.pd_target[1];
    dut->gm_align_pd_straddle_valid = stim.pd_straddle;
    dut->gm_align_pd_straddle_hw = stim.pd_straddle_hw;

    uint32_t res_valid = 0;
    uint32_t res_idx = 0;
    uint32_t res_slot = 0;
    uint32_t res_kind = 0;
    uint32_t res_taken = 0;
    for (size_t lane = 0; lane < stim.resolves.size() && lane < 2; ++lane) {
      const Resolve& res = stim.resolves[lane];
      res_valid |= 1u << lane;
      res_slot |= uint32_t(res.slot) << lane;
      res_kind |= uint32_t(res.kind) << (lane * 2);
      res_taken |= uint32_t(res.taken) << lane;
      dut->gm_ifu_res_target[lane * 2] = uint32_t(res.target);
      dut->gm_ifu_res_target[lane * 2 + 1] = uint32_t(res.target >> 32);
    }
    int idx_w = 0;
    while ((1 << idx_w) < FTQ_N) ++idx_w;
    res_idx = 0;
    for (size_t lane = 0; lane < stim.resolves.size() && lane < 2; ++lane) {
      res_idx |= uint32_t(stim.resolves[lane].idx) << (lane * idx_w);
    }
    dut->gm_ifu_res_valid = res_valid;
    dut->gm_ifu_res_ftq_idx = res_idx;
    dut->gm_ifu_res_slot = res_slot;
    dut->gm_ifu_res_kind = res_kind;
    dut->gm_ifu_res_taken = res_taken;
    dut->gm_ifu_res_offset = rand_int(256);

    // commit lanes take the oldest blocks not yet presented
    int presented = int(pending_commit.size());
    uint32_t cmt_idx = 0;
    std::vector<int> lanes;
    for (int lane = 0; lane < stim.lanes; ++lane) {
      int idx = order[presented + lane];
      lanes.push_back(idx);
      cmt_idx |= uint32_t(idx) << (lane * idx_w);
    }
    dut->gm_ifu_cmt_valid = stim.lanes == 0 ? 0 : stim.lanes == 1 ? 1 : 3;
    dut->gm_ifu_cmt_ftq_idx = cmt_idx;
    dut->gm_ifu_cmt_count = rand_int(1024);
    int ser_idx = (stim.ser_req && stim.ser_accept) ? order[presented] : rand_int(FTQ_N);
    dut->gm_cfg_ser_req = stim.ser_req;
    dut->gm_iag_ser_accept = stim.ser_accept;
    dut->gm_cfg_ser_ftq_idx = ser_idx;

    dut->eval();

    // compare fetch, room, head and read ports
    Fetch fetch = expected_fetch();
    if (stim.rdr) {
      fetch = Fetch();
      fetch.valid = stim.fast;
      fetch.idx = stim.fetch_idx;
      fetch.pc = stim.fast_pc;
    }
    expect(dut->gm_ftq_fetch_valid_f0 == fetch.valid, "fetch valid", dut->gm_ftq_fetch_valid_f0, fetch.valid);
    if (stim.rdr && stim.fast) {
      expect(dut->gm_ftq_fetch_idx_f0 == uint32_t(stim.fetch_idx), "restart fetch idx", dut->gm_ftq_fetch_idx_f0,
             stim.fetch_idx);
      expect(dut->gm_ftq_fetch_offset_f0 == uint32_t(stim.fetch_offset), "restart fetch offset",
             dut->gm_ftq_fetch_offset_f0, stim.fetch_offset);
      expect(dut->gm_ftq_fetch_pc_f0 == stim.fast_pc, "restart fetch pc", dut->gm_ftq_fetch_pc_f0, stim.fast_pc);
      expect(dut->gm_ftq_fetch_epoch_f0 == uint32_t(epoch), "restart fetch epoch", dut->gm_ftq_fetch_epoch_f0,
             epoch);
      // a refetch fetches its block as recorded, so a fault block is a fault packet again
      const Entry& named = ent[stim.rdr_m];
      if (named.written) {
        bool fault = stim.rdr_kind == kRdrRefetch && rec_fault(named.rec);
        expect(dut->gm_ftq_fetch_fault_f0 == fault, "restart fetch fault", dut->gm_ftq_fetch_fault_f0, fault);
        if (fault) ++refetch_fault_fetches;
      }
    }
    if (trace) {
      std::printf("%llu fetch %d %llx pf %d %llx fcount %d used %d\n", (unsigned long long)cycle,
                  dut->gm_ftq_fetch_valid_f0, (unsigned long long)dut->gm_ftq_fetch_pc_f0, dut->gm_ftq_pf_valid,
                  (unsigned long long)dut->gm_ftq_pf_pc, fcount, used());
    }
    // a request in a redirect cycle is squashed, so only its presence is checked
    if (fetch.valid && dut->gm_ftq_fetch_valid_f0 && !stim.rdr) {
      expect(dut->gm_ftq_fetch_idx_f0 == uint32_t(fetch.idx), "fetch idx", dut->gm_ftq_fetch_idx_f0, fetch.idx);
      expect(dut->gm_ftq_fetch_pc_f0 == fetch.pc, "fetch pc", dut->gm_ftq_fetch_pc_f0, fetch.pc);
      expect(dut->gm_ftq_fetch_offset_f0 == uint32_t(foff), "fetch offset", dut->gm_ftq_fetch_offset_f0, foff);
      expect(dut->gm_ftq_fetch_epoch_f0 == uint32_t(epoch), "fetch epoch", dut->gm_ftq_fetch_epoch_f0, epoch);
      expect(dut->gm_ftq_fetch_fault_f0 == fetch.fault, "fetch fault", dut->gm_ftq_fetch_fault_f0, fetch.fault);
    }
    expect(dut->gm_ftq_room_p0 == room(), "room", dut->gm_ftq_room_p0, room());
    expect(dut->gm_ftq_head_idx == uint32_t(head), "head", dut->gm_ftq_head_idx, head);
    check_read_ports(stim.rd_idx, stim.al_idx);
    check_prefetch(stim);

    // model: fetch handshake
    bool fire = fetch.valid && stim.ready && !stim.rdr;
    if (fire) {
      if (fetch.fault) ++fault_fetches;
      ent[fetch.idx].fetched = true;
      ++fcount;
      foff = 0;
      ++fires;
      while (!pf_issued.empty() && position(pf_issued.front().first) >= 0 &&
             position(pf_issued.front().first) < fcount) {
        pf_issued.pop_front();
      }
    }

    // model: frees of this edge
    std::vector<bool> freed(FTQ_N, false);
    for (int idx : pending_commit) freed[idx] = true;
    bool ser_commit = stim.ser_req && stim.ser_accept;
    if (ser_commit) freed[ser_idx] = true;
    int rdr_pos = stim.rdr ? position(stim.rdr_m) : -1;
    if (stim.rdr && stim.rdr_kind != kRdrRefetch) {
      for (int pos = rdr_pos + 1; pos < used(); ++pos) freed[order[pos]] = true;
    }

    // model: predecode and resolve writes
    if (stim.pd && !freed[stim.pd_idx]) {
      Entry& entry = ent[stim.pd_idx];
      entry.pdi_valid = true;
      entry.pdi = stim.pd_dinfo;
      entry.pd_target[0] = stim.pd_target[0];
      entry.pd_target[1] = stim.pd_target[1];
      if (stim.pd_straddle) {
        entry.straddle_valid = true;
        entry.straddle = stim.pd_straddle_hw;
      }
    }
    for (const Resolve& res : pending_resolves) {
      Entry& entry = ent[res.idx];
      if (res.kind != kResRefetch && entry.written && !freed[res.idx]) {
        entry.res_valid[res.slot] = true;
        entry.res_taken[res.slot] = res.taken;
        entry.res_target[res.slot] = res.target & kVaMask;
      }
    }

    // model: training records of lanes presented this cycle, resolves of this cycle included
    pending_resolves = stim.resolves;
    for (int idx : lanes) {
      expected_trn.push_back(training(idx));
      ent[idx].commit_presented = true;
    }
    if (ser_commit) {
      prev.valid = false;
      ent[ser_idx].commit_presented = true;
    }

    // model: commits presented last cycle and the serializing commit retire now
    int retired = int(pending_commit.size()) + (ser_commit ? 1 : 0);
    for (int i = 0; i < retired; ++i) {
      order.pop_front();
    }
    head = wrap(head + retired);
    fcount -= retired;
    if (rdr_pos >= 0) rdr_pos -= retired;
    pending_commit = lanes;

    // model: record write of the advancing block
    if (stim.adv) {
      Entry& entry = ent[reg_idx];
      entry.written = true;
      entry.rec = reg_rec;
      entry.pred_taken = int(reg_rec.get(layout("GM_FR_TAKEN_LSB"), 2));
      entry.pred_exit = int(reg_rec.get(layout("GM_FR_EXIT_LSB"), 2));
      entry.pred_next = reg_rec.get(layout("GM_FR_NEXT_LSB"), kVa);
      reg_valid = false;
    }

    // model: redirect
    if (stim.rdr) {
      ++redirects;
      if (ser_commit) ++serials;
      if (stim.rdr_kind == kRdrRefetch) ++refetches;
      if (stim.rdr_kind != kRdrRefetch && used() == rdr_pos + 1 && used() == FTQ_N) ++full_redirects;
      for (auto& entry : ent) entry.fetched = false;
      pf_issued.clear();
      pf_last_valid = false;
      if (stim.rdr_kind == kRdrRefetch) {
        fcount = position(stim.fetch_idx);
      } else {
        while (used() > rdr_pos + 1) order.pop_back();
        if (!ser_commit) {
          Entry& entry = ent[stim.rdr_m];
          if (!entry.written) {
            entry.pred_taken = int(rewrite.get(layout("GM_FR_TAKEN_LSB"), 2));
            entry.pred_exit = int(rewrite.get(layout("GM_FR_EXIT_LSB"), 2));
            entry.pred_next = rewrite.get(layout("GM_FR_NEXT_LSB"), kVa);
          } else if (rewrite.get(layout("GM_FR_DSRC_LSB"), 3) == kDsrcRedirect) {
            // a slot that a misfetch's loop metadata overrides records the override's direction
            for (int s = 0; s < 2; s++) {
              int ovr = layout("GM_FR_LPM_LSB") + s * layout("GM_LP_MS_W") + layout("GM_LP_MS_OVR_BIT");
              if (!rewrite.get(ovr, 1)) continue;
              int taken = int(rewrite.get(layout("GM_FR_TAKEN_LSB") + s, 1));
              entry.pred_taken = (entry.pred_taken & ~(1 << s)) | (taken << s);
            }
          }
          entry.written = true;
          entry.rec = rewrite;
        }
        fcount = ser_commit ? 0 : rdr_pos + (stim.fetch_idx == stim.rdr_m ? 0 : 1);
        alloc = wrap(stim.rdr_m + 1);
        reg_valid = false;
        halted = false;
        waiting = true;
      }
      foff = stim.fetch_offset;
      epoch = (epoch + 1) & 15;
      if (stim.fast && stim.ready) {
        ent[stim.fetch_idx].fetched = true;
        ++fcount;
        foff = 0;
        ++fires;
      }
    }
    for (int idx = 0; idx < FTQ_N; ++idx) {
      if (freed[idx]) free_entry(idx);
    }

    // model: the next block enters the final-selection register
    if (stim.adv) {
      bool fault = chance(fault_percent);
      enter_register(random_pc(), fault);
      halted = fault;
    } else if (waiting && used() < FTQ_N) {
      waiting = false;
      bool fault = chance(fault_percent);
      enter_register(random_pc(), fault);
      halted = fault;
    }

    clock();
    dut->eval();

    // training output
    for (int lane = 0; lane < 2; ++lane) {
      if (!((dut->gm_ftq_trn_valid >> lane) & 1)) continue;
      ++trn_seen;
      if (expected_trn.empty()) {
        expect(false, "unexpected training record", lane, 0);
        continue;
      }
      Bits seen = lane_record(lane);
      Bits want = expected_trn.front();
      expected_trn.pop_front();
      if (!(seen == want)) report_training(seen, want);
      expect(seen == want, "training record", lane, 0);
    }
    expect(expected_trn.size() <= 4, "training latency", expected_trn.size(), 4);
  }

  Bits lane_record(int lane) {
    int width = layout("GM_TR_W");
    Bits all = from_port(dut->gm_ftq_trn_rec, 2 * width);
    Bits one(width);
    one.copy(0, all, lane * width, width);
    return one;
  }

  void report_training(const Bits& seen, const Bits& want) {
    if (errors > 12) return;
    const char* names[] = {"GM_TR_PC_LSB",   "GM_TR_PDI_LSB",  "GM_TR_PDIV_BIT", "GM_TR_DINFO_LSB",
                           "GM_TR_PTAKEN_LSB", "GM_TR_PEXIT_LSB", "GM_TR_RTAKEN_LSB", "GM_TR_RVALID_LSB",
                           "GM_TR_REXIT_LSB", "GM_TR_TGT0_LSB", "GM_TR_TGT1_LSB", "GM_TR_NEXT_LSB",
                           "GM_TR_MISP_BIT", "GM_TR_PREVV_BIT", "GM_TR_PREV_PC_LSB", "GM_TR_PREV_EXIT_LSB",
                           "GM_TR_LPM_LSB"};
    for (const char* name : names) {
      int lsb = layout(name);
      int width = std::string(name).find("_BIT") != std::string::npos ? 1 : 8;
      if (std::string(name).find("PC") != std::string::npos || std::string(name).find("TGT") != std::string::npos ||
          std::string(name).find("NEXT") != std::string::npos) {
        width = kVa;
      }
      if (seen.get(lsb, width) != want.get(lsb, width)) {
        std::printf("    %s: seen 0x%llx expected 0x%llx\n", name, (unsigned long long)seen.get(lsb, width),
                    (unsigned long long)want.get(lsb, width));
      }
    }
  }

  void check_read_ports(int rd_idx, int al_idx) {
    const Entry& rd = ent[rd_idx];
    if (rd.written) {
      Bits seen = from_port(dut->gm_ftq_rd_rec, layout("GM_FR_W"));
      expect(seen == rd.rec, "read port record", rd_idx, 0);
    }
    // the repair inputs are the predecoded ones once written, else the record's
    if (rd.pdi_valid) {
      expect(dut->gm_ftq_rd_fix_dinfo == rd.pdi, "read port repair dinfo", dut->gm_ftq_rd_fix_dinfo, rd.pdi);
      expect(dut->gm_ftq_rd_fix_target0 == rd.pd_target[0], "read port repair target 0",
             dut->gm_ftq_rd_fix_target0, rd.pd_target[0]);
      expect(dut->gm_ftq_rd_fix_target1 == rd.pd_target[1], "read port repair target 1",
             dut->gm_ftq_rd_fix_target1, rd.pd_target[1]);
      expect(dut->gm_ftq_rd_fix_dir_valid == 3, "read port repair target valid", dut->gm_ftq_rd_fix_dir_valid, 3);
    } else if (rd.written) {
      uint64_t dinfo = rd.rec.get(layout("GM_FR_DINFO_LSB"), 21);
      uint64_t target0 = rd.rec.get(layout("GM_FR_TGT0_LSB"), kVa);
      uint64_t target1 = rd.rec.get(layout("GM_FR_TGT1_LSB"), kVa);
      uint64_t dir_valid = rd.rec.get(layout("GM_FR_TGTV_LSB"), 2);
      expect(dut->gm_ftq_rd_fix_dinfo == dinfo, "read port repair dinfo", dut->gm_ftq_rd_fix_dinfo, dinfo);
      expect(dut->gm_ftq_rd_fix_target0 == target0, "read port repair target 0", dut->gm_ftq_rd_fix_target0,
             target0);
      expect(dut->gm_ftq_rd_fix_target1 == target1, "read port repair target 1", dut->gm_ftq_rd_fix_target1,
             target1);
      expect(dut->gm_ftq_rd_fix_dir_valid == dir_valid, "read port repair target valid",
             dut->gm_ftq_rd_fix_dir_valid, dir_valid);
    }
    uint32_t res_valid = (rd.res_valid[1] ? 2 : 0) | (rd.res_valid[0] ? 1 : 0);
    expect(dut->gm_ftq_rd_res_valid == res_valid, "read port resolved valid", dut->gm_ftq_rd_res_valid, res_valid);
    for (int slot = 0; slot < 2; ++slot) {
      if (rd.res_valid[slot]) {
        expect(((dut->gm_ftq_rd_res_taken >> slot) & 1) == rd.res_taken[slot], "read port resolved taken",
               dut->gm_ftq_rd_res_taken, rd.res_taken[slot]);
      }
    }
    const Entry& al = ent[al_idx];
    if (al.written) {
      Bits seen = from_port(dut->gm_ftq_al_rec, layout("GM_FR_W"));
      expect(seen == al.rec, "align port record", al_idx, 0);
    }
    expect(dut->gm_ftq_al_straddle_valid == al.straddle_valid, "align port straddle valid",
           dut->gm_ftq_al_straddle_valid, al.straddle_valid);
    if (al.straddle_valid) {
      expect(dut->gm_ftq_al_straddle_hw == al.straddle, "align port straddle", dut->gm_ftq_al_straddle_hw,
             al.straddle);
    }
  }

  // random traffic
  int fault_percent = 0;
  int fast_percent = 0;
  int ready_percent = 80;
  int adv_percent = 85;
  int redirect_percent = 3;
  int commit_percent = 60;
  int resolve_percent = 40;

  Stim random_stim() {
    Stim stim;
    stim.ready = chance(ready_percent);
    stim.pf_ready = chance(70);
    stim.rd_idx = rand_int(FTQ_N);
    stim.al_idx = rand_int(FTQ_N);
    stim.adv = reg_valid && !halted && room() && chance(adv_percent);

    int presented = int(pending_commit.size());
    // blocks before the fetch point that the back end may commit
    int committable = std::max(0, fcount - presented);

    // the mispredict presented with the commit of its block is applied one cycle later, and
    // nothing younger than it is committed meanwhile
    if (meet_m >= 0) {
      stim.rdr = true;
      stim.rdr_kind = kRdrMispred;
      stim.rdr_m = meet_m;
      stim.fetch_idx = wrap(meet_m + 1);
      stim.fetch_offset = 0;
      stim.adv = false;
      meet_m = -1;
      ++meetings;
      return stim;
    }

    // serializing commit of the oldest fetched block
    if (committable > 0 && chance(1)) {
      int idx = order[presented];
      if (ent[idx].written || (reg_valid && reg_idx == idx)) {
        stim.ser_req = true;
        stim.ser_accept = true;
        stim.rdr = true;
        stim.rdr_kind = kRdrSerial;
        stim.rdr_m = idx;
        stim.fetch_idx = wrap(idx + 1);
        stim.fetch_offset = 0;
        stim.adv = false;
        return stim;
      }
    }

    if (chance(redirect_percent) && committable > 0) {
      int pos = presented + rand_int(committable);
      // with commit stalled, aim at the newest fetched block to run the queue out of entries
      if (commit_percent == 0 && chance(50)) pos = fcount - 1;
      int m = order[pos];
      stim.rdr = true;
      stim.rdr_m = m;
      stim.adv = false;
      int roll = rand_int(10);
      if (roll < 3) {
        stim.rdr_kind = kRdrRefetch;
        stim.fetch_idx = m;
        stim.fetch_offset = rand_int(16);
      } else {
        stim.rdr_kind = roll < 7 ? kRdrMispred : kRdrMisfetch;
        if (chance(30)) {
          stim.fetch_idx = m;
          stim.fetch_offset = 1 + rand_int(15);
        } else {
          stim.fetch_idx = wrap(m + 1);
          stim.fetch_offset = 0;
        }
      }
      // a serializing request that loses to this older redirect
      if (chance(20)) {
        stim.ser_req = true;
        stim.ser_accept = false;
      }
    }

    if (committable > 0 && chance(commit_percent)) {
      stim.lanes = 1;
      int idx0 = order[presented];
      bool ok0 = ent[idx0].written && !(stim.rdr && position(stim.rdr_m) <= presented);
      if (!ok0) {
        stim.lanes = 0;
      } else if (committable > 1 && chance(50)) {
        int idx1 = order[presented + 1];
        if (ent[idx1].written && !(stim.rdr && position(stim.rdr_m) <= presented + 1)) stim.lanes = 2;
      }
    }

    // resolves for written blocks that are fetched and not yet committed
    int first = presented + stim.lanes;
    for (int lane = 0; lane < 2 && chance(resolve_percent); ++lane) {
      if (fcount <= first) break;
      int pos = first + rand_int(fcount - first);
      int idx = order[pos];
      if (!ent[idx].written) continue;
      Resolve res;
      res.idx = idx;
      res.slot = rand_int(2);
      res.kind = rand_int(10) < 6 ? kResResolved : rand_int(2) ? kResMispredict : kResRefetch;
      res.taken = rand_int(2);
      res.target = rand64() & ~1ull;
      if (!stim.resolves.empty() && stim.resolves[0].idx == idx && stim.resolves[0].slot == res.slot) continue;
      stim.resolves.push_back(res);
    }
    // a resolve in the same cycle as the commit of its block, sometimes a mispredict that ends
    // the youngest committed block
    if (stim.lanes > 0 && chance(10) && stim.resolves.size() < 2) {
      bool meet = chance(40);
      Resolve res;
      res.idx = order[presented + (meet ? stim.lanes - 1 : 0)];
      res.slot = rand_int(2);
      res.kind = meet ? kResMispredict : kResResolved;
      res.taken = meet ? (res.slot == 0 || chance(50)) : rand_int(2);
      res.target = rand64() & ~1ull;
      stim.resolves.clear();
      stim.resolves.push_back(res);
      if (meet) meet_m = res.idx;
    }

    // predecode write for an allocated block that is not committed
    if (chance(40) && used() > first) {
      int pos = first + rand_int(std::min(used(), fcount + 1) - first);
      if (pos < used()) {
        stim.pd = true;
        stim.pd_idx = order[pos];
        stim.pd_dinfo = uint32_t(rand64()) & 0x1fffff;
        stim.pd_target[0] = rand64() & kVaMask & ~1ull;
        stim.pd_target[1] = rand64() & kVaMask & ~1ull;
        stim.pd_straddle = chance(20);
        stim.pd_straddle_hw = uint16_t(rand64());
      }
    }
    return stim;
  }

  void drain(int cycles) {
    for (int i = 0; i < cycles; ++i) {
      Stim stim;
      stim.adv = false;
      stim.ready = false;
      stim.pf_ready = false;
      step(stim);
    }
    expect(expected_trn.empty(), "training records outstanding", expected_trn.size(), 0);
  }
};

using TestFn = bool (*)(Bench&);

// Fill to the reserve, fetch everything once, commit everything.
bool test_fill_drain(Bench& bench) {
  int most = 0;
  for (int i = 0; i < 3 * FTQ_N; ++i) {
    Stim stim;
    stim.adv = bench.reg_valid && bench.room();
    stim.ready = true;
    bench.step(stim);
    most = std::max(most, bench.used());
  }
  bench.expect(most == FTQ_N - 1, "entries in use with one kept in reserve", most, FTQ_N - 1);
  bench.expect(!bench.dut->gm_ftq_room_p0, "no room when full", bench.dut->gm_ftq_room_p0, 0);
  bench.expect(bench.fires == FTQ_N - 1, "every block fetched once", bench.fires, FTQ_N - 1);
  while (bench.fcount > int(bench.pending_commit.size())) {
    Stim stim;
    stim.lanes = std::min(2, bench.fcount - int(bench.pending_commit.size()));
    if (!bench.ent[bench.order[bench.pending_commit.size() + stim.lanes - 1]].written) stim.lanes--;
    if (stim.lanes == 0) break;
    bench.step(stim);
  }
  bench.drain(4);
  bench.expect(bench.trn_seen == FTQ_N - 2, "training records", bench.trn_seen, FTQ_N - 2);
  return bench.errors == 0;
}

// Four distinct lines are prefetched ahead of a stalled fetch and no more.
bool test_prefetch_lines(Bench& bench) {
  for (int i = 0; i < 6; ++i) {
    Stim stim;
    stim.adv = bench.room();
    stim.ready = false;
    stim.pf_ready = false;
    bench.reg_rec.set(layout("GM_FR_PC_LSB"), kVa, 0x10000 + 0x40 * i + 4);
    bench.step(stim);
  }
  std::vector<uint64_t> lines;
  for (int i = 0; i < 10; ++i) {
    Stim stim;
    stim.ready = false;
    stim.pf_ready = true;
    if (bench.dut->gm_ftq_pf_valid) lines.push_back(bench.dut->gm_ftq_pf_pc >> 6);
    bench.step(stim);
  }
  bench.expect(lines.size() == kPfLines, "lines prefetched while fetch waits", lines.size(), kPfLines);
  for (size_t i = 0; i < lines.size(); ++i) {
    bench.expect(lines[i] == (0x10000 >> 6) + 1 + i, "prefetch order", lines[i], (0x10000 >> 6) + 1 + i);
  }

  // fetching the first prefetched block frees one line of budget
  for (int i = 0; i < 2; ++i) {
    Stim stim;
    stim.ready = true;
    stim.pf_ready = false;
    bench.step(stim);
  }
  bench.expect(bench.dut->gm_ftq_pf_valid && (bench.dut->gm_ftq_pf_pc >> 6) == (0x10000 >> 6) + 5,
               "next line after fetch passes", bench.dut->gm_ftq_pf_pc >> 6, (0x10000 >> 6) + 5);

  // blocks in one line are requested once
  Stim redirect;
  redirect.rdr = true;
  redirect.rdr_kind = kRdrMispred;
  redirect.rdr_m = bench.order[0];
  redirect.fetch_idx = wrap(redirect.rdr_m + 1);
  redirect.ready = false;
  bench.step(redirect);
  for (int i = 0; i < 6; ++i) {
    Stim stim;
    stim.adv = bench.room();
    stim.ready = false;
    stim.pf_ready = false;
    bench.reg_rec.set(layout("GM_FR_PC_LSB"), kVa, 0x20000 + 0x40 * (i / 3) + 0x8 * i);
    bench.step(stim);
  }
  lines.clear();
  for (int i = 0; i < 8; ++i) {
    Stim stim;
    stim.ready = false;
    if (bench.dut->gm_ftq_pf_valid) lines.push_back(bench.dut->gm_ftq_pf_pc >> 6);
    bench.step(stim);
  }
  bench.expect(lines.size() == 1, "one request for the second line", lines.size(), 1);
  return bench.errors == 0;
}

// Newest-block redirects with commit stalled: the corrected block takes the reserve,
// and a second redirect of it waits for a commit instead of reusing a live entry.
bool test_newest_redirect_full(Bench& bench) {
  for (int i = 0; i < 3 * FTQ_N; ++i) {
    Stim stim;
    stim.adv = bench.reg_valid && bench.room();
    bench.step(stim);
  }
  bench.expect(bench.used() == FTQ_N - 1, "full to the reserve", bench.used(), FTQ_N - 1);
  int newest = bench.order[FTQ_N - 2];
  Stim mispredict;
  mispredict.rdr = true;
  mispredict.rdr_kind = kRdrMispred;
  mispredict.rdr_m = newest;
  mispredict.fetch_idx = wrap(newest + 1);
  bench.step(mispredict);
  bench.expect(bench.used() == FTQ_N, "corrected block in the reserve", bench.used(), FTQ_N);
  bench.step(Stim());
  int corrected = wrap(newest + 1);
  bench.expect(bench.ent[corrected].fetched, "corrected block fetched from the register", corrected, 1);

  Stim misfetch;
  misfetch.rdr = true;
  misfetch.rdr_kind = kRdrMisfetch;
  misfetch.rdr_m = corrected;
  misfetch.fetch_idx = wrap(corrected + 1);
  bench.step(misfetch);
  for (int i = 0; i < 5; ++i) bench.step(Stim());
  bench.expect(!bench.dut->gm_ftq_fetch_valid_f0, "nothing to fetch while no entry is free",
               bench.dut->gm_ftq_fetch_valid_f0, 0);
  int fires = bench.fires;
  Stim commit;
  commit.lanes = 1;
  bench.step(commit);
  for (int i = 0; i < 4; ++i) bench.step(Stim());
  bench.expect(bench.fires == fires + 1, "successor fetched once after the commit", bench.fires, fires + 1);
  bench.drain(4);
  return bench.errors == 0;
}

// A refetch of a block that starts with the second half of a straddling instruction
// finds the first half in its own entry after the earlier block retired.
bool test_straddle_refetch(Bench& bench) {
  for (int i = 0; i < 6; ++i) {
    Stim stim;
    stim.adv = true;
    bench.step(stim);
  }
  int earlier = bench.order[0];
  int later = bench.order[1];
  Stim pd;
  pd.pd = true;
  pd.pd_idx = later;
  pd.pd_straddle = true;
  pd.pd_straddle_hw = 0x1234;
  pd.pd_dinfo = 1u << 20;
  bench.step(pd);
  Stim commit;
  commit.lanes = 1;
  bench.step(commit);
  bench.step(Stim());
  bench.expect(bench.ent[earlier].allocated == false, "earlier block retired", earlier, 0);
  Stim refetch;
  refetch.rdr = true;
  refetch.rdr_kind = kRdrRefetch;
  refetch.rdr_m = later;
  refetch.fetch_idx = later;
  refetch.fetch_offset = 0;
  refetch.al_idx = later;
  bench.step(refetch);
  Stim look;
  look.al_idx = later;
  look.ready = false;
  bench.step(look);
  bench.expect(bench.dut->gm_ftq_al_straddle_valid && bench.dut->gm_ftq_al_straddle_hw == 0x1234,
               "first half kept", bench.dut->gm_ftq_al_straddle_hw, 0x1234);
  bench.expect(bench.dut->gm_ftq_fetch_valid_f0 && bench.dut->gm_ftq_fetch_idx_f0 == uint32_t(later),
               "refetch restarts at the later block", bench.dut->gm_ftq_fetch_idx_f0, later);
  bench.drain(4);
  return bench.errors == 0;
}

// The corrected block is fetched from the final-selection register once, however long it stays.
bool test_register_fetch_once(Bench& bench) {
  for (int i = 0; i < 4; ++i) {
    Stim stim;
    stim.adv = true;
    bench.step(stim);
  }
  Stim redirect;
  redirect.rdr = true;
  redirect.rdr_kind = kRdrMispred;
  redirect.rdr_m = bench.order[1];
  redirect.fetch_idx = wrap(redirect.rdr_m + 1);
  bench.step(redirect);
  int fires = bench.fires;
  for (int i = 0; i < 6; ++i) bench.step(Stim());
  bench.expect(bench.fires == fires + 1, "one fetch while held", bench.fires, fires + 1);
  Stim advance;
  advance.adv = true;
  bench.step(advance);
  bench.step(Stim());
  bench.step(Stim());
  bench.expect(bench.fires == fires + 2, "then the next block once", bench.fires, fires + 2);
  return bench.errors == 0;
}

// A fault block is fetched from the register as a fault packet and retired by a serializing commit.
bool test_fault_block(Bench& bench) {
  Stim stim;
  stim.adv = true;
  bench.step(stim);
  bench.reg_rec.set(layout("GM_FR_FAULT_BIT"), 1, 1);
  bench.halted = true;
  bench.dut->eval();
  Stim look;
  look.ready = false;
  bench.step(look);
  bench.expect(bench.dut->gm_ftq_fetch_valid_f0 && bench.dut->gm_ftq_fetch_fault_f0, "fault packet",
               bench.dut->gm_ftq_fetch_fault_f0, 1);
  bench.step(Stim());
  Stim commit;
  commit.lanes = 1;
  bench.step(commit);
  Stim serial;
  serial.ser_req = true;
  serial.ser_accept = true;
  serial.rdr = true;
  serial.rdr_kind = kRdrSerial;
  serial.rdr_m = bench.order[bench.pending_commit.size()];
  serial.fetch_idx = wrap(serial.rdr_m + 1);
  bench.step(serial);
  bench.expect(bench.used() == 1, "only the restart block remains", bench.used(), 1);
  bench.drain(4);
  return bench.errors == 0;
}

// A refetch of a written fault block fetches it again as a fault packet.
bool test_refetch_fault_block(Bench& bench) {
  bench.fast_percent = 100;
  for (int i = 0; i < 3; ++i) {
    Stim stim;
    stim.adv = true;
    bench.reg_rec.set(layout("GM_FR_FAULT_BIT"), 1, i == 1);
    bench.step(stim);
  }
  for (int i = 0; i < 3; ++i) bench.step(Stim());
  int fault_idx = bench.order[1];
  bench.expect(bench.ent[fault_idx].fetched, "fault block fetched", fault_idx, 1);
  Stim refetch;
  refetch.rdr = true;
  refetch.rdr_kind = kRdrRefetch;
  refetch.rdr_m = fault_idx;
  refetch.fetch_idx = fault_idx;
  bench.step(refetch);
  bench.expect(bench.refetch_fault_fetches == 1, "refetch fetched as a fault packet", bench.refetch_fault_fetches,
               1);
  bench.drain(4);
  return bench.errors == 0;
}

// A written fault block is never prefetched.
bool test_fault_not_prefetched(Bench& bench) {
  for (int i = 0; i < 5; ++i) {
    Stim stim;
    stim.adv = bench.room();
    stim.ready = i == 0;
    stim.pf_ready = false;
    bench.reg_rec.set(layout("GM_FR_PC_LSB"), kVa, 0x30000 + 0x40 * i);
    bench.reg_rec.set(layout("GM_FR_FAULT_BIT"), 1, i == 2);
    bench.step(stim);
  }
  std::vector<uint64_t> lines;
  for (int i = 0; i < 6; ++i) {
    Stim stim;
    stim.ready = false;
    if (bench.dut->gm_ftq_pf_valid) lines.push_back(bench.dut->gm_ftq_pf_pc >> 6);
    bench.step(stim);
  }
  bench.expect(lines.size() == 2, "requests around the fault block", lines.size(), 2);
  for (uint64_t line : lines) {
    bench.expect(line != (0x30000 + 0x80) >> 6, "fault block line", line, 0);
  }
  return bench.errors == 0;
}

// The back end commits a block in the cycle it reports the mispredict that ends it, on one lane
// or two. The corrected block takes the next entry, which is the head once the commit is applied.
bool test_mispredict_meets_commit(Bench& bench) {
  int meetings = 0;
  int second_lane = 0;
  int wrapped = 0;
  for (int round = 0; round < 3 * FTQ_N; ++round) {
    for (int i = 0; i < 3; ++i) {
      Stim stim;
      stim.adv = bench.reg_valid && bench.room();
      bench.step(stim);
    }
    for (int i = 0; i < 2; ++i) bench.step(Stim());
    int committable = bench.fcount;
    int lanes = std::min(committable, 1 + round % 2);
    while (lanes > 0 && !bench.ent[bench.order[lanes - 1]].written) --lanes;
    if (lanes == 0) continue;

    int m = bench.order[lanes - 1];
    Stim commit;
    commit.lanes = lanes;
    Resolve res;
    res.idx = m;
    res.slot = 1;
    res.kind = kResMispredict;
    res.taken = bench.chance(50);
    res.target = bench.rand64() & ~1ull;
    commit.resolves.push_back(res);
    bench.step(commit);

    int fires = bench.fires;
    Stim redirect;
    redirect.rdr = true;
    redirect.rdr_kind = kRdrMispred;
    redirect.rdr_m = m;
    redirect.fetch_idx = wrap(m + 1);
    bench.step(redirect);
    for (int i = 0; i < 3; ++i) bench.step(Stim());
    bench.expect(bench.head == wrap(m + 1), "head after the commit", bench.head, wrap(m + 1));
    bench.expect(bench.fires == fires + 1, "corrected block fetched once", bench.fires, fires + 1);
    ++meetings;
    second_lane += lanes == 2;
    wrapped += m == FTQ_N - 1;
  }
  // the queue keeps fetching and committing after the meetings
  for (int i = 0; i < 4 * FTQ_N; ++i) {
    Stim stim;
    stim.adv = bench.reg_valid && bench.room();
    int committable = bench.fcount - int(bench.pending_commit.size());
    if (committable > 0 && bench.ent[bench.order[bench.pending_commit.size()]].written) stim.lanes = 1;
    bench.step(stim);
  }
  bench.drain(4);
  bench.expect(bench.fires >= 2 * meetings, "fetch progress", bench.fires, 2 * meetings);
  bench.expect(second_lane > 0 && wrapped > 0, "meetings on lane 1 and at the last index", second_lane, wrapped);
  std::printf("  %s: %d meetings, %d on lane 1, %d at entry %d\n", bench.test.c_str(), meetings, second_lane,
              wrapped, FTQ_N - 1);
  return bench.errors == 0;
}

bool run_random(Bench& bench, int cycles, bool with_resets) {
  bench.fault_percent = 2;
  bench.fast_percent = 50;
  for (int i = 0; i < cycles; ++i) {
    if (with_resets && bench.chance(1) && bench.rand_int(20) == 0) {
      bench.reset(true);
      continue;
    }
    if (i % 2000 == 1000) {
      bench.commit_percent = 0;
    } else if (i % 2000 == 1400) {
      bench.commit_percent = 60;
    }
    bench.step(bench.random_stim());
  }
  bench.commit_percent = 60;
  bench.drain(4);
  bench.expect(bench.fires > cycles / 4, "fetch progress", bench.fires, cycles / 4);
  bench.expect(bench.trn_seen > cycles / 10, "commit progress", bench.trn_seen, cycles / 10);
  bench.expect(bench.pf_fires > 0, "prefetches issued", bench.pf_fires, 1);
  bench.expect(bench.bypass_hits > 0, "resolve and commit in one cycle", bench.bypass_hits, 1);
  bench.expect(bench.serials > 0 && bench.refetches > 0 && bench.fault_fetches > 0, "redirect kinds",
               bench.serials, 1);
  bench.expect(bench.meetings > 0, "mispredicts applied with the commit of their block", bench.meetings, 1);
  std::printf("  %s: %d fetches, %d prefetches, %d training records, %d redirects (%d serializing, %d refetch, "
              "%d newest with no free entry, %d with the commit of their entry), %d fault packets\n",
              bench.test.c_str(), bench.fires, bench.pf_fires, bench.trn_seen, bench.redirects, bench.serials,
              bench.refetches, bench.full_redirects, bench.meetings, bench.fault_fetches);
  return bench.errors == 0;
}

bool test_random(Bench& bench) { return run_random(bench, 30000, false); }
bool test_random_resets(Bench& bench) { return run_random(bench, 30000, true); }

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  if (!layout.load(GM_INCLUDE_DIR)) {
    std::printf("ftq%d: 0 passed, 1 failed\n", FTQ_N);
    return 1;
  }
  struct Case {
    const char* name;
    TestFn fn;
    uint64_t seed;
  };
  const Case cases[] = {
      {"fill_drain", test_fill_drain, 1},
      {"prefetch_lines", test_prefetch_lines, 2},
      {"newest_redirect_full", test_newest_redirect_full, 3},
      {"straddle_refetch", test_straddle_refetch, 4},
      {"register_fetch_once", test_register_fetch_once, 5},
      {"fault_block", test_fault_block, 6},
      {"fault_not_prefetched", test_fault_not_prefetched, 7},
      {"refetch_fault_block", test_refetch_fault_block, 8},
      {"mispredict_meets_commit", test_mispredict_meets_commit, 9},
      {"random_1", test_random, 11},
      {"random_2", test_random, 12},
      {"random_resets", test_random_resets, 13},
  };
  int passed = 0;
  int failed = 0;
  for (const Case& item : cases) {
    Bench bench(item.seed);
    bench.test = item.name;
    bench.reset(false);
    bool ok = item.fn(bench) && bench.errors == 0;
    bench.dut->final();
    if (bench.context->gotError()) {
      std::printf("  %s: assertion failed\n", item.name);
      ok = false;
    }
    ok ? ++passed : ++failed;
    std::printf("ftq%d %s: %s (%d checks, %d errors)\n", FTQ_N, item.name, ok ? "pass" : "FAIL", bench.checks,
                bench.errors);
  }
  std::printf("ftq%d: %d passed, %d failed\n", FTQ_N, passed, failed);
  return failed == 0 ? 0 : 1;
}
