#include <verilated.h>

#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vgm_cbp_unit_top.h"
#include "gm_cbp_model.h"

namespace {

constexpr unsigned kTypeCond = 0;
constexpr unsigned kTypeJump = 1;
constexpr unsigned kRdrMispred = 1;

template <typename W>
void set_bits(W& w, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; ++i) {
    int b = lsb + i;
    uint32_t m = 1u << (b % 32);
    if ((value >> i) & 1) w[b / 32] |= m;
    else w[b / 32] &= ~m;
  }
}

template <typename W>
void clear_words(W& w, int bits) {
  for (int i = 0; i < (bits + 31) / 32; ++i) w[i] = 0;
}

enum Behaviour { kAlways, kNever, kBiased, kPeriodic, kCorrelated, kRandom, kBehaviours };

struct Branch {
  Behaviour kind = kAlways;
  unsigned period = 2;
  unsigned count = 0;
  unsigned pattern = 0;
};

struct Block {
  uint64_t pc = 0;
  bool cond0 = false;
  unsigned type1 = 0;
  bool slot1 = false;
  Branch br[2];
  int fall = 0;
  int target0 = 0;
  int target1 = 0;
  uint32_t dinfo = 0;
};

struct TestSpec {
  std::string name;
  uint32_t seed;
  int cycles;
  int blocks;
  double hold;
  double idle;
  double restore;
  double cold;
  int commit_min;
  int commit_max;
  bool toggle_config;
  int behaviours;
  double max_late_stall;
  bool successors = false;
  double reset = 0.0;
  double forge = 0.0;
  bool compact = false;
  double newest = 0.0;
  bool owner_swap = false;
};

struct Position {
  long index;
  int block;
  std::vector<uint32_t> rtl_snap;
  gm::CbpSnap model_snap;
  std::deque<uint8_t> hist;
  bool have_snap = false;
};

struct Issued {
  uint64_t pc = 0;
  std::array<gm::CbpFold, gm::kTables> fold{};
  uint64_t writes = 0;
  long cold_count = 0;
};

struct Pending {
  long position;
  long commit_at;
  gm::CbpRecord rec;
  gm::CbpRecord plain_rec;
  std::vector<uint32_t> meta_bits;
};

class Bench {
 public:
  explicit Bench(const TestSpec& spec)
      : spec_(spec), rng_(spec.seed), context_(new VerilatedContext), model_(true), plain_(false) {
    context_->fatalOnError(false);
    context_->randReset(2);
    context_->randSeed(int(spec.seed));
    dut_.reset(new Vgm_cbp_unit_top(context_.get()));
  }

  bool run();

 private:
  TestSpec spec_;
  std::mt19937 rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vgm_cbp_unit_top> dut_;
  gm::CbpModel model_;
  gm::CbpModel plain_;
  std::vector<Block> prog_;
  std::deque<uint8_t> hist_;
  std::deque<Position> window_;
  std::deque<Pending> pending_;
  std::deque<Pending> queue_;
  gm::CbpConfig cfg_;
  long pos_ = 0;
  int cur_ = 0;
  long cycle_ = 0;
  long errors_ = 0;
  long mispredicts_ = 0;
  long branches_ = 0;
  long late_mispredicts_ = 0;
  long plain_mispredicts_ = 0;
  long late_plain_mispredicts_ = 0;
  long late_branches_ = 0;
  long watch_branches_ = 0;
  long watch_mispredicts_ = 0;
  long restores_ = 0;
  long colds_ = 0;
  long stalls_ = 0;
  long late_stalls_ = 0;
  long trained_ = 0;
  long resets_ = 0;
  long functional_checks_ = 0;
  std::map<long, Issued> issued_;

  double uniform() { return std::uniform_real_distribution<double>(0, 1)(rng_); }
  int pick(int n) { return std::uniform_int_distribution<int>(0, n - 1)(rng_); }

