#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vgm_icache.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace {

constexpr int kExcNone = 0;
constexpr int kExcAccess = 1;
constexpr int kExcPage = 2;
constexpr int kModeBare = 0;
constexpr int kModeSv39 = 1;
constexpr int kModeSv48 = 2;
constexpr int kPrivU = 0;
constexpr int kPrivS = 1;
constexpr int kPrivM = 3;
constexpr int kEnIc = 6;
constexpr int kFtqEntries = 32;
constexpr uint64_t kVaMask = (1ull << 56) - 1;

struct Knobs {
  std::string name;
  uint64_t cycles = 20000;
  double p_redirect = 0.004;
  double p_fence = 0.3;      // of redirects
  double p_toggle = 0.0;     // cache enable flip, of redirects
  double p_mode = 0.0;       // mode or privilege change, of redirects
  double p_taken = 0.3;
  double p_fetch_gap = 0.05;
  double p_align_stall = 0.1;
  double p_ar_stall = 0.2;
  double p_err = 0.0;
  double p_fault_block = 0.0;
  double p_reset = 0.0;
  double p_prefetch = 0.3;
  int lat_min = 4;
  int lat_max = 40;
  int pages = 64;
  bool narrow_sets = true;   // few sets, many tags per set
  bool fault_pages = false;
  bool tlb_misses = true;
  bool warm_loop = false;
  double min_rate = 0.0;     // blocks per cycle required in the second half
  int max_pf_wait = 0;       // longest prefetch wait allowed in the second half, 0 unchecked
  bool pf_off = false;       // prefetch enable clear: no burst for a line no fetch needs
  int min_fence_on_miss = 0; // fence.i events that must meet a fill of the line being fetched
};

uint8_t mem_byte(uint64_t line, uint32_t version, int byte) {
  uint64_t x = line * 0x9e3779b97f4a7c15ull ^ (uint64_t(version) << 40) ^ uint64_t(byte) * 0xbf58476d1ce4e5b9ull;
  x ^= x >> 31;
  x *= 0x94d049bb133111ebull;
  x ^= x >> 29;
  return uint8_t(x);
}

struct Expected {
  uint64_t pc;
  int idx;
  int off;
  int epoch;
  int exc;
  uint64_t pline;  // physical line number (PA >> 6)
  bool enabled;
  uint64_t accepted;
};

struct Burst {
  int id;
  uint64_t pline;
  int crit;
  bool fill;
  uint64_t ready_at;
  int sent;
  bool err[2];
  uint8_t data[2][32];
  uint64_t fence_gen;
};

class Bench {
 public:
  Bench(const Knobs& knobs, uint32_t seed) : k_(knobs), rng_(seed) {
    dut_ = std::make_unique<Vgm_icache>();
  }

  bool run();

