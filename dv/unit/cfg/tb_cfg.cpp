#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>
#include <string>

#include "Vgm_cfg.h"
#include "Vgm_cfg___024root.h"
#include "verilated.h"

namespace {

enum Rdr { kSerial = 0, kMispred = 1 };
enum Cmd { kNone = 0, kFencei = 1, kSfence = 2 };

constexpr uint32_t kCtrlReset = 0xcff;
constexpr uint32_t kCtrlMask = 0xfff;
constexpr uint32_t kFlushIc = 1u << 6;
constexpr uint32_t kFlushRas = 1u << 4;
constexpr uint32_t kFlushHist = 1u << 8;
constexpr uint32_t kFlushLp = 1u << 9;
constexpr uint32_t kFlushMask = 0x7ff;
constexpr uint32_t kPolicyFlush = (1u << 0) | (1u << 1) | (1u << 2) | (1u << 5) | kFlushLp;
constexpr uint32_t kLastReg = 0x040;

struct Commit {
  int idx, off, priv, satp, cmd, addr_valid, asid_valid;
  uint64_t pc, addr;
  uint32_t asid, sasid;
};

struct Model {
  uint32_t ctrl = kCtrlReset, ctx = 0, flush = 0;
  uint32_t act_ctrl = kCtrlReset, act_ctx = 0, act_priv = 3, act_satp = 0, act_asid = 0;
  uint32_t drops = 0, reconfigs = 0, reconf_cycles = 0, misfetches = 0;
  uint32_t loop_ovr = 0, loop_wrong = 0;
  uint32_t tpf_hints = 0, tpf_hinted = 0, tpf_drops = 0;

  uint32_t mode() const { return act_priv == 3 ? 0 : act_satp; }
  uint32_t owner() const { return (act_priv << 4) | act_ctx; }
};

uint32_t add_sat(uint32_t count, uint32_t add) {
  uint64_t sum = uint64_t(count) + add;
  return sum > 0xffffffffull ? 0xffffffffu : static_cast<uint32_t>(sum);
}

uint32_t bits(uint32_t v) { return (v & 1) + ((v >> 1) & 1); }

uint32_t satp_mode(int satp, uint32_t current) {
  if (satp == 0) return 0;
  if (satp == 8) return 1;
  if (satp == 9) return 2;
  return current;
}

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed) {
    ctx_ = std::make_unique<VerilatedContext>();
    ctx_->randSeed(static_cast<int>(seed));
    dut_ = std::make_unique<Vgm_cfg>(ctx_.get());
  }
  bool run(int cycles);
  bool saturate();
  std::string error;

 private:
  bool fail(const char* what, uint64_t got, uint64_t want) {
    char buf[200];
    snprintf(buf, sizeof buf, "cycle %d: %s (got %llx, want %llx)", cycle_, what,
             (unsigned long long)got, (unsigned long long)want);
    error = buf;
    return false;
  }
  uint32_t read_model(uint32_t addr, bool& err) const;
  void reset();
  void tick() {
    dut_->clk = 1;
    dut_->eval();
    dut_->clk = 0;
    dut_->eval();
  }
  uint32_t apb(uint32_t addr, bool write, uint32_t wdata, uint32_t ovr, uint32_t wrong);

  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vgm_cfg> dut_;
  Model m_;
  int cycle_ = 0;
};

uint32_t Bench::read_model(uint32_t addr, bool& err) const {
  err = false;
  if (addr & 3) {
    err = true;
    return 0;
  }
  switch (addr) {
    case 0x000: return m_.ctrl;
    case 0x004: return m_.ctx;
    case 0x008: return m_.flush;
    case 0x00c: return m_.act_ctrl;
    case 0x010: return (m_.mode() << 6) | (m_.act_priv << 4) | m_.act_ctx;
    case 0x014: return (m_.ctrl != m_.act_ctrl || m_.ctx != m_.act_ctx || m_.flush) ? 1 : 0;
    case 0x018: return m_.drops;
    case 0x01c: return m_.reconfigs;
    case 0x020: return m_.reconf_cycles;
    case 0x024: return m_.misfetches;
    case 0x028: return 12u | (5u << 8) | (5u << 16) | (4u << 24);
    case 0x02c: return 0x474d4946u;
    case 0x030: return m_.loop_ovr;
    case 0x034: return m_.loop_wrong;
    case 0x038: return m_.tpf_hints;
    case 0x03c: return m_.tpf_hinted;
    case 0x040: return m_.tpf_drops;
    default: err = true; return 0;
  }
}