  void build_program();
  void build_successors();
  bool outcome(Branch& b);
  std::array<gm::CbpFold, gm::kTables> folds() const;
  void tick(gm::CbpInputs& in);
  bool compare(const gm::CbpInputs& in, bool settled);
};

void Bench::build_program() {
  prog_.resize(spec_.blocks);
  if (spec_.successors) {
    build_successors();
    return;
  }
  for (auto& b : prog_) {
    uint64_t base = 0x80000000ull + (uint64_t(pick(spec_.compact ? 64 : 1 << 16)) << 6);
    b.pc = base + 2 * pick(16);
    unsigned room = 15 - ((b.pc >> 1) & 15) + 1;
    b.cond0 = uniform() < 0.6;
    b.slot1 = uniform() < 0.8;
    b.type1 = uniform() < 0.7 ? kTypeCond : kTypeJump;
    for (auto& br : b.br) {
      br.kind = Behaviour(pick(spec_.behaviours));
      br.period = 2 + pick(7);
      br.pattern = unsigned(rng_());
    }
    unsigned off0 = 0;
    unsigned off1 = room > 2 ? room - 1 : 1;
    uint32_t slot0 = b.cond0 ? ((1u << 7) | (kTypeCond << 4) | off0) : 0;
    uint32_t slot1 = b.slot1 ? ((1u << 7) | (b.type1 << 4) | (off1 & 15)) : 0;
    b.dinfo = slot0 | (slot1 << 8) | (((room - 1) & 15) << 16);
  }
  // a ring of fallthroughs with taken exits to random blocks keeps the walk spread out
  for (int i = 0; i < spec_.blocks; ++i) {
    prog_[i].fall = (i + 1) % spec_.blocks;
    prog_[i].target0 = pick(spec_.blocks);
    prog_[i].target1 = pick(spec_.blocks);
  }
}

// a random branch in A leads to P or Q, whose own branches always and never go
void Bench::build_successors() {
  for (auto& b : prog_) {
    b = Block{};
    b.pc = 0x80000000ull + (uint64_t(pick(1 << 16)) << 6);
  }
  while (gm::CbpModel::cur_bit(prog_[1].pc) == gm::CbpModel::cur_bit(prog_[2].pc)) {
    prog_[2].pc += 8;
  }
  const uint32_t cond0 = (1u << 7) | (kTypeCond << 4);
  const uint32_t jump1 = ((1u << 7) | (kTypeJump << 4) | 3) << 8;
  for (int i = 0; i < 3; ++i) {
    prog_[i].cond0 = true;
    prog_[i].dinfo = cond0 | (15u << 16);
  }
  prog_[0].br[0].kind = kRandom;
  prog_[0].target0 = 1;
  prog_[0].fall = 2;
  prog_[1].br[0].kind = kAlways;
  prog_[2].br[0].kind = kNever;
  prog_[1].target0 = prog_[1].fall = 3;
  prog_[2].target0 = prog_[2].fall = 3;
  for (int i = 3; i < spec_.blocks; ++i) {
    prog_[i].slot1 = true;
    prog_[i].type1 = kTypeJump;
    prog_[i].dinfo = jump1 | (15u << 16);
    prog_[i].target1 = i + 1 < spec_.blocks ? i + 1 : 0;
    prog_[i].fall = prog_[i].target1;
  }
}

bool Bench::outcome(Branch& b) {
  bool t = false;
  switch (b.kind) {
    case kAlways: t = true; break;
    case kNever: t = false; break;
    case kBiased: t = uniform() < 0.9; break;
    case kPeriodic: t = (b.pattern >> (b.count % b.period)) & 1; break;
    case kCorrelated: t = (hist_.size() > 3) ? (hist_[1] ^ hist_[3]) : false; break;
    default: t = uniform() < 0.5;
  }
  ++b.count;
  // the second owner runs the same code with every outcome inverted
  if (spec_.owner_swap && (cfg_.owner & 1)) t = !t;
  return t;
}

std::array<gm::CbpFold, gm::kTables> Bench::folds() const { return gm::cbp_fold_history(hist_); }

