#include "gm_tb_lp_rows.h"

#include <algorithm>
#include <cstdio>

#include "gm_tb.h"

namespace gm {

namespace {

constexpr unsigned kMaxDelay = 5;
// the specification's rule: a read includes the slots taken in its own access cycle, and a clear
// leaves the count at them
constexpr unsigned kReadDelay = 0;
constexpr unsigned kClearDelay = 1;
// reads and clears that must meet a pulse in their own cycle and in the cycle before
constexpr unsigned kMinMeetings = 20;
const char *const kNames[2] = {"LOOP_OVERRIDES", "LOOP_WRONG"};
const unsigned kAddresses[2] = {GM_IFU_LOOP_OVERRIDES, GM_IFU_LOOP_WRONG};

unsigned ones(uint64_t value) { return unsigned(__builtin_popcountll(value)); }

}  // namespace

StatusCheck::StatusCheck(Testbench &bench) : bench_(bench) {}

bool StatusCheck::probes() {
  pulse_[0] = Probe("TOP.gm_ifu.u_lp.gm_lp_stat_ovr");
  pulse_[1] = Probe("TOP.gm_ifu.u_lp.gm_lp_stat_wrong");
  take_valid_ = Probe("TOP.gm_ifu.u_lp.gm_ghm_trn_lp_valid");
  take_ready_ = Probe("TOP.gm_ifu.u_lp.gm_lp_trn_ready");
  advance_ = Probe("TOP.gm_ifu.u_lp.gm_iag_lp_adv");
  override_ = Probe("TOP.gm_ifu.u_lp.gm_lp_ovr_p0");
  reach_ = Probe("TOP.gm_ifu.u_lp.gm_iag_lp_reach");
  index_ = Probe("TOP.gm_ifu.u_iag.gm_iag_idx_q");
  stand_override_.assign(bench_.options_.ftq_entries, 0);
  stand_wrong_.assign(bench_.options_.ftq_entries, 0);
  ready_ = true;
  for (const Probe *probe : {&pulse_[0], &pulse_[1], &take_valid_, &take_ready_, &bench_.training_queue_, &advance_,
                             &override_, &reach_, &index_}) {
    if (probe->found()) continue;
    bench_.fail("observation point " + probe->path() + " is missing");
    ready_ = false;
  }
  return ready_;
}

uint64_t StatusCheck::pulses(unsigned reg, int64_t cycle) const {
  const std::vector<uint64_t> &totals = totals_[reg];
  if (cycle < 0 || totals.empty()) return 0;
  if (uint64_t(cycle) >= totals.size()) return totals.back();
  return totals[size_t(cycle)];
}

void StatusCheck::queue(unsigned reg, bool clear) {
  ApbAccess access;
  access.address = kAddresses[reg];
  access.write = clear;
  access.data = 0;
  access.what = kNames[reg];
  access.check = [this, reg, clear](uint32_t value) -> std::string {
    Access done;
    done.cycle = bench_.cycle_;
    done.reg = reg;
    done.clear = clear;
    done.value = value;
    accesses_.push_back(done);
    return "";
  };
  bench_.apb_queue_.push_back(access);
}

void StatusCheck::sample() {
  if (!ready_ || bench_.cycle_ < bench_.reset_release_) return;
  // a record is counted in the cycle the loop predictor takes it
  bool taken = take_valid_.read() && take_ready_.read();
  untaken_ += !taken && (pulse_[0].read() || pulse_[1].read());
  for (unsigned reg = 0; reg < 2; reg++) {
    std::vector<uint64_t> &totals = totals_[reg];
    uint64_t last = totals.empty() ? 0 : totals.back();
    totals.resize(bench_.cycle_ + 1, last);
    unsigned count = ones(pulse_[reg].read());
    totals[bench_.cycle_] = last + count;
    doubles_[reg] += count == 2;
  }
  if (taken) last_take_ = bench_.cycle_;
  if (bench_.options_.lp_status_timed) {
    timed();
    return;
  }

  // accesses with gaps of 0 to N cycles, so that they meet the pulses at every phase
  if (bench_.trace_done_ || final_state_ || !bench_.apb_queue_.empty() || bench_.apb_busy_ ||
      bench_.want_synthetic_ser_ || bench_.cycle_ < next_access_)
    return;
  unsigned choice = bench_.random_.range(0, 99);
  unsigned reg = bench_.random_.range(0, 1);
  if (choice < 45) {
    queue(reg, false);
  } else if (choice < 70) {
    queue(reg, true);
  } else if (choice < 85) {
    queue(reg, false);
    queue(reg, true);
  } else if (choice < 93) {
    queue(reg, true);
    queue(reg, false);
  } else {
    // an access to another register between them
    ApbAccess other;
    other.address = choice < 97 ? kRegStatus : 0x024;
    other.write = choice >= 97;
    other.what = "another register";
    bench_.apb_queue_.push_back(other);
    other_accesses_++;
  }
  next_access_ = bench_.cycle_ + bench_.random_.range(0, bench_.options_.lp_status);
}

// One block is committed alone once gm_lp has taken every record, and the access is placed so that its
// access cycle is the cycle in which gm_lp takes that block's record. The first trial learns the delay
// from the commit to the take, and a trial whose take comes at another cycle learns it again.
void StatusCheck::timed() {
  Testbench &bench = bench_;
  unsigned entries = bench.options_.ftq_entries;
  if (advance_.read()) {
    unsigned index = unsigned(index_.read()) % entries;
    stand_override_[index] = unsigned(override_.read() & reach_.read()) & 3;
    stand_wrong_[index] = 0;
  }
  for (unsigned lane = 0; lane < 2; lane++) {
    if (!((bench.dut_->gm_ifu_res_valid >> lane) & 1)) continue;
    if (get_bits(bench.dut_->gm_ifu_res_kind, lane * 2, 2) != kMispredict) continue;
    unsigned index = unsigned(get_bits(bench.dut_->gm_ifu_res_ftq_idx, lane * bench.idx_width_, bench.idx_width_)) % entries;
    unsigned slot = unsigned(get_bits(bench.dut_->gm_ifu_res_slot, lane, 1));
    stand_wrong_[index] |= stand_override_[index] & (1u << slot);
  }

  bool wrong_kind = kind_ == read_wrong || kind_ == clear_wrong;
  unsigned reg = wrong_kind ? 1 : 0;
  bool clear = kind_ == clear_overrides || kind_ == clear_wrong;
  switch (phase_) {
    case free: {
      bench.commit_limit_ = -1;
      if (bench.trace_done_ || final_state_ || bench.cycle_ < next_trial_ || bench.blocks_.empty()) return;
      bool all_met = true;
      for (unsigned k = 0; k < kinds; k++) all_met = all_met && met_[k] >= bench.options_.lp_status_timed;
      if (all_met) return;
      while (met_[kind_] >= bench.options_.lp_status_timed) kind_ = (kind_ + 1) % kinds;
      const BackBlock &front = bench.blocks_.front();
      unsigned index = front.ftq_idx % entries;
      bool wanted = (kind_ == read_wrong || kind_ == clear_wrong) ? stand_wrong_[index] : stand_override_[index];
      // the first trial only learns the delay, with any block
      if (!wanted && latency_ >= 0) return;
      bench.commit_limit_ = 0;
      block_ = front.id;
      hold_since_ = bench.cycle_;
      phase_ = hold;
      return;
    }
    case hold: {
      if (bench.blocks_.empty() || bench.blocks_.front().id != block_) {
        phase_ = free;
        return;
      }
      const BackBlock &front = bench.blocks_.front();
      bool ready = front.complete && !front.released && !front.unresolved && front.due <= bench.cycle_ + 1;
      bool idle = bench.cycle_ >= last_take_ + 3 && !take_valid_.read() && bench.apb_queue_.empty() && !bench.apb_busy_ &&
                  !bench.ser_.active && !bench.request_.active;
      if (bench.cycle_ > hold_since_ + 200) {
        abandoned_++;
        phase_ = free;
        next_trial_ = bench.cycle_ + 8;
        return;
      }
      if (!ready || !idle) return;
      bench.commit_limit_ = 1;
      commit_cycle_ = bench.cycle_ + 1;
      take_cycle_ = 0;
      access_planned_ = latency_ >= 1;
      access_queued_ = false;
      access_done_ = false;
      // an access queued now is set up in the next cycle and has its access cycle in the one after
      access_sample_ = commit_cycle_ + uint64_t(std::max(latency_, 1)) - 2;
      phase_ = take;
      break;
    }
    case take:
      break;
  }

  if (access_planned_ && !access_queued_ && bench.cycle_ >= access_sample_) {
    ApbAccess access;
    access.address = kAddresses[reg];
    access.write = clear;
    access.what = kNames[reg];
    access.check = [this, reg, clear](uint32_t value) -> std::string {
      Access done;
      done.cycle = bench_.cycle_;
      done.reg = reg;
      done.clear = clear;
      done.value = value;
      accesses_.push_back(done);
      access_done_ = true;
      access_cycle_ = bench_.cycle_;
      return "";
    };
    bench.apb_queue_.push_back(access);
    access_queued_ = true;
  }
  bool taken = take_valid_.read() && take_ready_.read();
  if (taken && !take_cycle_ && bench.cycle_ >= commit_cycle_) take_cycle_ = bench.cycle_;
  if (!take_cycle_ || (access_planned_ && !access_done_)) {
    if (bench.cycle_ > commit_cycle_ + 100) {
      abandoned_++;
      phase_ = free;
      bench.commit_limit_ = -1;
    }
    return;
  }

  int seen = int(take_cycle_ - commit_cycle_);
  if (access_planned_) {
    trials_[kind_]++;
    latency_misses_ += seen != latency_;
    int64_t at = int64_t(access_cycle_);
    if (access_cycle_ == take_cycle_ && pulses(reg, at) != pulses(reg, at - 1)) met_[kind_]++;
    bench.note("status trial %u: commit in cycle %llu, record taken in %llu, access in %llu", kind_,
               (unsigned long long)commit_cycle_, (unsigned long long)take_cycle_, (unsigned long long)access_cycle_);
    // the count that a clear leaves is read back
    if (clear) queue(reg, false);
    kind_ = (kind_ + 1) % kinds;
  }
  latency_ = seen;
  phase_ = free;
  bench.commit_limit_ = -1;
  next_trial_ = bench.cycle_ + 4;
}

// the registers are read once more after the training queue has drained and the pulses have stopped
bool StatusCheck::finished() {
  if (!ready_) return true;
  switch (final_state_) {
    case 0: {
      int64_t now = int64_t(bench_.cycle_);
      bool pulsing = pulses(0, now) != pulses(0, now - 32) || pulses(1, now) != pulses(1, now - 32);
      if (bench_.training_queue_.read() || pulsing) quiet_since_ = bench_.cycle_;
      if (bench_.cycle_ < quiet_since_ + 16 || !bench_.apb_queue_.empty() || bench_.apb_busy_) return false;
      queue(0, false);
      queue(1, false);
      final_state_ = 1;
      return false;
    }
    case 1:
      if (!bench_.apb_queue_.empty() || bench_.apb_busy_) return false;
      final_state_ = 2;
      return true;
    default:
      return true;
  }
}

// a pulse seen at gm_lp in cycle t is in a read completed in cycle r when t <= r - read_delay, and is
// removed by a clear completed in cycle c when t <= c - clear_delay
uint64_t StatusCheck::expected(const Access &read, uint64_t cleared, unsigned read_delay, unsigned clear_delay) const {
  uint64_t seen = pulses(read.reg, int64_t(read.cycle) - int64_t(read_delay));
  uint64_t gone = cleared ? pulses(read.reg, int64_t(cleared) - int64_t(clear_delay)) : 0;
  return seen > gone ? seen - gone : 0;
}

unsigned StatusCheck::mismatches(unsigned read_delay, unsigned clear_delay, std::string &first) const {
  uint64_t cleared[2] = {0, 0};
  unsigned count = 0;
  for (const Access &access : accesses_) {
    if (access.clear) {
      cleared[access.reg] = access.cycle;
      continue;
    }
    uint64_t want = expected(access, cleared[access.reg], read_delay, clear_delay);
    if (access.value == want) continue;
    if (!count) {
      char text[300];
      std::snprintf(text, sizeof text,
                    "%s reads %u in cycle %llu, the pulses at gm_lp since %s give %llu (read delay %u, clear delay %u)",
                    kNames[access.reg], access.value, (unsigned long long)access.cycle,
                    cleared[access.reg] ? ("the clear in cycle " + std::to_string(cleared[access.reg])).c_str()
                                        : "reset",
                    (unsigned long long)want, read_delay, clear_delay);
      first = text;
    }
    count++;
  }
  return count;
}

void StatusCheck::report(std::string &text, bool &met) {
  if (!ready_) {
    met = false;
    return;
  }
  if (bench_.options_.lp_status_timed) {
    timed_report(text);
    return;
  }
  uint64_t reads = 0, clears = 0;
  for (const Access &access : accesses_) (access.clear ? clears : reads)++;
  uint64_t total[2] = {pulses(0, int64_t(bench_.cycle_)), pulses(1, int64_t(bench_.cycle_))};

  // the specified rule, and for the log every pair of delays that explains every read
  std::string specified;
  unsigned wrong = mismatches(kReadDelay, kClearDelay, specified);
  std::vector<std::pair<unsigned, unsigned>> fits;
  for (unsigned read_delay = 0; read_delay <= kMaxDelay; read_delay++) {
    for (unsigned clear_delay = 0; clear_delay <= kMaxDelay; clear_delay++) {
      std::string first;
      if (!mismatches(read_delay, clear_delay, first)) fits.push_back({read_delay, clear_delay});
    }
  }
  std::string pairs;
  for (const auto &fit : fits)
    pairs += (pairs.empty() ? "" : ", ") + std::to_string(fit.first) + "/" + std::to_string(fit.second);

  // reads and clears with a pulse in their own cycle, the cycle that decides the rule, and with one
  // in the cycle before, which both must count
  uint64_t reads_same = 0, clears_same = 0, reads_before = 0, clears_before = 0;
  for (const Access &access : accesses_) {
    int64_t cycle = int64_t(access.cycle);
    (access.clear ? clears_same : reads_same) += pulses(access.reg, cycle) != pulses(access.reg, cycle - 1);
    (access.clear ? clears_before : reads_before) += pulses(access.reg, cycle - 1) != pulses(access.reg, cycle - 2);
  }

  uint32_t final_value[2] = {0, 0};
  bool final_seen[2] = {false, false};
  for (auto access = accesses_.rbegin(); access != accesses_.rend(); ++access) {
    if (access->clear || final_seen[access->reg]) continue;
    final_value[access->reg] = access->value;
    final_seen[access->reg] = true;
  }

  std::fprintf(stderr,
               "%s: status registers: %llu override and %llu wrong pulses at gm_lp (%llu and %llu cycles with two), "
               "%llu reads and %llu clears "
               "(%llu and %llu with a pulse at gm_lp in their own cycle, %llu and %llu with one in the cycle before), "
               "%llu accesses to other registers, final reads %u and %u, %llu pulses outside a record take; "
               "read/clear delays that explain every read: %s\n",
               bench_.options_.name.c_str(), (unsigned long long)total[0], (unsigned long long)total[1],
               (unsigned long long)doubles_[0], (unsigned long long)doubles_[1], (unsigned long long)reads, (unsigned long long)clears, (unsigned long long)reads_same,
               (unsigned long long)clears_same, (unsigned long long)reads_before, (unsigned long long)clears_before,
               (unsigned long long)other_accesses_, final_value[0], final_value[1], (unsigned long long)untaken_,
               pairs.empty() ? "none" : pairs.c_str());

  if (final_state_ != 2) bench_.fail("LOOP_OVERRIDES and LOOP_WRONG were not read at the end of the run");
  if (!total[0] || !total[1]) bench_.fail("the loop predictor gave no override or no wrong override");
  if (untaken_) bench_.fail(std::to_string(untaken_) + " status pulses in cycles in which gm_lp took no record");
  if (wrong)
    bench_.fail(specified + ", " + std::to_string(wrong) + " of " + std::to_string(reads) +
                " reads differ; delays that explain every read: " + (pairs.empty() ? "none" : pairs));
  if (reads_same < kMinMeetings || clears_same < kMinMeetings || reads_before < kMinMeetings ||
      clears_before < kMinMeetings)
    bench_.fail("too few accesses met a pulse in their own cycle or the cycle before (" + std::to_string(reads_same) +
                ", " + std::to_string(clears_same) + ", " + std::to_string(reads_before) + ", " +
                std::to_string(clears_before) + ", at least " + std::to_string(kMinMeetings) + " each)");

  char figure[300];
  std::snprintf(figure, sizeof figure,
                "%s%llu reads and %llu clears of LOOP_OVERRIDES and LOOP_WRONG against %llu and %llu status pulses, "
                "%u reads differ from the specified count",
                text.empty() ? "" : "; ", (unsigned long long)reads, (unsigned long long)clears,
                (unsigned long long)total[0], (unsigned long long)total[1], wrong);
  text += figure;
  (void)met;
}

void StatusCheck::timed_report(std::string &text) {
  static const char *const kinds_named[kinds] = {"reads of LOOP_OVERRIDES", "clears of LOOP_OVERRIDES",
                                                 "reads of LOOP_WRONG", "clears of LOOP_WRONG"};
  uint64_t reads = 0, clears = 0;
  for (const Access &access : accesses_) (access.clear ? clears : reads)++;
  std::string specified, lost_read, lost_clear;
  unsigned wrong = mismatches(kReadDelay, kClearDelay, specified);
  // a counter that drops the increment of a read's or a clear's own access cycle reads differently here
  unsigned read_power = mismatches(kReadDelay + 1, kClearDelay, lost_read);
  unsigned clear_power = mismatches(kReadDelay, kClearDelay - 1, lost_clear);
  std::string trials;
  for (unsigned k = 0; k < kinds; k++)
    trials += std::string(k ? ", " : "") + kinds_named[k] + " " + std::to_string(met_[k]) + " of " +
              std::to_string(trials_[k]);
  std::fprintf(stderr,
               "%s: timed status accesses that met an increment of their register in their access cycle: %s; "
               "commit to take delay %d cycles (%llu trials off it), %llu trials abandoned; %llu reads and %llu "
               "clears, %llu and %llu status pulses; a counter that lost the read's own increment would differ in "
               "%u reads, one that lost the clear's own increment in %u\n",
               bench_.options_.name.c_str(), trials.c_str(), latency_, (unsigned long long)latency_misses_,
               (unsigned long long)abandoned_, (unsigned long long)reads, (unsigned long long)clears,
               (unsigned long long)pulses(0, int64_t(bench_.cycle_)), (unsigned long long)pulses(1, int64_t(bench_.cycle_)),
               read_power, clear_power);
  if (final_state_ != 2) bench_.fail("LOOP_OVERRIDES and LOOP_WRONG were not read at the end of the run");
  if (untaken_) bench_.fail(std::to_string(untaken_) + " status pulses in cycles in which gm_lp took no record");
  if (wrong) bench_.fail(specified + ", " + std::to_string(wrong) + " of " + std::to_string(reads) + " reads differ");
  for (unsigned k = 0; k < kinds; k++)
    if (met_[k] < bench_.options_.lp_status_timed)
      bench_.fail(std::string("only ") + std::to_string(met_[k]) + " " + kinds_named[k] +
                  " met an increment in their access cycle, at least " +
                  std::to_string(bench_.options_.lp_status_timed) + " are needed");
  if (!read_power || !clear_power)
    bench_.fail("the accesses cannot tell a counter that loses the increment of a read's or a clear's own cycle");
  char figure[300];
  std::snprintf(figure, sizeof figure,
                "%s%llu reads and %llu clears of LOOP_OVERRIDES and LOOP_WRONG, %llu/%llu/%llu/%llu timed to an "
                "increment, %u reads differ from the specified count",
                text.empty() ? "" : "; ", (unsigned long long)reads,
                (unsigned long long)clears, (unsigned long long)met_[0], (unsigned long long)met_[1],
                (unsigned long long)met_[2], (unsigned long long)met_[3], wrong);
  text += figure;
}

GainRun::GainRun(Testbench &bench, const std::vector<std::string> &programs) : bench_(bench) {
  const Options &options = bench.options_;
  std::string elf_dir = options.elf.substr(0, options.elf.rfind('/') + 1);
  std::string trace_dir = options.trace.substr(0, options.trace.rfind('/') + 1);
  std::string own = options.elf.substr(elf_dir.size());
  if (own.size() > 4 && own.compare(own.size() - 4, 4, ".elf") == 0) own.resize(own.size() - 4);
  std::vector<std::string> names = {own};
  names.insert(names.end(), programs.begin(), programs.end());
  for (const std::string &name : names) {
    for (int off = 0; off < 2; off++) {
      Phase phase;
      phase.program = name;
      phase.elf = phases_.empty() ? options.elf : elf_dir + name + ".elf";
      phase.trace = phases_.empty() ? options.trace : trace_dir + name + ".trace";
      phase.lp_off = off;
      phases_.push_back(phase);
    }
  }
}

void GainRun::mark() {
  start_mispredicts_ = bench_.conditional_mispredicts_;
  start_conditionals_ = bench_.committed_conditionals_;
  start_instructions_ = bench_.committed_instructions_;
  start_cycle_ = bench_.cycle_;
}

// the program just run is measured, and the next one starts from a reset
bool GainRun::next() {
  Phase &phase = phases_[current_];
  phase.mispredicts = bench_.conditional_mispredicts_ - start_mispredicts_;
  phase.conditionals = bench_.committed_conditionals_ - start_conditionals_;
  phase.instructions = bench_.committed_instructions_ - start_instructions_;
  phase.cycles = bench_.cycle_ - start_cycle_;
  current_++;
  if (current_ >= phases_.size()) return false;

  const Phase &upcoming = phases_[current_];
  std::string error;
  std::vector<Step> steps;
  if (!read_trace(upcoming.trace, steps, error) || steps.empty()) {
    bench_.fail("cannot run " + upcoming.program + ": " + (error.empty() ? "empty trace" : error));
    return false;
  }
  bench_.original_ = Image();
  if (!bench_.original_.load_elf(upcoming.elf, error)) {
    bench_.fail("cannot run " + upcoming.program + ": " + error);
    return false;
  }
  bench_.options_.elf = upcoming.elf;
  bench_.options_.trace = upcoming.trace;
  bench_.options_.lp_off = upcoming.lp_off;
  bench_.steps_ = steps;
  bench_.hard_reset(5);
  mark();
  return true;
}

void GainRun::report(std::string &text, bool &met) {
  uint64_t sum[2] = {0, 0}, conditionals[2] = {0, 0};
  std::string programs;
  for (size_t i = 0; i + 1 < phases_.size(); i += 2) {
    const Phase &on = phases_[i];
    const Phase &off = phases_[i + 1];
    bool ran = i + 1 < current_;
    std::fprintf(stderr,
                 "%s: %s: %s\n", bench_.options_.name.c_str(), on.program.c_str(),
                 ran ? ("LP_EN set " + std::to_string(on.mispredicts) + " of " + std::to_string(on.conditionals) +
                        " conditional branches mispredicted (" + std::to_string(on.instructions) + " instructions, " +
                        std::to_string(on.cycles) + " cycles), LP_EN cleared " + std::to_string(off.mispredicts) +
                        " of " + std::to_string(off.conditionals) + " (" + std::to_string(off.cycles) + " cycles)")
                           .c_str()
                     : "not run to the end");
    if (!ran) continue;
    if (!on.conditionals || on.conditionals != off.conditionals)
      bench_.fail(on.program + " committed " + std::to_string(on.conditionals) + " conditional branches with LP_EN set and " +
                  std::to_string(off.conditionals) + " with it cleared");
    sum[0] += on.mispredicts;
    sum[1] += off.mispredicts;
    conditionals[0] += on.conditionals;
    conditionals[1] += off.conditionals;
    programs += (programs.empty() ? "" : ", ") + on.program + " " + std::to_string(on.mispredicts) + "/" +
                std::to_string(off.mispredicts);
  }
  if (current_ < phases_.size()) bench_.fail("only " + std::to_string(current_) + " of " +
                                             std::to_string(phases_.size()) + " program runs ended");
  char figure[600];
  std::snprintf(figure, sizeof figure,
                "%sconditional mispredicts with LP_EN set %llu, cleared %llu, over %llu conditional branches (%s)",
                text.empty() ? "" : "; ", (unsigned long long)sum[0], (unsigned long long)sum[1],
                (unsigned long long)conditionals[0], programs.c_str());
  text += figure;
  if (sum[0] >= sum[1]) met = false;
}

}  // namespace gm