 private:
  double uni() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_); }
  int irange(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }

  void fail(const char* fmt, const char* detail = "") {
    if (errors_ < 10) {
      std::printf("  [%s] cycle %llu: %s %s\n", k_.name.c_str(), (unsigned long long)cycle_, fmt, detail);
    }
    errors_++;
  }

  // translation stand-in
  bool translate() const { return mode_ != kModeBare && priv_ != kPrivM; }
  bool canonical(uint64_t va) const {
    int top = (mode_ == kModeSv48) ? 47 : 38;
    uint64_t upper = va >> top;
    uint64_t ones = (1ull << (56 - top)) - 1;
    return upper == 0 || upper == ones;
  }
  uint64_t ppn_of(uint64_t vpn) const { return 0x200 + ((vpn * 7 + 3) % 24); }
  bool fault_page(uint64_t vpn) const { return k_.fault_pages && (vpn % 29) == 5; }
  struct TlbAnswer {
    bool hit;
    bool miss;
    uint64_t ppn;
    int exc;
  };
  TlbAnswer tlb(uint64_t va, bool walk) {
    TlbAnswer a{false, false, 0, kExcNone};
    if (!translate()) {
      a.hit = true;
      a.ppn = (va & kVaMask) >> 12;
      return a;
    }
    if (!canonical(va)) {
      a.exc = kExcPage;
      return a;
    }
    uint64_t vpn = (va >> 12) & ((1ull << 36) - 1);
    auto it = tlb_ready_.find(vpn);
    if (k_.tlb_misses && (it == tlb_ready_.end() || it->second > cycle_)) {
      if (walk && it == tlb_ready_.end()) tlb_ready_[vpn] = cycle_ + irange(2, 25);
      a.miss = true;
      return a;
    }
    if (fault_page(vpn)) {
      a.exc = kExcPage;
      return a;
    }
    a.hit = true;
    a.ppn = ppn_of(vpn);
    return a;
  }

  // fetch stream stand-in
  uint64_t random_pc() {
    uint64_t page = irange(0, k_.pages - 1);
    int line = k_.narrow_sets ? std::vector<int>{0, 1, 2, 63}[irange(0, 3)] : irange(0, 63);
    int half = (uni() < 0.5) ? 0 : irange(0, 31);
    return (page << 12) | (uint64_t(line) << 6) | (uint64_t(half) << 1);
  }
  void next_block() {
    uint64_t start = cur_pc_;
    uint64_t line_end = (start | 63) + 1;
    uint64_t limit = std::min(start + 32, line_end);
    if (k_.warm_loop) {
      loop_pos_ = (loop_pos_ + 1) % loop_.size();
      cur_pc_ = loop_[loop_pos_];
    } else if (uni() < k_.p_taken || limit >= (uint64_t(k_.pages) << 12)) {
      cur_pc_ = random_pc();
    } else {
      cur_pc_ = limit;
    }
    cur_idx_ = (cur_idx_ + 1) % kFtqEntries;
    cur_off_ = (uni() < 0.1) ? irange(0, 3) : 0;
    cur_fault_ = uni() < k_.p_fault_block;
  }

  void do_reset_inputs();
  void drive();
  void settle();
  void check_and_update();
  void edge();

  Knobs k_;
  std::mt19937 rng_;
  std::unique_ptr<Vgm_icache> dut_;
  uint64_t cycle_ = 0;
  int errors_ = 0;

  // architectural state driven by the bench
  int epoch_ = 0;
  int mode_ = kModeSv39;
  int priv_ = kPrivS;
  std::deque<std::pair<uint64_t, int>> priv_history_;
  bool enabled_ = true;
  bool in_reset_ = false;
  bool pf_hit_next_ = false;
  bool pf_hit_q_ = false;
  uint64_t pf_ppn_next_ = 0;
  uint64_t pf_ppn_q_ = 0;
  int reset_left_ = 0;
  bool stopped_ = false;  // after a fault block, until the next redirect
  uint64_t stop_since_ = 0;

  // fetch source
  uint64_t cur_pc_ = 0;
  int cur_idx_ = 0;
  int cur_off_ = 0;
  bool cur_fault_ = false;
  bool fetch_valid_ = false;
  std::vector<uint64_t> loop_;
  size_t loop_pos_ = 0;

  // prefetch source
  bool pf_valid_ = false;
  uint64_t pf_since_ = 0;
  uint64_t pf_wait_max_ = 0;
  uint64_t pf_taken_ = 0;
  uint64_t pf_bursts_ = 0;
  std::set<uint64_t> demand_plines_;
  uint64_t pf_pc_ = 0;

  // this cycle's control
  bool rdr_ = false;
  bool fence_ = false;
  bool align_ready_ = true;
  bool ar_ready_ = false;

  std::map<uint64_t, uint64_t> tlb_ready_;
  std::deque<Expected> expect_;

  // memory and the L2 model
  std::map<uint64_t, uint32_t> version_;
  std::vector<Burst> bursts_;
  bool r_valid_ = false;
  int r_burst_ = -1;
  uint64_t fence_gen_ = 0;
  std::map<uint64_t, uint64_t> ok_fill_gen_;
  std::map<uint64_t, uint64_t> err_fill_gen_;
  std::map<uint64_t, int> bypass_fills_;
  bool id_busy_[4] = {false, false, false, false};

  // previous-cycle AR for stability checks
  bool ar_wait_ = false;
  uint64_t ar_prev_addr_ = 0;
  int ar_prev_id_ = 0;

  // measurement
  uint64_t fires_ = 0;
  uint64_t fires_late_ = 0;
  uint64_t deliveries_ = 0;
  uint64_t ar_count_ = 0;
  uint64_t err_packets_ = 0;
  uint64_t fault_packets_ = 0;
  uint64_t redirects_ = 0;
  uint64_t fences_ = 0;
  int fence_on_miss_ = 0;
};