bool Bench::compare(const gm::CbpInputs& in, bool settled) {
  gm::CbpOutputs exp = model_.eval(in);
  bool ok = true;
  unsigned taken = dut_->gm_cbp_taken_p0;
  if (taken != exp.taken) ok = false;
  if (bool(dut_->gm_cbp_stall_p0) != exp.stall) ok = false;
  if (bool(dut_->gm_cbp_trn_ready) != exp.trn_ready) ok = false;
  auto words = exp.meta.pack();
  for (int i = 0; i < gm::kMetaWords; ++i) {
    if (dut_->gm_cbp_meta_p0[i] != words[i]) ok = false;
  }
  if (!ok && errors_ < 5) {
    gm::CbpMeta got = gm::CbpMeta::unpack(&dut_->gm_cbp_meta_p0[0]);
    std::printf("  %s cycle %ld: taken %u/%u stall %d/%d ready %d/%d meta prov %u/%u alt %u/%u "
                "pctr %o/%o bctr %x/%x\n",
                spec_.name.c_str(), cycle_, taken, exp.taken, dut_->gm_cbp_stall_p0, exp.stall,
                dut_->gm_cbp_trn_ready, exp.trn_ready, got.prov, exp.meta.prov, got.alt,
                exp.meta.alt, got.pctr, exp.meta.pctr, got.bctr, exp.meta.bctr);
  }
  if (!ok) ++errors_;

  // the pipelined lookup equals a direct lookup by B(k-4), its history and the in-flight pcs
  if (settled && exp.meta.valid) {
    bool have = true;
    for (long q = pos_ - 4; q < pos_; ++q) have = have && issued_.count(q);
    if (have) {
      const Issued& base = issued_[pos_ - 4];
      if (base.writes == model_.writes() && base.cold_count == colds_ + resets_) {
        const uint64_t fly[4] = {issued_[pos_ - 3].pc, issued_[pos_ - 2].pc, issued_[pos_ - 1].pc,
                                 in.pc};
        gm::CbpMeta direct = model_.predict(base.pc, base.fold, fly, in.cfg);
        ++functional_checks_;
        if (direct.pack() != exp.meta.pack()) {
          if (errors_ < 5) {
            std::printf("  %s cycle %ld: direct lookup differs, prov %u/%u taken %u/%u\n",
                        spec_.name.c_str(), cycle_, direct.prov, exp.meta.prov, direct.taken,
                        exp.meta.taken);
          }
          ++errors_;
          ok = false;
        }
      }
    }
  }
  return ok;
}

void Bench::tick(gm::CbpInputs& in) {
  model_.step(in);
  dut_->clk = 1;
  dut_->eval();
  dut_->clk = 0;
  dut_->eval();
  ++cycle_;

  // a failed assertion counts as a mismatch of this test
  if (context_->gotError()) {
    context_->gotError(false);
    context_->gotFinish(false);
    ++errors_;
  }
}

