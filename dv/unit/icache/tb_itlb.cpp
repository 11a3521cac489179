#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vgm_itlb.h"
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
constexpr int kFlushItlb = 7;
constexpr int kPermA = 1;
constexpr int kPermX = 2;
constexpr int kPermU = 4;
constexpr int kPermG = 8;
constexpr uint64_t kBogusPpn = 0xdead00000ull;

struct Version {
  uint64_t ppn;
  int perm;
  bool alive;
};

struct Leaf {
  uint64_t base;
  int level;  // 0 4K, 1 2M, 2 1G, 3 512G
  int asid;   // -1 for a global leaf
  bool access_fault;
  std::vector<Version> versions;
  uint64_t size() const { return 1ull << (12 + 9 * level); }
};

struct Knobs {
  std::string name;
  uint64_t cycles = 30000;
  double p_redirect = 0.01;
  double p_sfence = 0.3;     // of redirects
  double p_flush = 0.05;     // of redirects
  double p_mode = 0.1;       // of redirects
  double p_remap = 0.5;      // page table change before an sfence
  double p_walk_ready = 0.7;
  double p_reset = 0.0;
  int walk_lat_max = 30;
  bool big_pages_only = false;
  int extra_pages = 0;
};

class Bench {
 public:
  Bench(const Knobs& k, uint32_t seed) : k_(k), rng_(seed) { dut_ = std::make_unique<Vgm_itlb>(); }
  bool run();

 private:
  double uni() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_); }
  int irange(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }
  void fail(const char* what, const char* detail = "") {
    if (errors_ < 10) {
      std::printf("  [%s] cycle %llu: %s %s\n", k_.name.c_str(), (unsigned long long)cycle_, what, detail);
    }
    errors_++;
  }

  void build_tables();
  uint64_t pick_va();
  Leaf* covering(uint64_t va, int asid) {
    for (Leaf& l : leaves_) {
      if ((l.asid < 0 || l.asid == asid) && va >= l.base && va < l.base + l.size()) return &l;
    }
    return nullptr;
  }
  bool translate() const { return mode_ != kModeBare && priv_ != kPrivM; }
  bool canonical(uint64_t va) const {
    int top = (mode_ == kModeSv48) ? 47 : 38;
    uint64_t upper = va >> top;
    return upper == 0 || upper == ((1ull << (56 - top)) - 1);
  }
  bool perm_ok(int perm) const {
    if (!(perm & kPermX) || !(perm & kPermA)) return false;
    return (priv_ == kPrivU) ? (perm & kPermU) != 0 : (perm & kPermU) == 0;
  }
  void check_lookup(uint64_t va, bool hit, bool miss, uint64_t ppn, int exc, bool walk_port);
  void sfence(bool by_addr, bool by_asid, uint64_t va, int asid);

  Knobs k_;
  std::mt19937 rng_;
  std::unique_ptr<Vgm_itlb> dut_;
  uint64_t cycle_ = 0;
  int errors_ = 0;

  std::vector<Leaf> leaves_;
  std::vector<uint64_t> pool_;
  int mode_ = kModeSv48;
  int priv_ = kPrivS;
  int asid_ = 1;

  uint64_t va_ = 0;
  bool req_ = false;
  bool mode_unloaded_ = true;
  uint64_t miss_run_ = 0;

  // walker model
  bool walk_out_ = false;
  bool walk_doomed_ = false;
  bool pend_doomed_ = false;
  uint64_t walk_vpn_ = 0;
  int walk_asid_ = 0;
  uint64_t walk_due_ = 0;
  bool fault_for_va_ = false;
  uint64_t fault_vpn_ = 0;
  int fault_exc_ = 0;

  uint64_t hits_ = 0;
  uint64_t walks_ = 0;
  uint64_t dropped_ = 0;
  uint64_t fences_ = 0;
  uint64_t faults_ = 0;
};