void Bench::do_reset_inputs() {
  expect_.clear();
  bursts_.clear();
  for (bool& b : id_busy_) b = false;
  r_valid_ = false;
  r_burst_ = -1;
  epoch_ = 0;
  fence_gen_++;
  stopped_ = false;
  ar_wait_ = false;
  tlb_ready_.clear();
}

void Bench::drive() {
  Vgm_icache* d = dut_.get();

  // redirect, fence.i and mode changes
  rdr_ = false;
  fence_ = false;
  if (!in_reset_ && cycle_ > 2 &&
      (uni() < k_.p_redirect || (stopped_ && cycle_ - stop_since_ > 20))) {
    rdr_ = true;
    fence_ = uni() < k_.p_fence;
  }
  d->gm_iag_rdr_valid = rdr_;
  d->gm_iag_rdr_kind = fence_ ? 0 : irange(1, 3);
  d->gm_cfg_fencei = fence_;
  d->gm_iag_epoch = epoch_;
  d->gm_cfg_enable = enabled_ ? 0x7f : (0x7f & ~(1 << kEnIc));
  d->gm_cfg_pf_en = !k_.pf_off;
  d->gm_cfg_priv = priv_;

  // fetch
  if (!fetch_valid_) fetch_valid_ = stopped_ ? false : (uni() >= k_.p_fetch_gap);
  d->gm_ftq_fetch_valid_f0 = fetch_valid_;
  d->gm_ftq_fetch_pc_f0 = cur_pc_;
  d->gm_ftq_fetch_idx_f0 = cur_idx_;
  d->gm_ftq_fetch_offset_f0 = cur_off_;
  d->gm_ftq_fetch_epoch_f0 = epoch_;
  d->gm_ftq_fetch_fault_f0 = cur_fault_;

  // prefetch
  if (!pf_valid_ && uni() < k_.p_prefetch) {
    pf_valid_ = true;
    pf_since_ = cycle_;
    pf_pc_ = (uni() < 0.5) ? ((cur_pc_ | 63) + 1) : random_pc();
  }
  d->gm_ftq_pf_valid = pf_valid_;
  d->gm_ftq_pf_pc = pf_pc_;

  // decode side and AR
  align_ready_ = uni() >= k_.p_align_stall;
  d->gm_align_ready_f1 = align_ready_;
  ar_ready_ = uni() >= k_.p_ar_stall;
  d->gm_ifu_ar_ready = ar_ready_;

  // read data: pick any ready burst, interleaving IDs
  r_valid_ = false;
  r_burst_ = -1;
  if (!in_reset_) {
    std::vector<int> ready;
    for (size_t i = 0; i < bursts_.size(); i++) {
      if (bursts_[i].ready_at <= cycle_) ready.push_back(int(i));
    }
    if (!ready.empty() && uni() < 0.8) {
      r_burst_ = ready[irange(0, int(ready.size()) - 1)];
      r_valid_ = true;
    }
  }
  d->gm_ifu_r_valid = r_valid_;
  if (r_valid_) {
    Burst& b = bursts_[r_burst_];
    int half = b.crit ^ b.sent;
    d->gm_ifu_r_id = b.id;
    for (int w = 0; w < 8; w++) {
      uint32_t v = 0;
      for (int j = 0; j < 4; j++) v |= uint32_t(b.data[half][w * 4 + j]) << (8 * j);
      d->gm_ifu_r_data[w] = v;
    }
    d->gm_ifu_r_resp = b.err[b.sent] ? 2 : 0;
    d->gm_ifu_r_last = b.sent == 1;
  } else {
    d->gm_ifu_r_id = irange(0, 3);
    d->gm_ifu_r_resp = 0;
    d->gm_ifu_r_last = 0;
  }
}