bool Bench::run() {
  build_program();
  // reset from a random state, with a few clocks while it is held
  dut_->clk = 0;
  dut_->rst_n = 1;
  dut_->eval();
  dut_->rst_n = 0;
  for (int i = 0; i < 3; ++i) {
    dut_->eval();
    dut_->clk = 1;
    dut_->eval();
    dut_->clk = 0;
  }
  dut_->eval();
  dut_->rst_n = 1;
  dut_->eval();
  const int fold_w = int(dut_->gm_unit_fold_w);
  const int tr_bits = int(dut_->gm_unit_tr_w);
  if (int(dut_->gm_unit_meta_w) != gm::kMetaW) {
    std::printf("  %s: metadata width %u, model expects %d\n", spec_.name.c_str(),
                dut_->gm_unit_meta_w, gm::kMetaW);
    return false;
  }

  cfg_.enable = 0x7f;
  cfg_.owner = 0x30;
  int redirect_phase = 0;
  std::vector<uint32_t> restore_bits;
  gm::CbpSnap restore_snap;
  bool snap_taken = false;
  bool newest_step = false;
  long drops = 0;

  for (int c = 0; c < spec_.cycles; ++c) {
    // reset in mid-traffic: nothing may be accepted while it is held
    if (redirect_phase == 0 && uniform() < spec_.reset) {
      int hold_cycles = 1 + pick(3);
      dut_->rst_n = 0;
      dut_->gm_ghm_trn_cbp_valid = !queue_.empty();
      for (int i = 0; i < hold_cycles; ++i) {
        dut_->eval();
        if (dut_->gm_cbp_trn_ready || dut_->gm_cbp_stall_p0 || dut_->gm_cbp_taken_p0) {
          if (errors_ < 5) std::printf("  %s cycle %ld: outputs active in reset\n", spec_.name.c_str(), cycle_);
          ++errors_;
        }
        dut_->clk = 1;
        dut_->eval();
        dut_->clk = 0;
        dut_->eval();
        ++cycle_;
      }
      dut_->rst_n = 1;
      dut_->eval();
      model_.reset();
      window_.clear();
      snap_taken = false;
      ++resets_;
    }

    gm::CbpInputs in;
    in.cfg = cfg_;
    in.valid = true;
    in.pc = prog_[cur_].pc;
    in.fold = folds();
    in.urgent = queue_.size() > 8;

    // snapshot of the position in the register, first cycle only
    if (!snap_taken && redirect_phase == 0) {
      Position p;
      p.index = pos_;
      p.block = cur_;
      p.rtl_snap.assign(dut_->gm_cbp_snap_p0.data(),
                        dut_->gm_cbp_snap_p0.data() + (dut_->gm_unit_snap_w + 31) / 32);
      p.model_snap = model_.snapshot();
      p.hist = hist_;
      p.have_snap = true;
      window_.push_back(p);
      while (window_.size() > 8) window_.pop_front();
      snap_taken = true;
    }

    // commits into the training queue
    while (!pending_.empty() && pending_.front().commit_at <= cycle_) {
      plain_.train_now(pending_.front().plain_rec, cfg_);
      if (queue_.size() < 16) queue_.push_back(pending_.front());
      else ++drops;
      pending_.pop_front();
    }

    // redirect in r, restore in r+1
    bool restore_now = false;
    if (redirect_phase == 2) {
      restore_now = true;
      in.restore = true;
      in.live = newest_step;
      in.restore_snap = restore_snap;
    }
    bool start_restore = false;
    bool start_cold = false;
    if (redirect_phase == 0 && window_.size() >= 3 && uniform() < spec_.restore) start_restore = true;
    else if (redirect_phase == 0 && uniform() < spec_.cold) start_cold = true;

    if (start_cold) {
      in.rdr_valid = true;
      in.rdr_kind = gm::kRdrSerial;
      in.rdr_cold = true;
      if (spec_.toggle_config) {
        if (uniform() < 0.3) in.flush |= 1u << gm::kFlTage;
        if (uniform() < 0.3) in.flush |= 1u << gm::kFlBim;
      }
    }
    if (start_restore) {
      in.rdr_valid = true;
      in.rdr_kind = kRdrMispred;
    }

    // the target is chosen now, because its read stages are presented again in this cycle
    bool pick_newest = false;
    int pick_back = 0;
    if (start_restore) {
      pick_newest = uniform() < spec_.newest;
      if (!pick_newest) pick_back = 1 + pick(std::min<int>(4, int(window_.size()) - 1));
    }

    if (start_restore && !pick_newest) {
      in.ahead = true;
      in.ahead_snap = window_[window_.size() - pick_back].model_snap;
    }

    // training record on offer
    in.trn_valid = !queue_.empty();
    if (in.trn_valid) in.rec = queue_.front().rec;
    dut_->gm_ghm_trn_cbp_valid = in.trn_valid;
    clear_words(dut_->gm_ghm_trn_cbp_rec, tr_bits);
    if (in.trn_valid) {
      const Pending& p = queue_.front();
      set_bits(dut_->gm_ghm_trn_cbp_rec, int(dut_->gm_unit_tr_owner_lsb), 6, p.rec.owner);
      set_bits(dut_->gm_ghm_trn_cbp_rec, int(dut_->gm_unit_tr_pdi_lsb), 21, p.rec.pdi);
      set_bits(dut_->gm_ghm_trn_cbp_rec, int(dut_->gm_unit_tr_pdiv_bit), 1, p.rec.pdiv);
      set_bits(dut_->gm_ghm_trn_cbp_rec, int(dut_->gm_unit_tr_rvalid_lsb), 2, p.rec.rvalid);
      set_bits(dut_->gm_ghm_trn_cbp_rec, int(dut_->gm_unit_tr_rtaken_lsb), 2, p.rec.rtaken);
      for (int i = 0; i < gm::kMetaW; ++i) {
        set_bits(dut_->gm_ghm_trn_cbp_rec, int(dut_->gm_unit_tr_cbpm_lsb) + i, 1,
                 (p.meta_bits[i / 32] >> (i % 32)) & 1);
      }
    }

    // drive the inputs
    dut_->gm_iag_valid_p0 = in.valid;
    dut_->gm_iag_pc_p0 = in.pc;
    dut_->gm_iag_rdr_valid = in.rdr_valid;
    dut_->gm_iag_rdr_kind = in.rdr_kind;
    dut_->gm_iag_rdr_cold = in.rdr_cold;
    dut_->gm_cfg_enable = in.cfg.enable;
    dut_->gm_cfg_flush = in.flush;
    dut_->gm_cfg_part_en = in.cfg.part_en;
    dut_->gm_cfg_owner = in.cfg.owner;
    for (int t = 0; t < gm::kTables; ++t) {
      uint64_t f = in.fold[t].idx | (uint64_t(in.fold[t].tag1) << 10) |
                   (uint64_t(in.fold[t].tag2) << 22);
      set_bits(dut_->gm_ghm_fold, t * fold_w, fold_w, f);
    }
    dut_->gm_iag_restore_p0 = in.restore;
    dut_->gm_iag_ahead_p0 = in.ahead;
    clear_words(dut_->gm_iag_ahead_snap, int(dut_->gm_unit_snap_w));
    if (in.ahead) {
      const std::vector<uint32_t>& ahead = window_[window_.size() - pick_back].rtl_snap;
      for (size_t i = 0; i < ahead.size(); ++i) dut_->gm_iag_ahead_snap[i] = ahead[i];
    }
    dut_->gm_iag_ftq_idx_p0 = unsigned(pos_) & 31u;
    dut_->gm_iag_rdr_ftq_idx = unsigned(in.live ? pos_ : pos_ - 1) & 31u;
    clear_words(dut_->gm_iag_restore_cbp, int(dut_->gm_unit_snap_w));
    if (in.restore) {
      for (size_t i = 0; i < restore_bits.size(); ++i) dut_->gm_iag_restore_cbp[i] = restore_bits[i];
    }
    dut_->gm_ghm_trn_urgent = in.urgent;
    dut_->gm_iag_adv_p0 = 0;
    dut_->eval();

    compare(in, redirect_phase == 0);
    bool stall = dut_->gm_cbp_stall_p0;
    if (stall) ++stalls_;
    if (stall && c >= spec_.cycles / 2) ++late_stalls_;

    // advance decision
    bool hold = uniform() < spec_.hold;
    bool adv = in.valid && !stall && !hold && redirect_phase == 0 && !start_restore && !start_cold;
    if (uniform() < spec_.idle) {
      adv = false;
    }
    in.adv = adv;
    dut_->gm_iag_adv_p0 = adv;
    dut_->eval();

    bool pop = in.trn_valid && dut_->gm_cbp_trn_ready;
    if (pop) ++trained_;

    // outcome of the block in the register
    if (adv) {
      Issued& is = issued_[pos_];
      is.pc = in.pc;
      is.fold = in.fold;
      is.writes = model_.writes();
      is.cold_count = colds_ + resets_;
      issued_.erase(issued_.begin(), issued_.lower_bound(pos_ - 16));
      Block& b = prog_[cur_];
      unsigned rvalid = 0, rtaken = 0;
      int next = b.fall;
      unsigned bitsin = 0, nbits = 0;
      bool exit0 = false;
      if (b.cond0) {
        rvalid |= 1;
        exit0 = outcome(b.br[0]);
        rtaken |= exit0;
        bitsin |= unsigned(exit0) << nbits++;
        if (exit0) next = b.target0;
      }
      if (!exit0 && b.slot1) {
        rvalid |= 2;
        bool t1 = b.type1 == kTypeCond ? outcome(b.br[1]) : true;
        rtaken |= unsigned(t1) << 1;
        if (b.type1 == kTypeCond) bitsin |= unsigned(t1) << nbits++;
        if (t1) next = b.target1;
      }
      unsigned pred = dut_->gm_cbp_taken_p0;
      bool meta_valid = dut_->gm_cbp_meta_p0[0] & 1;
      gm::CbpMeta plain = plain_.predict_plain(in.pc, in.fold, cfg_);
      for (int s = 0; s < 2; ++s) {
        bool is_cond = s == 0 ? b.cond0 : (b.slot1 && b.type1 == kTypeCond);
        if (is_cond && ((rvalid >> s) & 1) && meta_valid) {
          ++branches_;
          bool wrong = ((pred >> s) & 1) != ((rtaken >> s) & 1);
          bool plain_wrong = ((plain.taken >> s) & 1) != ((rtaken >> s) & 1);
          if (wrong) ++mispredicts_;
          if (plain_wrong) ++plain_mispredicts_;
          if (plain_wrong && c >= spec_.cycles / 2) ++late_plain_mispredicts_;
          if (spec_.successors && (cur_ == 1 || cur_ == 2) && c >= spec_.cycles / 2) {
            ++watch_branches_;
            if (wrong) ++watch_mispredicts_;
          }
          if (c >= spec_.cycles / 2) {
            ++late_branches_;
            if (wrong) ++late_mispredicts_;
          }
        }
      }
      Pending p;
      p.position = pos_;
      p.commit_at = std::max<long>(pending_.empty() ? 0 : pending_.back().commit_at,
                                   cycle_ + spec_.commit_min + pick(spec_.commit_max - spec_.commit_min + 1));
      p.rec.owner = cfg_.owner;
      p.rec.pdi = b.dinfo;
      p.rec.pdiv = true;
      p.rec.rvalid = rvalid;
      p.rec.rtaken = rtaken;
      p.meta_bits.assign(dut_->gm_cbp_meta_p0.data(), dut_->gm_cbp_meta_p0.data() + gm::kMetaWords);
      p.rec.meta = gm::CbpMeta::unpack(p.meta_bits.data());

      // a forged record claims a bimodal miss with every longer entry useful, so allocation
      // fails, useful counters are decremented and aging comes due
      if (p.rec.meta.valid && uniform() < spec_.forge) {
        p.rec.meta.prov = 0;
        p.rec.meta.alt = 0;
        p.rec.meta.taken = ~rtaken & 3;
        for (auto& t : p.rec.meta.t) t.u = 1;
        auto words = p.rec.meta.pack();
        p.meta_bits.assign(words.begin(), words.end());
      }
      p.plain_rec = p.rec;
      p.plain_rec.meta = plain;
      pending_.push_back(p);
      for (unsigned i = 0; i < nbits; ++i) {
        hist_.push_front((bitsin >> i) & 1);
      }
      while (hist_.size() > 600) hist_.pop_back();
      cur_ = next;
      ++pos_;
      snap_taken = false;
    }

    tick(in);
    if (pop) queue_.pop_front();

    // redirect bookkeeping for the next cycle
    if (redirect_phase == 2) {
      redirect_phase = 0;
      snap_taken = false;
    }

    // the block in the register leaves with its corrected outcome, and X follows it
    if (restore_now && newest_step) {
      Issued& is = issued_[pos_];
      is.pc = in.pc;
      is.fold = in.fold;
      is.writes = model_.writes();
      is.cold_count = colds_ + resets_;
      int nbits = pick(3);
      for (int i = 0; i < nbits; ++i) hist_.push_front(uint8_t(pick(2)));
      while (hist_.size() > 600) hist_.pop_back();
      cur_ = pick(spec_.blocks);
      ++pos_;
      newest_step = false;
    }

    // a redirect of the block still in the register, whose row was never written
    if (start_restore && pick_newest) {
      restore_bits.assign(dut_->gm_cbp_snap_p0.data(),
                          dut_->gm_cbp_snap_p0.data() + (dut_->gm_unit_snap_w + 31) / 32);
      restore_snap = model_.snapshot();
      newest_step = true;
      redirect_phase = 2;
      ++restores_;
    } else if (start_restore) {
      const Position& target = window_[window_.size() - pick_back];
      restore_bits = target.rtl_snap;
      restore_snap = target.model_snap;
      hist_ = target.hist;
      long m = target.index - 1;
      while (!pending_.empty() && pending_.back().position > m) pending_.pop_back();
      while (!window_.empty() && window_.back().index >= target.index) window_.pop_back();
      pos_ = target.index;
      cur_ = pick(spec_.blocks);
      redirect_phase = 2;
      ++restores_;
    }
    if (start_cold) {
      // a restore right after a cold restart must bring nothing back
      if (!window_.empty() && uniform() < 0.5) {
        restore_bits = window_.back().rtl_snap;
        restore_snap = window_.back().model_snap;
        redirect_phase = 2;
      }
      // records older than the serializing commit still train, each under its own owner
      if (!spec_.owner_swap) {
        pending_.clear();
        queue_.clear();
      }
      window_.clear();
      cur_ = pick(spec_.blocks);
      snap_taken = false;
      ++colds_;
      if (spec_.owner_swap) {
        cfg_.part_en = uniform() < 0.9;
        cfg_.owner ^= 1u;
      }
      if (spec_.toggle_config) {
        if (uniform() < 0.5) cfg_.part_en = !cfg_.part_en;
        if (uniform() < 0.5) cfg_.owner = (cfg_.owner & 0x30) | unsigned(pick(2));
        cfg_.enable = 0x7c | (uniform() < 0.85 ? 1u : 0u) | (uniform() < 0.85 ? 2u : 0u);
      }
    }
  }

  double rate = branches_ ? double(mispredicts_) / branches_ : 0;
  double late = late_branches_ ? double(late_mispredicts_) / late_branches_ : 0;
  double plain_late = late_branches_ ? double(late_plain_mispredicts_) / late_branches_ : 0;
  std::printf("  %s: %ld cycles, %ld positions, %ld branches, mispredict %.3f (second half %.3f), "
              "%ld restores, %ld cold, %ld resets, %ld stall cycles, %ld records trained, %ld "
              "dropped, %ld direct lookups, %ld mismatches\n",
              spec_.name.c_str(), cycle_, pos_, branches_, rate, late, restores_, colds_, resets_,
              stalls_, trained_, drops, functional_checks_, errors_);
  const gm::CbpModel::Events& events = model_.events();
  std::printf("  %s: training engines: %lu chained on a merged row, %lu unchanged rows not written, "
              "%lu bimodal waits behind a write to the row, %lu waiting operations dropped by a flush, "
              "%lu writes blocked by a flush\n",
              spec_.name.c_str(), static_cast<unsigned long>(events.chained),
              static_cast<unsigned long>(events.skipped), static_cast<unsigned long>(events.row_waits),
              static_cast<unsigned long>(events.flushed_wait),
              static_cast<unsigned long>(events.flushed_write));
  if (spec_.forge > 0.0) {
    std::printf("  %s: %lu useful agings\n", spec_.name.c_str(),
                static_cast<unsigned long>(model_.agings()));
    if (model_.agings() == 0) return false;
  }
  if (spec_.successors) {
    double watch = watch_branches_ ? double(watch_mispredicts_) / watch_branches_ : 1.0;
    std::printf("  %s: successor branches %ld, mispredict %.3f\n", spec_.name.c_str(),
                watch_branches_, watch);
    if (watch > 0.02) return false;
  }
  // the reference sees no flush, reset or configuration change, so it is only shown without them
  if (spec_.cold == 0.0 && spec_.reset == 0.0 && !spec_.toggle_config) {
    std::printf("  %s: model without ahead indexing, mispredict %.3f (second half %.3f)\n",
                spec_.name.c_str(), branches_ ? double(plain_mispredicts_) / branches_ : 0.0,
                plain_late);
  }
  double late_stall = double(late_stalls_) / (spec_.cycles - spec_.cycles / 2);
  if (late_stall > spec_.max_late_stall) {
    std::printf("  %s: stall fraction %.3f in the second half, limit %.3f\n", spec_.name.c_str(),
                late_stall, spec_.max_late_stall);
    return false;
  }
  return errors_ == 0;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  const std::vector<TestSpec> tests = {
      {"successors", 9, 20000, 8, 0.0, 0.0, 0.0, 0.0, 6, 20, false, 1, 1.0, true},
      {"loop", 12, 30000, 40, 0.0, 0.0, 0.0, 0.0, 6, 20, false, 2, 0.01, false, 0.0, 0.0, true},
      {"loop_periodic", 13, 30000, 40, 0.05, 0.0, 0.0, 0.0, 6, 20, false, 4, 1.0, false, 0.0, 0.0, true},
      {"trained", 7, 30000, 48, 0.0, 0.0, 0.0, 0.0, 6, 20, false, 2, 0.01},
      {"periodic", 8, 30000, 48, 0.0, 0.0, 0.0, 0.0, 6, 20, false, 4, 1.0},
      {"steady", 1, 30000, 24, 0.0, 0.0, 0.0, 0.0, 6, 20, false, 6, 1.0},
      {"holds", 2, 30000, 40, 0.2, 0.05, 0.0, 0.0, 6, 30, false, 6, 1.0},
      {"restore", 3, 30000, 40, 0.05, 0.0, 0.05, 0.0, 6, 30, false, 6, 1.0},
      {"urgent", 4, 30000, 64, 0.0, 0.0, 0.01, 0.0, 2, 4, false, 6, 1.0},
      {"reconfig", 5, 30000, 40, 0.05, 0.02, 0.02, 0.002, 6, 30, true, 6, 1.0},
      {"mixed", 6, 60000, 96, 0.1, 0.02, 0.03, 0.001, 2, 40, true, 6, 1.0},
      {"aging", 11, 40000, 24, 0.0, 0.0, 0.0, 0.0, 6, 20, false, 4, 1.0, false, 0.0, 0.3},
      {"resets", 10, 30000, 40, 0.05, 0.01, 0.01, 0.001, 6, 30, false, 4, 1.0, false, 0.001},
      {"newest", 13, 30000, 40, 0.05, 0.0, 0.05, 0.0, 6, 30, false, 6, 1.0, false, 0.0, 0.0, false,
       0.5},
      {"owners", 14, 40000, 24, 0.05, 0.0, 0.01, 0.004, 6, 30, false, 4, 1.0, false, 0.0, 0.0, false,
       0.3, true},
  };
  int passed = 0, failed = 0;
  for (const TestSpec& t : tests) {
    Bench bench(t);
    bool ok = bench.run();
    std::printf("%s %s\n", ok ? "PASS" : "FAIL", t.name.c_str());
    (ok ? passed : failed)++;
  }
  std::printf("unit-cbp: %d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