void Bench::reset() {
  auto& d = *dut_;
  d.clk = 0;
  d.rst_n = 0;
  d.eval();
  for (int i = 0; i < 3; ++i) tick();
}

// one apb access with the loop statistics held for its two cycles; returns the read data
uint32_t Bench::apb(uint32_t addr, bool write, uint32_t wdata, uint32_t ovr, uint32_t wrong) {
  auto& d = *dut_;
  d.gm_ifu_paddr = addr;
  d.gm_ifu_pwrite = write;
  d.gm_ifu_pwdata = wdata;
  d.gm_ifu_pstrb = 0xf;
  d.gm_lp_stat_ovr = ovr;
  d.gm_lp_stat_wrong = wrong;
  d.gm_tpf_stat_hint = 0;
  d.gm_tpf_stat_hinted_fill = 0;
  d.gm_tpf_stat_drop = 0;
  d.gm_ifu_psel = 1;
  d.gm_ifu_penable = 0;
  d.eval();
  tick();
  d.gm_ifu_penable = 1;
  d.eval();
  uint32_t data = d.gm_ifu_prdata;
  tick();
  d.gm_ifu_psel = 0;
  d.gm_ifu_penable = 0;
  d.gm_lp_stat_ovr = 0;
  d.gm_lp_stat_wrong = 0;
  d.eval();
  return data;
}

// the loop counters stop at the top and a write restarts them from the slots of its cycle
bool Bench::saturate() {
  auto& d = *dut_;
  d.gm_ifu_ser_valid = 0;
  d.gm_iag_rdr_valid = 0;
  d.gm_iag_ser_accept = 0;
  d.gm_lp_stat_ovr = 0;
  d.gm_lp_stat_wrong = 0;
  d.gm_tpf_stat_hint = 0;
  d.gm_tpf_stat_hinted_fill = 0;
  d.gm_tpf_stat_drop = 0;
  reset();
  d.rootp->gm_cfg__DOT__u_loop_overrides__DOT__gm_stat_count_q = 0xfffffffdu;
  d.rootp->gm_cfg__DOT__u_loop_wrong__DOT__gm_stat_count_q = 0xfffffffeu;
  d.rst_n = 1;
  d.eval();
  // two cycles of an access: overrides take two and two steps, wrong ones one and two
  uint32_t got = apb(0x030, false, 0, 3, 1);
  if (got != 0xffffffffu) return fail("loop overrides at the top", got, 0xffffffffu);
  got = apb(0x034, false, 0, 3, 3);
  if (got != 0xffffffffu) return fail("loop wrong at the top", got, 0xffffffffu);
  got = apb(0x030, false, 0, 0, 0);
  if (got != 0xffffffffu) return fail("loop overrides held at the top", got, 0xffffffffu);
  // the write cycle's own slots are kept, and the setup cycle's are lost with the old count
  apb(0x030, true, 0x1234, 1, 0);
  got = apb(0x030, false, 0, 0, 0);
  if (got != 1) return fail("loop overrides after a write", got, 1);
  apb(0x034, true, 0, 0, 0);
  got = apb(0x034, false, 0, 0, 0);
  if (got != 0) return fail("loop wrong after a write", got, 0);
  return true;
}