void Bench::settle() {
  Vgm_icache* d = dut_.get();
  d->eval();
  TlbAnswer a = tlb(d->gm_icache_tlb_va_f0, d->gm_icache_tlb_req_f0 && !in_reset_);
  d->gm_itlb_hit_f0 = d->gm_icache_tlb_req_f0 && a.hit;
  d->gm_itlb_miss_f0 = d->gm_icache_tlb_req_f0 && a.miss;
  d->gm_itlb_ppn_f0 = a.ppn;
  d->gm_itlb_exc_f0 = d->gm_icache_tlb_req_f0 ? a.exc : kExcNone;
  // the prefetch answer comes from a register, one cycle after its request
  TlbAnswer p = tlb(d->gm_icache_pf_tlb_va, false);
  pf_hit_next_ = d->gm_icache_pf_tlb_req && p.hit;
  if (d->gm_icache_pf_tlb_req) pf_ppn_next_ = p.ppn;
  d->gm_itlb_pf_hit = pf_hit_q_;
  d->gm_itlb_pf_ppn = pf_ppn_q_;
  d->eval();
}

void Bench::check_and_update() {
  Vgm_icache* d = dut_.get();

  if (in_reset_) {
    if (d->gm_icache_fetch_ready_f0 || d->gm_icache_fetch_fire_f0) fail("fetch accepted in reset");
    if (d->gm_ifu_ar_valid) fail("AR valid in reset");
    if (d->gm_ifu_r_ready) fail("RREADY high in reset");
    if (d->gm_icache_pf_ready) fail("prefetch accepted in reset");
    if (d->gm_icache_valid_f1) fail("packet in reset");
    return;
  }

  if (!d->gm_ifu_r_ready && cycle_ > 1) fail("RREADY low outside reset");

  // fetch acceptance
  bool fire = d->gm_icache_fetch_fire_f0;
  if (fire != (fetch_valid_ && d->gm_icache_fetch_ready_f0)) fail("fire differs from valid and ready");
  if (fire && rdr_) fail("fetch accepted in a redirect cycle");
  if (fire && d->gm_icache_fetch_pc_f0 != cur_pc_) fail("fetch pc mismatch");
  if (fire && !cur_fault_ && d->gm_itlb_miss_f0) fail("fetch accepted on an ITLB miss");
  if (fire && !rdr_) {
    Expected e{};
    e.pc = cur_pc_;
    e.idx = cur_idx_;
    e.off = cur_off_;
    e.epoch = epoch_;
    e.enabled = enabled_;
    e.accepted = cycle_;
    TlbAnswer a = tlb(cur_pc_, false);
    if (cur_fault_) {
      e.exc = translate() ? kExcPage : kExcAccess;
    } else {
      e.exc = a.exc;
      e.pline = (a.ppn << 6) | ((cur_pc_ >> 6) & 63);
      demand_plines_.insert(e.pline);
    }
    expect_.push_back(e);
    fires_++;
    if (cycle_ >= k_.cycles / 2) fires_late_++;
    if (cur_fault_) {
      stopped_ = true;
      stop_since_ = cycle_;
    }
    fetch_valid_ = false;
    next_block();
  }

  // packet to alignment
  if (d->gm_icache_valid_f1 && align_ready_) {
    deliveries_++;
    if (expect_.empty()) {
      fail("packet with nothing outstanding");
    } else {
      Expected e = expect_.front();
      expect_.pop_front();
      char msg[160];
      std::snprintf(msg, sizeof msg, "pc %llx/%llx idx %d/%d off %d/%d epoch %d/%d",
                    (unsigned long long)d->gm_icache_pc_f1, (unsigned long long)e.pc,
                    d->gm_icache_ftq_idx_f1, e.idx, d->gm_icache_offset_f1, e.off,
                    d->gm_icache_epoch_f1, e.epoch);
      if (d->gm_icache_pc_f1 != e.pc || d->gm_icache_ftq_idx_f1 != e.idx ||
          d->gm_icache_offset_f1 != e.off || d->gm_icache_epoch_f1 != e.epoch) {
        fail("packet out of order", msg);
      }
      int exc = d->gm_icache_exc_f1;
      if (e.exc != kExcNone) {
        if (exc != e.exc) fail("wrong fault kind", msg);
        fault_packets_++;
      } else if (exc == kExcAccess) {
        err_packets_++;
        auto it = err_fill_gen_.find(e.pline);
        if (it == err_fill_gen_.end() || it->second != fence_gen_) {
          fail("access fault without an error response for the line", msg);
        }
      } else if (exc != kExcNone) {
        fail("unexpected page fault", msg);
      } else {
        if (e.enabled) {
          auto it = ok_fill_gen_.find(e.pline);
          if (it == ok_fill_gen_.end() || it->second != fence_gen_) {
            fail("data delivered with no clean fill since the last fence.i", msg);
          }
        } else {
          int& n = bypass_fills_[e.pline];
          if (n <= 0) fail("cache disabled but no line read for this fetch", msg);
          n--;
        }
        uint32_t ver = version_[e.pline];
        int s = int(e.pc & 63);
        int limit = std::min(s + 32, 64);
        for (int i = 0; i < limit - s; i++) {
          uint8_t got = uint8_t(d->gm_icache_data_f1[i / 4] >> (8 * (i % 4)));
          uint8_t want = mem_byte(e.pline, ver, s + i);
          if (got != want) {
            char m2[200];
            std::snprintf(m2, sizeof m2, "%s byte %d got %02x want %02x", msg, i, got, want);
            fail("window differs from memory", m2);
            break;
          }
        }
      }
    }
  }
  if (!expect_.empty() && cycle_ - expect_.front().accepted > 3000) {
    fail("fetch not delivered within 3000 cycles");
    expect_.front().accepted = cycle_;
  }

  // prefetch handshake
  if (k_.pf_off && d->gm_icache_pf_tlb_req) fail("prefetch translation while prefetch is off");
  if (pf_valid_ && d->gm_icache_pf_ready) {
    pf_valid_ = false;
    pf_taken_++;
    if (cycle_ >= k_.cycles / 2) pf_wait_max_ = std::max(pf_wait_max_, cycle_ - pf_since_);
  }

  // address channel
  if (d->gm_ifu_ar_valid) {
    if (ar_wait_ && (d->gm_ifu_ar_addr != ar_prev_addr_ || d->gm_ifu_ar_id != ar_prev_id_)) {
      fail("AR changed while waiting for ready");
    }
    if (d->gm_ifu_ar_len != 1 || d->gm_ifu_ar_size != 5 || d->gm_ifu_ar_burst != 2) fail("AR burst shape");
    if (d->gm_ifu_ar_addr & 31) fail("AR address not 32-byte aligned");
    int prot = d->gm_ifu_ar_prot;
    // the privilege of the fetch that missed, which may be a few redirects old
    bool priv_seen = false;
    for (const auto& pc : priv_history_) {
      if (int(pc.second != kPrivU) == (prot & 1)) priv_seen = true;
    }
    if ((prot & 6) != 4 || !priv_seen) fail("AR prot");
    if (d->gm_ifu_ar_cache != 0xf && d->gm_ifu_ar_cache != 0x3) fail("AR cache attribute");
    if (ar_ready_) {
      int id = d->gm_ifu_ar_id;
      if (id_busy_[id]) fail("AR ID reused while outstanding");
      id_busy_[id] = true;
      Burst b{};
      b.id = id;
      b.pline = d->gm_ifu_ar_addr >> 6;
      if (k_.pf_off && !demand_plines_.count(b.pline)) fail("burst for a line no fetch asked for");
      if (!demand_plines_.count(b.pline)) pf_bursts_++;
      b.crit = (d->gm_ifu_ar_addr >> 5) & 1;
      b.fill = d->gm_ifu_ar_cache == 0xf;
      b.ready_at = cycle_ + irange(k_.lat_min, k_.lat_max);
      b.sent = 0;
      b.fence_gen = fence_gen_;
      uint32_t ver = version_[b.pline];
      for (int h = 0; h < 2; h++) {
        b.err[h] = uni() < k_.p_err;
        for (int i = 0; i < 32; i++) b.data[h][i] = mem_byte(b.pline, ver, h * 32 + i);
      }
      if (b.fill) {
        for (const Burst& o : bursts_) {
          if (o.fill && o.pline == b.pline) fail("two fills of one line outstanding");
        }
      }
      bursts_.push_back(b);
      ar_count_++;
      ar_wait_ = false;
    } else {
      ar_wait_ = true;
      ar_prev_addr_ = d->gm_ifu_ar_addr;
      ar_prev_id_ = d->gm_ifu_ar_id;
    }
  } else if (ar_wait_) {
    fail("AR valid dropped before ready");
    ar_wait_ = false;
  }

  // read beat taken
  if (r_valid_) {
    Burst& b = bursts_[r_burst_];
    b.sent++;
    if (b.sent == 2) {
      bool err = b.err[0] || b.err[1];
      if (b.fence_gen == fence_gen_) {
        if (b.fill) {
          if (err) {
            err_fill_gen_[b.pline] = fence_gen_;
          } else {
            ok_fill_gen_[b.pline] = fence_gen_;
          }
        } else if (err) {
          err_fill_gen_[b.pline] = fence_gen_;
        } else {
          bypass_fills_[b.pline]++;
        }
      }
      id_busy_[b.id] = false;
      bursts_.erase(bursts_.begin() + r_burst_);
    }
  }

  // redirect effects at the edge
  if (rdr_) {
    redirects_++;
    epoch_ = (epoch_ + 1) & 15;
    stopped_ = false;
    fetch_valid_ = false;
    cur_pc_ = k_.warm_loop ? loop_[loop_pos_] : random_pc();
    cur_fault_ = uni() < k_.p_fault_block;
    if (fence_) {
      fences_++;
      for (const Burst& b : bursts_) {
        if (b.fill && !expect_.empty() && b.pline == expect_.front().pline) {
          fence_on_miss_++;
          break;
        }
      }
      fence_gen_++;
      for (auto& kv : version_) {
        if (uni() < 0.5) kv.second++;
      }
      bypass_fills_.clear();
    }
    expect_.clear();
    if (uni() < k_.p_toggle) enabled_ = !enabled_;
    if (uni() < k_.p_mode) {
      mode_ = std::vector<int>{kModeBare, kModeSv39, kModeSv48}[irange(0, 2)];
      priv_ = std::vector<int>{kPrivU, kPrivS, kPrivM}[irange(0, 2)];
    }
    priv_history_.push_back({cycle_, priv_});
    while (priv_history_.size() > 1 && cycle_ - priv_history_[1].first > 400) priv_history_.pop_front();
  }
}