void Bench::build_tables() {
  auto add = [&](uint64_t base, int level, int asid, uint64_t ppn, int perm, bool af = false) {
    Leaf l{base, level, asid, af, {{ppn, perm, true}}};
    leaves_.push_back(l);
  };
  int ok = kPermA | kPermX;
  if (!k_.big_pages_only) {
    for (int i = 0; i < 24; i++) {
      add(0x10000ull + uint64_t(i) * 0x1000, 0, 1, 0x100 + i, ok);
      add(0x10000ull + uint64_t(i) * 0x1000, 0, 2, 0x300 + i, ok);
    }
    for (int i = 0; i < 8; i++) add(0x40000ull + uint64_t(i) * 0x1000, 0, -1, 0x500 + i, ok | kPermG);
    add(0x50000ull, 0, 1, 0x600, kPermA);            // no execute
    add(0x51000ull, 0, 1, 0x601, ok | kPermU);       // user page
    add(0x52000ull, 0, 1, 0x602, kPermX);            // accessed clear
    add(0x53000ull, 0, 1, 0x603, ok, true);          // walk access fault
    add(0x200000ull * 5, 1, 1, 0x2000, ok);          // 2 MB
    add(0x200000ull * 6, 1, -1, 0x2200, ok | kPermG);
  }
  for (int i = 0; i < k_.extra_pages; i++) add(0x100000ull + uint64_t(i) * 0x1000, 0, 1, 0x800 + i, ok);
  add(0x40000000ull * 3, 2, 1, 0x40000, ok);         // 1 GB
  add(0x8000000000ull, 3, 1, 0x8000000, ok);         // 512 GB, Sv48 only

  for (const Leaf& l : leaves_) {
    int n = (l.level == 0) ? 1 : 4;
    for (int i = 0; i < n; i++) {
      uint64_t off = (l.level == 0) ? 0 : (uint64_t(irange(0, 1 << 18)) << 12) % l.size();
      if (l.level == 3 && i == 1) off = 5ull << 30;
      pool_.push_back(l.base + off);
    }
  }
  pool_.push_back(0x20000000ull);                   // unmapped
  pool_.push_back(0x0100000080000000ull & ((1ull << 56) - 1));  // non-canonical
}

uint64_t Bench::pick_va() { return pool_[irange(0, int(pool_.size()) - 1)] | (uint64_t(irange(0, 2047)) << 1); }

void Bench::check_lookup(uint64_t va, bool hit, bool miss, uint64_t ppn, int exc, bool walk_port) {
  char msg[160];
  std::snprintf(msg, sizeof msg, "va %llx hit %d miss %d ppn %llx exc %d mode %d priv %d asid %d",
                (unsigned long long)va, hit, miss, (unsigned long long)ppn, exc, mode_, priv_, asid_);
  if (int(hit) + int(miss) + int(exc != kExcNone) > 1) fail("more than one answer", msg);
  if (!translate()) {
    if (!hit || ppn != (va >> 12)) fail("untranslated lookup", msg);
    return;
  }
  if (!canonical(va)) {
    if (walk_port && exc != kExcPage) fail("non-canonical address not a page fault", msg);
    if (!walk_port && hit) fail("prefetch hit on a non-canonical address", msg);
    return;
  }
  Leaf* l = covering(va, asid_);
  if (hit) {
    bool found = false;
    if (l) {
      for (const Version& v : l->versions) {
        if (v.alive && perm_ok(v.perm) && ppn == v.ppn + ((va - l->base) >> 12)) found = true;
      }
    }
    if (!found) fail("hit with a translation that is not live", msg);
    hits_++;
  } else if (walk_port && exc == kExcPage) {
    bool allowed = fault_for_va_ && fault_vpn_ == ((va >> 12) & ((1ull << 36) - 1)) && fault_exc_ == kExcPage;
    if (l) {
      for (const Version& v : l->versions) {
        if (v.alive && !perm_ok(v.perm)) allowed = true;
      }
    }
    if (!allowed) fail("page fault without cause", msg);
    faults_++;
  } else if (walk_port && exc == kExcAccess) {
    bool allowed = fault_for_va_ && fault_vpn_ == ((va >> 12) & ((1ull << 36) - 1)) && fault_exc_ == kExcAccess;
    if (!allowed) fail("access fault without cause", msg);
    faults_++;
  }
}