bool Bench::run(int cycles) {
  auto& d = *dut_;
  d.clk = 0;
  d.rst_n = 0;
  d.eval();
  for (int i = 0; i < 3; ++i) {
    tick();
    if (d.gm_ifu_pready) return fail("pready in reset", 1, 0);
  }
  d.rst_n = 1;
  d.eval();

  // apb master state
  int phase = 0;
  uint32_t addr = 0, wdata = 0, strb = 0;
  bool write = false;

  // serializing commit in flight
  bool ser_q = false;
  Commit ser{};
  bool run_valid = false, run_armed = false;
  int run_start = 0;
  int fire_at = -1;

  for (cycle_ = 0; cycle_ < cycles; ++cycle_) {
    // apb
    if (phase == 0 && rng_() % 3 == 0) {
      static const uint32_t kAddrs[] = {0x000, 0x004, 0x008, 0x00c, 0x010, 0x014, 0x018,
                                        0x01c, 0x020, 0x024, 0x028, 0x02c, 0x030, 0x034,
                                        0x038, 0x03c, 0x040, 0x044, 0x0fc, 0x002, 0x000, 0x004, 0x008, 0x030,
                                        0x034};
      addr = kAddrs[rng_() % (sizeof kAddrs / sizeof kAddrs[0])];
      write = rng_() % 2;
      wdata = static_cast<uint32_t>(rng_());
      strb = rng_() % 4 ? 0xf : static_cast<uint32_t>(rng_() % 16);
      phase = 1;
    } else if (phase == 1) {
      phase = 2;
    } else if (phase == 2) {
      phase = 0;
    }
    d.gm_ifu_psel = phase != 0;
    d.gm_ifu_penable = phase == 2;
    d.gm_ifu_pwrite = write;
    d.gm_ifu_paddr = addr;
    d.gm_ifu_pwdata = wdata;
    d.gm_ifu_pstrb = strb;
    d.gm_ifu_pprot = 0;

    // commit port
    Commit c{};
    bool ser_valid = rng_() % 23 == 0;
    if (ser_valid) {
      static const int kSatp[] = {0, 8, 9, 8, 9, 10};
      static const int kPriv[] = {0, 1, 3, 1};
      c.idx = static_cast<int>(rng_() % 32);
      c.off = static_cast<int>(rng_() % 16);
      c.pc = rng_();
      c.priv = kPriv[rng_() % 4];
      c.satp = kSatp[rng_() % 6];
      c.asid = static_cast<uint32_t>(rng_() & 0xffff);
      c.cmd = static_cast<int>(rng_() % 3);
      c.addr_valid = static_cast<int>(rng_() % 2);
      c.asid_valid = static_cast<int>(rng_() % 2);
      c.addr = rng_();
      c.sasid = static_cast<uint32_t>(rng_() & 0xffff);
    }
    d.gm_ifu_ser_valid = ser_valid;
    d.gm_ifu_ser_ftq_idx = c.idx;
    d.gm_ifu_ser_offset = c.off;
    d.gm_ifu_ser_pc = c.pc;
    d.gm_ifu_ser_priv = c.priv;
    d.gm_ifu_ser_satp_mode = c.satp;
    d.gm_ifu_ser_asid = c.asid;
    d.gm_ifu_ser_cmd = c.cmd;
    d.gm_ifu_ser_sfence_addr_valid = c.addr_valid;
    d.gm_ifu_ser_sfence_asid_valid = c.asid_valid;
    d.gm_ifu_ser_sfence_addr = c.addr;
    d.gm_ifu_ser_sfence_asid = c.sasid;

    // final selection: accept the request or let an older redirect win
    bool accept = ser_q && rng_() % 4 != 0;
    bool other = !accept && rng_() % 40 == 0;
    d.gm_iag_ser_accept = accept;
    d.gm_iag_rdr_valid = accept || other;
    d.gm_iag_rdr_kind = accept ? kSerial : kMispred;

    // events
    bool drop = rng_() % 7 == 0;
    bool mf = rng_() % 11 == 0;
    bool fire = rng_() % 3 == 0 || (fire_at >= 0 && cycle_ >= fire_at);
    uint32_t lp_ovr = static_cast<uint32_t>(rng_() % 4);
    uint32_t lp_wrong = static_cast<uint32_t>(rng_() % 4) & lp_ovr;
    d.gm_ghm_trn_drop = drop;
    d.gm_lp_stat_ovr = lp_ovr;
    d.gm_lp_stat_wrong = lp_wrong;
    bool tpf_hint = rng_() % 5 == 0;
    bool tpf_hinted = rng_() % 9 == 0;
    bool tpf_drop = rng_() % 13 == 0;
    d.gm_tpf_stat_hint = tpf_hint;
    d.gm_tpf_stat_hinted_fill = tpf_hinted;
    d.gm_tpf_stat_drop = tpf_drop;
    d.gm_align_mf_valid = mf;
    d.gm_icache_fetch_fire_f0 = fire;
    d.gm_icache_fetch_pc_f0 = rng_() & ((1ull << 56) - 1);
    d.eval();

    // outputs of this cycle
    if (!d.gm_ifu_pready) return fail("pready", 0, 1);
    if (d.gm_cfg_ser_req != ser_q) return fail("ser_req", d.gm_cfg_ser_req, ser_q);
    bool serial = accept;
    uint32_t new_owner = (static_cast<uint32_t>(ser.priv) << 4) | m_.ctx;
    bool owner_change = new_owner != m_.owner();
    bool policy_change = ((m_.ctrl ^ m_.act_ctrl) >> 8) & 1;
    if (serial && policy_change && !(d.gm_cfg_flush & kFlushLp))
      return fail("policy change without a loop flush", d.gm_cfg_flush, kFlushLp);
    if (ser_q) {
      if (d.gm_cfg_ser_ftq_idx != static_cast<uint32_t>(ser.idx)) return fail("ser idx", d.gm_cfg_ser_ftq_idx, ser.idx);
      if (d.gm_cfg_ser_offset != static_cast<uint32_t>(ser.off)) return fail("ser offset", d.gm_cfg_ser_offset, ser.off);
      if (d.gm_cfg_ser_pc != ser.pc) return fail("ser pc", d.gm_cfg_ser_pc, ser.pc);
      bool cold = owner_change || m_.ctrl != m_.act_ctrl || m_.flush;
      if (d.gm_cfg_ser_cold != cold) return fail("cold", d.gm_cfg_ser_cold, cold);
    }
    uint32_t flush = 0;
    if (serial) {
      flush = m_.flush | (owner_change ? (kFlushHist | kFlushRas) : 0) |
              (policy_change ? kPolicyFlush : 0);
    }
    if (d.gm_cfg_flush != flush) return fail("flush", d.gm_cfg_flush, flush);
    bool fencei = serial && (ser.cmd == kFencei || (m_.flush & kFlushIc));
    bool sfence = serial && ser.cmd == kSfence;
    if (d.gm_cfg_fencei != fencei) return fail("fencei", d.gm_cfg_fencei, fencei);
    if (d.gm_cfg_sfence != sfence) return fail("sfence", d.gm_cfg_sfence, sfence);
    if (sfence) {
      uint64_t vpn = (ser.addr >> 12) & ((1ull << 36) - 1);
      if (d.gm_cfg_sfence_vpn != vpn) return fail("sfence vpn", d.gm_cfg_sfence_vpn, vpn);
      if (d.gm_cfg_sfence_asid != ser.sasid) return fail("sfence asid", d.gm_cfg_sfence_asid, ser.sasid);
      if (d.gm_cfg_sfence_addr_valid != ser.addr_valid) return fail("sfence addr valid", d.gm_cfg_sfence_addr_valid, ser.addr_valid);
      if (d.gm_cfg_sfence_asid_valid != ser.asid_valid) return fail("sfence asid valid", d.gm_cfg_sfence_asid_valid, ser.asid_valid);
    }
    if (d.gm_cfg_enable != (m_.act_ctrl & 0x7f)) return fail("enable", d.gm_cfg_enable, m_.act_ctrl & 0x7f);
    if (d.gm_cfg_pf_en != ((m_.act_ctrl >> 7) & 1)) return fail("pf_en", d.gm_cfg_pf_en, (m_.act_ctrl >> 7) & 1);
    if (d.gm_cfg_policy != ((m_.act_ctrl >> 8) & 1)) return fail("policy", d.gm_cfg_policy, (m_.act_ctrl >> 8) & 1);
    if (d.gm_cfg_part_en != ((m_.act_ctrl >> 9) & 1)) return fail("part_en", d.gm_cfg_part_en, (m_.act_ctrl >> 9) & 1);
    if (d.gm_cfg_lp_en != ((m_.act_ctrl >> 10) & 1)) return fail("lp_en", d.gm_cfg_lp_en, (m_.act_ctrl >> 10) & 1);
    if (d.gm_cfg_tpf_en != ((m_.act_ctrl >> 11) & 1)) return fail("tpf_en", d.gm_cfg_tpf_en, (m_.act_ctrl >> 11) & 1);
    bool part_change = ((m_.ctrl ^ m_.act_ctrl) >> 9) & 1;
    bool tpf_end = serial && (owner_change || part_change);
    if (d.gm_cfg_tpf_end != tpf_end) return fail("tpf_end", d.gm_cfg_tpf_end, tpf_end);
    if (d.gm_cfg_owner != m_.owner()) return fail("owner", d.gm_cfg_owner, m_.owner());
    if (d.gm_cfg_priv != m_.act_priv) return fail("priv", d.gm_cfg_priv, m_.act_priv);
    if (d.gm_cfg_mode != m_.mode()) return fail("mode", d.gm_cfg_mode, m_.mode());
    if (d.gm_cfg_ser_load != serial) return fail("mode load", d.gm_cfg_ser_load, serial);
    if (serial) {
      uint32_t priv = static_cast<uint32_t>(ser.priv);
      uint32_t mode = priv == 3 ? 0 : satp_mode(ser.satp, m_.act_satp);
      if (d.gm_cfg_ser_priv != priv) return fail("loaded priv", d.gm_cfg_ser_priv, priv);
      if (d.gm_cfg_ser_mode != mode) return fail("loaded mode", d.gm_cfg_ser_mode, mode);
      if (d.gm_cfg_ser_asid != ser.asid) return fail("loaded asid", d.gm_cfg_ser_asid, ser.asid);
    }

    bool access = phase == 2;
    if (access) {
      bool err;
      uint32_t want = read_model(addr, err);
      // a loop counter read includes the slots counted in its own access cycle
      if (addr == 0x030) want = add_sat(want, bits(lp_ovr));
      if (addr == 0x034) want = add_sat(want, bits(lp_wrong));
      if (d.gm_ifu_pslverr != err) return fail("pslverr", d.gm_ifu_pslverr, err);
      if (!write && d.gm_ifu_prdata != want) return fail("prdata", d.gm_ifu_prdata, want);
    } else if (d.gm_ifu_pslverr) {
      return fail("pslverr outside access", 1, 0);
    }

    // model update at the edge
    uint32_t bytes = 0;
    for (int b = 0; b < 4; ++b)
      if ((strb >> b) & 1) bytes |= 0xffu << (8 * b);
    bool wr = access && write && !(addr & 3) && addr <= kLastReg;
    Model next = m_;
    if (wr && addr == 0x000) next.ctrl = ((m_.ctrl & ~bytes) | (wdata & bytes)) & kCtrlMask;
    if (wr && addr == 0x004) next.ctx = ((m_.ctx & ~bytes) | (wdata & bytes)) & 0xf;
    next.flush = (serial ? 0 : m_.flush) | ((wr && addr == 0x008) ? (wdata & bytes & kFlushMask) : 0);
    if (serial) {
      next.act_ctrl = m_.ctrl;
      next.act_ctx = m_.ctx;
      next.act_priv = static_cast<uint32_t>(ser.priv);
      next.act_satp = satp_mode(ser.satp, m_.act_satp);
      next.act_asid = ser.asid;
    }
    if (wr && addr == 0x018)
      next.drops = drop;
    else if (drop && m_.drops != 0xffffffffu)
      ++next.drops;
    if (wr && addr == 0x01c)
      next.reconfigs = accept;
    else if (accept)
      ++next.reconfigs;
    if (wr && addr == 0x024)
      next.misfetches = mf;
    else if (mf && m_.misfetches != 0xffffffffu)
      ++next.misfetches;
    next.loop_ovr = (wr && addr == 0x030) ? bits(lp_ovr) : add_sat(m_.loop_ovr, bits(lp_ovr));
    next.loop_wrong =
        (wr && addr == 0x034) ? bits(lp_wrong) : add_sat(m_.loop_wrong, bits(lp_wrong));
    next.tpf_hints = (wr && addr == 0x038) ? tpf_hint : add_sat(m_.tpf_hints, tpf_hint);
    next.tpf_hinted = (wr && addr == 0x03c) ? tpf_hinted : add_sat(m_.tpf_hinted, tpf_hinted);
    next.tpf_drops = (wr && addr == 0x040) ? tpf_drop : add_sat(m_.tpf_drops, tpf_drop);

    // restart time: from arrival on the port to the first fetch from the cycle the commit is applied
    if (ser_valid) {
      run_valid = true;
      run_armed = false;
      run_start = cycle_;
    } else if (run_valid) {
      if (ser_q && !accept) {
        run_valid = false;
      } else if (accept && !fire) {
        run_armed = true;
        fire_at = cycle_ + 1 + static_cast<int>(rng_() % 30);
      } else if ((accept || run_armed) && fire) {
        next.reconf_cycles = static_cast<uint32_t>(cycle_ - run_start);
        run_valid = false;
        run_armed = false;
        fire_at = -1;
      }
    }
    m_ = next;
    ser_q = ser_valid;
    if (ser_valid) ser = c;

    tick();
  }
  return true;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  int passed = 0, failed = 0;
  for (uint64_t seed = 1; seed <= 6; ++seed) {
    Bench bench(seed);
    bool ok = bench.run(50000);
    printf("seed %llu: %s%s%s\n", (unsigned long long)seed, ok ? "pass" : "FAIL", ok ? "" : ": ",
           bench.error.c_str());
    (ok ? passed : failed)++;
  }
  {
    Bench bench(7);
    bool ok = bench.saturate();
    printf("loop counter saturation: %s%s%s\n", ok ? "pass" : "FAIL", ok ? "" : ": ",
           bench.error.c_str());
    (ok ? passed : failed)++;
  }
  printf("unit-cfg: %d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