void Bench::edge() {
  Vgm_icache* d = dut_.get();
  d->clk = 1;
  d->eval();
  pf_hit_q_ = d->rst_n && pf_hit_next_;
  pf_ppn_q_ = pf_ppn_next_;
  d->gm_itlb_pf_hit = pf_hit_q_;
  d->gm_itlb_pf_ppn = pf_ppn_q_;
  d->clk = 0;
  d->eval();
  cycle_++;
}

bool Bench::run() {
  Vgm_icache* d = dut_.get();
  if (k_.warm_loop) {
    for (int i = 0; i < 16; i++) loop_.push_back(0x3000 + uint64_t(i) * 32);
    loop_pos_ = 0;
    cur_pc_ = loop_[0];
  } else {
    cur_pc_ = random_pc();
  }
  for (int p = 0; p < k_.pages + 2; p++) {
    for (int l = 0; l < 64; l++) version_[(ppn_of(p) << 6) | l] = 0;
    for (int l = 0; l < 64; l++) version_[(uint64_t(p) << 6) | l] = 0;
  }

  priv_history_.push_back({0, priv_});
  // start from random state and assert the reset with an edge
  d->clk = 0;
  d->rst_n = 1;
  d->eval();
  d->rst_n = 0;
  in_reset_ = true;
  reset_left_ = 3;
  while (cycle_ < k_.cycles) {
    if (!in_reset_ && uni() < k_.p_reset) {
      in_reset_ = true;
      reset_left_ = irange(1, 4);
      d->rst_n = 0;
      do_reset_inputs();
    }
    drive();
    settle();
    check_and_update();
    edge();
    if (in_reset_ && --reset_left_ <= 0) {
      in_reset_ = false;
      d->rst_n = 1;
      d->eval();
      do_reset_inputs();
      fetch_valid_ = true;
    }
  }

  double rate = double(fires_late_) / double(k_.cycles - k_.cycles / 2);
  std::printf("  [%s] %llu fetches, %llu packets (%llu fault, %llu bus error), %llu bursts, "
              "%llu redirects, %llu fence.i (%d on a pending fill), late rate %.3f blocks/cycle\n",
              k_.name.c_str(), (unsigned long long)fires_, (unsigned long long)deliveries_,
              (unsigned long long)fault_packets_, (unsigned long long)err_packets_,
              (unsigned long long)ar_count_, (unsigned long long)redirects_,
              (unsigned long long)fences_, fence_on_miss_, rate);
  if (k_.min_rate > 0.0 && rate < k_.min_rate) {
    char m[64];
    std::snprintf(m, sizeof m, "%.3f < %.3f", rate, k_.min_rate);
    fail("fetch rate below target", m);
  }
  std::printf("  [%s] %llu bursts for lines no fetch had asked for\n", k_.name.c_str(),
              (unsigned long long)pf_bursts_);
  if (k_.max_pf_wait > 0) {
    if (pf_valid_) pf_wait_max_ = std::max(pf_wait_max_, cycle_ - pf_since_);
    std::printf("  [%s] %llu prefetches taken, longest wait %llu cycles\n", k_.name.c_str(),
                (unsigned long long)pf_taken_, (unsigned long long)pf_wait_max_);
    if (pf_wait_max_ > uint64_t(k_.max_pf_wait) || pf_taken_ == 0) {
      char m[64];
      std::snprintf(m, sizeof m, "%llu > %d", (unsigned long long)pf_wait_max_, k_.max_pf_wait);
      fail("prefetch waited past the free tag cycles", m);
    }
  }
  if (deliveries_ == 0) fail("no packet delivered");
  if (fence_on_miss_ < k_.min_fence_on_miss) fail("fence.i never met a fill of the fetched line");
  d->final();
#if VM_COVERAGE
  Verilated::threadContextp()->coveragep()->write(("coverage_" + k_.name + ".dat").c_str());
  Verilated::threadContextp()->coveragep()->clear();
#endif
  return errors_ == 0;
}