void Bench::sfence(bool by_addr, bool by_asid, uint64_t va, int asid) {
  for (Leaf& l : leaves_) {
    bool addr_hit = va >= l.base && va < l.base + l.size();
    bool asid_hit = l.asid >= 0 && l.asid == asid;
    bool hit = (!by_addr || addr_hit) && (!by_asid || asid_hit);
    if (!hit) continue;
    for (size_t i = 0; i + 1 < l.versions.size(); i++) l.versions[i].alive = false;
  }
}

bool Bench::run() {
  Vgm_itlb* d = dut_.get();
  build_tables();
  d->clk = 0;
  d->rst_n = 1;
  d->eval();
  d->rst_n = 0;
  d->eval();
  d->clk = 1;
  d->eval();
  d->clk = 0;
  d->rst_n = 1;
  d->eval();
  va_ = pick_va();

  while (cycle_ < k_.cycles) {
    // reset in traffic: the page table changes under it, so a surviving entry would show
    if (uni() < k_.p_reset) {
      Leaf& l = leaves_[irange(0, int(leaves_.size()) - 1)];
      Version v = l.versions.back();
      v.ppn += 0x10000000ull;
      l.versions.push_back(v);
      for (Leaf& x : leaves_) {
        for (size_t i = 0; i + 1 < x.versions.size(); i++) x.versions[i].alive = false;
      }
      d->rst_n = 0;
      d->gm_ifu_ptw_resp_valid = 0;
      d->eval();
      if (d->gm_ifu_ptw_req_valid) fail("walk request in reset");
      d->clk = 1;
      d->eval();
      d->clk = 0;
      d->eval();
      if (d->gm_ifu_ptw_req_valid) fail("walk request in reset");
      d->rst_n = 1;
      d->eval();
      cycle_++;
      walk_out_ = false;
      walk_doomed_ = false;
      pend_doomed_ = false;
      fault_for_va_ = false;
      miss_run_ = 0;
      mode_unloaded_ = true;
    }

    // serializing events, always with a redirect
    bool rdr = uni() < k_.p_redirect;
    bool sf = false;
    bool sf_addr = false;
    bool sf_asid = false;
    uint64_t sf_va = 0;
    int sf_asid_v = 0;
    bool flush = false;
    int new_mode = mode_;
    int new_priv = priv_;
    int new_asid = asid_;
    if (rdr) {
      if (uni() < k_.p_sfence) {
        sf = true;
        sf_addr = uni() < 0.6;
        sf_asid = uni() < 0.4;
        sf_va = pick_va();
        sf_asid_v = irange(1, 2);
      } else if (uni() < k_.p_flush) {
        flush = true;
      }
      // change a leaf under the fence so a stale entry would show
      if ((sf || flush) && uni() < k_.p_remap) {
        Leaf* l = sf ? covering(sf_va, sf_asid_v) : nullptr;
        if (l == nullptr) l = &leaves_[irange(0, int(leaves_.size()) - 1)];
        Version v = l->versions.back();
        v.ppn += 0x10000000ull;
        if (uni() < 0.2) v.perm ^= kPermX;
        l->versions.push_back(v);
      }
      if (uni() < k_.p_mode) {
        new_mode = std::vector<int>{kModeBare, kModeSv39, kModeSv48, kModeSv48}[irange(0, 3)];
        new_priv = std::vector<int>{kPrivU, kPrivS, kPrivS, kPrivM}[irange(0, 3)];
        new_asid = irange(1, 2);
      }
    }

    // the mode takes effect at the edge of the serializing commit that carries it; after a reset
    // the unit is in machine mode, so the bench's mode is loaded in the first cycle
    d->gm_cfg_ser_load = rdr || mode_unloaded_;
    d->gm_cfg_ser_mode = (new_priv == kPrivM) ? kModeBare : new_mode;
    d->gm_cfg_ser_priv = new_priv;
    d->gm_cfg_ser_asid = new_asid;
    d->gm_iag_rdr_valid = rdr;
    d->gm_iag_rdr_kind = 0;
    d->gm_cfg_flush = flush ? (1 << kFlushItlb) : 0;
    d->gm_cfg_sfence = sf;
    d->gm_cfg_sfence_addr_valid = sf_addr;
    d->gm_cfg_sfence_asid_valid = sf_asid;
    d->gm_cfg_sfence_vpn = (sf_va >> 12) & ((1ull << 36) - 1);
    d->gm_cfg_sfence_asid = sf_asid_v;

    req_ = !mode_unloaded_ && uni() < 0.9;
    bool pf_req = !mode_unloaded_;
    d->gm_icache_tlb_req_f0 = req_;
    d->gm_icache_tlb_va_f0 = va_;
    uint64_t pf_va = pick_va();
    d->gm_icache_pf_tlb_req = pf_req;
    d->gm_icache_pf_tlb_va = pf_va;
    d->gm_ifu_ptw_req_ready = uni() < k_.p_walk_ready;

    // walker response
    bool resp = walk_out_ && cycle_ >= walk_due_;
    d->gm_ifu_ptw_resp_valid = resp;
    d->gm_ifu_ptw_resp_page_fault = 0;
    d->gm_ifu_ptw_resp_access_fault = 0;
    d->gm_ifu_ptw_resp_ppn = 0;
    d->gm_ifu_ptw_resp_level = 0;
    d->gm_ifu_ptw_resp_perm = 0;
    if (resp) {
      uint64_t wva = walk_vpn_ << 12;
      Leaf* l = covering(wva, walk_asid_);
      if (walk_doomed_) {
        // a dropped walk answers with a translation no live entry may show
        d->gm_ifu_ptw_resp_ppn = kBogusPpn;
        d->gm_ifu_ptw_resp_level = 0;
        d->gm_ifu_ptw_resp_perm = kPermA | kPermX | kPermU | kPermG;
        d->gm_ifu_ptw_resp_page_fault = uni() < 0.3;
      } else if (l == nullptr) {
        d->gm_ifu_ptw_resp_page_fault = 1;
      } else if (l->access_fault) {
        d->gm_ifu_ptw_resp_access_fault = 1;
      } else {
        const Version& v = l->versions.back();
        d->gm_ifu_ptw_resp_ppn = v.ppn;
        d->gm_ifu_ptw_resp_level = l->level;
        d->gm_ifu_ptw_resp_perm = v.perm | (l->asid < 0 ? kPermG : 0);
      }
    }
    d->eval();

    // answers
    if (req_) check_lookup(va_, d->gm_itlb_hit_f0, d->gm_itlb_miss_f0, d->gm_itlb_ppn_f0, d->gm_itlb_exc_f0, true);
    if (!req_ && (d->gm_itlb_hit_f0 || d->gm_itlb_miss_f0 || d->gm_itlb_exc_f0)) fail("answer without request");

    // walk request
    if (d->gm_ifu_ptw_req_valid) {
      if (walk_out_) fail("second walk while one is outstanding");
      if (!pend_doomed_ && (d->gm_ifu_ptw_req_asid != asid_ || d->gm_ifu_ptw_req_mode != mode_)) {
        fail("walk asid or mode");
      }
      if (d->gm_ifu_ptw_req_ready && !walk_out_) {
        walk_out_ = true;
        walk_doomed_ = pend_doomed_;
        pend_doomed_ = false;
        walk_vpn_ = d->gm_ifu_ptw_req_vpn;
        walk_asid_ = d->gm_ifu_ptw_req_asid;
        walk_due_ = cycle_ + irange(1, k_.walk_lat_max);
        walks_++;
      }
    }
    if (resp) {
      walk_out_ = false;
      if (walk_doomed_) {
        dropped_++;
      } else if (d->gm_ifu_ptw_resp_page_fault || d->gm_ifu_ptw_resp_access_fault) {
        fault_for_va_ = true;
        fault_vpn_ = walk_vpn_;
        fault_exc_ = d->gm_ifu_ptw_resp_access_fault ? kExcAccess : kExcPage;
      }
    }
    if (rdr && walk_out_) walk_doomed_ = true;
    if (rdr && d->gm_ifu_ptw_req_valid && !d->gm_ifu_ptw_req_ready) pend_doomed_ = true;

    // progress
    bool resolved = !req_ || d->gm_itlb_hit_f0 || d->gm_itlb_exc_f0 != kExcNone;
    miss_run_ = resolved ? 0 : miss_run_ + 1;
    if (miss_run_ > 400) {
      fail("lookup never resolves");
      miss_run_ = 0;
    }

    // edge
    d->clk = 1;
    d->eval();
    d->clk = 0;
    d->eval();
    cycle_++;

    // the prefetch answer is registered, so it is checked against the state of its request
    if (d->gm_itlb_pf_hit && !pf_req) fail("prefetch answer without request");
    if (d->gm_itlb_pf_hit) check_lookup(pf_va, true, false, d->gm_itlb_pf_ppn, 0, false);

    mode_unloaded_ = false;
    if (rdr) {
      fault_for_va_ = false;
      if (sf) {
        fences_++;
        sfence(sf_addr, sf_asid, sf_va, sf_asid_v);
      }
      if (flush) {
        for (Leaf& l : leaves_) {
          for (size_t i = 0; i + 1 < l.versions.size(); i++) l.versions[i].alive = false;
        }
      }
      if (new_asid != asid_ || new_mode != mode_) fault_for_va_ = false;
      mode_ = new_mode;
      priv_ = new_priv;
      asid_ = new_asid;
      va_ = pick_va();
    } else if (resolved && uni() < 0.5) {
      va_ = pick_va();
    }
  }
  std::printf("  [%s] %llu hits, %llu walks (%llu dropped), %llu faults, %llu sfence.vma\n", k_.name.c_str(),
              (unsigned long long)hits_, (unsigned long long)walks_, (unsigned long long)dropped_,
              (unsigned long long)faults_, (unsigned long long)fences_);
  if (hits_ == 0 || walks_ == 0) fail("no traffic");
  d->final();
#if VM_COVERAGE
  Verilated::threadContextp()->coveragep()->write(("coverage_" + k_.name + ".dat").c_str());
  Verilated::threadContextp()->coveragep()->clear();
#endif
  return errors_ == 0;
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
  std::vector<Knobs> tests;
  Knobs base;
  base.name = "itlb_random";
  tests.push_back(base);
  Knobs fences = base;
  fences.name = "itlb_sfence_remap";
  fences.p_redirect = 0.03;
  fences.p_sfence = 0.7;
  fences.p_flush = 0.5;
  fences.p_mode = 0.0;
  tests.push_back(fences);
  Knobs big = base;
  big.name = "itlb_superpage_pieces";
  big.big_pages_only = true;
  big.p_mode = 0.0;
  big.p_sfence = 0.8;
  tests.push_back(big);
  Knobs full = base;
  full.name = "itlb_replacement";
  full.extra_pages = 96;
  full.p_redirect = 0.005;
  full.p_sfence = 0.5;
  full.p_flush = 0.0;
  full.p_mode = 0.0;
  tests.push_back(full);
  Knobs resets = base;
  resets.name = "itlb_reset_in_traffic";
  resets.p_reset = 0.003;
  tests.push_back(resets);
  Knobs slow = base;
  slow.name = "itlb_walk_drops";
  slow.walk_lat_max = 120;
  slow.p_redirect = 0.03;
  tests.push_back(slow);

  int passed = 0;
  int failed = 0;
  for (const Knobs& k : tests) {
    Verilated::threadContextp()->gotError(false);
    Bench b(k, seed * 104729u + uint32_t(passed + failed));
    bool ok = b.run();
    if (Verilated::threadContextp()->gotError()) {
      std::printf("  [%s] assertion failed\n", k.name.c_str());
      ok = false;
    }
    std::printf("%s %s\n", ok ? "PASS" : "FAIL", k.name.c_str());
    (ok ? passed : failed)++;
  }
  std::printf("unit-itlb: %d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