std::vector<Knobs> all_tests() {
  std::vector<Knobs> t;
  Knobs base;

  Knobs warm = base;
  warm.name = "warm_loop_rate";
  warm.warm_loop = true;
  warm.p_redirect = 0.0;
  warm.p_fetch_gap = 0.0;
  warm.p_align_stall = 0.0;
  warm.p_prefetch = 0.0;
  warm.tlb_misses = false;
  warm.cycles = 6000;
  warm.min_rate = 0.97;
  t.push_back(warm);

  Knobs stream = base;
  stream.name = "random_stream";
  t.push_back(stream);

  Knobs same_set = base;
  same_set.name = "victim_set_interleaved";
  same_set.pages = 48;
  same_set.p_taken = 0.6;
  same_set.lat_min = 10;
  same_set.lat_max = 80;
  same_set.p_redirect = 0.01;
  t.push_back(same_set);

  Knobs hot = base;
  hot.name = "hot_set_hits_during_fills";
  hot.pages = 8;
  hot.p_taken = 0.5;
  hot.p_redirect = 0.006;
  hot.p_fence = 0.1;
  hot.lat_min = 8;
  hot.lat_max = 60;
  t.push_back(hot);

  Knobs fence = base;
  fence.name = "fencei_with_misses";
  fence.p_redirect = 0.02;
  fence.p_fence = 0.8;
  fence.lat_min = 20;
  fence.lat_max = 120;
  t.push_back(fence);

  Knobs same_line = base;
  same_line.name = "fencei_same_line_pending";
  same_line.pages = 1;
  same_line.p_taken = 1.0;
  same_line.p_redirect = 0.02;
  same_line.p_fence = 1.0;
  same_line.lat_min = 60;
  same_line.lat_max = 200;
  same_line.p_prefetch = 0.5;
  same_line.min_fence_on_miss = 20;
  t.push_back(same_line);

  Knobs err = base;
  err.name = "bus_errors";
  err.p_err = 0.08;
  err.p_fence = 0.1;
  t.push_back(err);

  Knobs disabled = base;
  disabled.name = "disable_toggle";
  disabled.p_toggle = 0.5;
  disabled.p_redirect = 0.01;
  t.push_back(disabled);

  Knobs faults = base;
  faults.name = "faults_and_modes";
  faults.p_mode = 0.5;
  faults.p_fault_block = 0.02;
  faults.fault_pages = true;
  faults.p_redirect = 0.01;
  t.push_back(faults);

  Knobs resets = base;
  resets.name = "reset_in_traffic";
  resets.p_reset = 0.002;
  resets.p_err = 0.02;
  t.push_back(resets);

  Knobs wide = base;
  wide.name = "wide_sets_backpressure";
  wide.narrow_sets = false;
  wide.p_align_stall = 0.5;
  wide.p_ar_stall = 0.6;
  wide.p_prefetch = 0.8;
  t.push_back(wide);

  // the fetch is always presented, so the probe gets only the cycles that a held f1 leaves free
  Knobs held = base;
  held.name = "prefetch_beside_held_fetch";
  held.warm_loop = true;
  held.p_redirect = 0.0;
  held.p_fetch_gap = 0.0;
  held.p_align_stall = 0.5;
  held.p_prefetch = 0.9;
  held.tlb_misses = false;
  held.max_pf_wait = 64;
  t.push_back(held);

  Knobs off = base;
  off.name = "prefetch_enable_clear";
  off.p_prefetch = 0.9;
  off.pf_off = true;
  t.push_back(off);

  Knobs idle = base;
  idle.name = "prefetch_in_fetch_gaps";
  idle.pages = 12;
  idle.p_fetch_gap = 0.4;
  idle.p_align_stall = 0.6;
  idle.p_prefetch = 0.9;
  idle.lat_min = 2;
  idle.lat_max = 30;
  t.push_back(idle);

  Knobs all = base;
  all.name = "everything";
  all.cycles = 40000;
  all.p_redirect = 0.01;
  all.p_toggle = 0.1;
  all.p_mode = 0.1;
  all.p_err = 0.03;
  all.p_fault_block = 0.01;
  all.fault_pages = true;
  all.p_reset = 0.0005;
  t.push_back(all);
  return t;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Verilated::fatalOnError(false);
  Verilated::randReset(2);
  uint32_t seed = 1;
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = uint32_t(std::strtoul(argv[i] + 6, nullptr, 0));
  }
  Verilated::threadContextp()->randSeed(int(seed));
  int passed = 0;
  int failed = 0;
  for (const Knobs& k : all_tests()) {
    Bench bench(k, seed * 7919u + uint32_t(passed + failed));
    Verilated::threadContextp()->gotError(false);
    bool ok = bench.run();
    if (Verilated::threadContextp()->gotError()) {
      std::printf("  [%s] assertion failed\n", k.name.c_str());
      ok = false;
    }
    std::printf("%s %s\n", ok ? "PASS" : "FAIL", k.name.c_str());
    (ok ? passed : failed)++;
  }
  std::printf("unit-icache: %d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
