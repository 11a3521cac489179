#include "gm_tb_holds.h"

#include <algorithm>
#include <cstdio>

#include "gm_tb.h"

namespace gm {

namespace {

// a serializing commit with a command and a change to user mode under Sv39, so that a block
// that took it in reset would restart away from the program
constexpr uint64_t kResetSerPc = 0x80000ff0ull;
constexpr unsigned kResetSerPriv = 0;
constexpr unsigned kResetSerMode = 8;
constexpr unsigned kResetSerAsid = 5;

}  // namespace

HoldRows::HoldRows(Testbench &bench) : bench_(bench) {}

bool HoldRows::active() const {
  const Options &options = bench_.options_;
  return !options.reset_ser.empty() || options.ser_hold_max || options.run_flush || options.ser_context;
}

void HoldRows::drive_ser_inputs(unsigned cycles) {
  Vgm_ifu &dut = *bench_.dut_;
  dut.gm_ifu_ser_valid = 1;
  dut.gm_ifu_ser_ftq_idx = 0;
  dut.gm_ifu_ser_offset = 3;
  dut.gm_ifu_ser_pc = kResetSerPc;
  dut.gm_ifu_ser_priv = kResetSerPriv;
  dut.gm_ifu_ser_satp_mode = kResetSerMode;
  dut.gm_ifu_ser_asid = kResetSerAsid;
  dut.gm_ifu_ser_cmd = kCommandFenceI;
  dut.gm_ifu_ser_sfence_addr_valid = 0;
  dut.gm_ifu_ser_sfence_asid_valid = 0;
  reset_ser_cycles_ += cycles;
}

// rst_n low: every cycle of the reset in the twin that holds the inputs high throughout
void HoldRows::reset_inputs(unsigned cycles) {
  if (bench_.options_.reset_ser.empty()) return;
  resets_++;
  if (bench_.options_.reset_ser == "all") drive_ser_inputs(cycles);
}

// the two edges after rst_n rises are still in reset, and the last of them is the cycle before release
void HoldRows::drive_reset() {
  const std::string &when = bench_.options_.reset_ser;
  if (when.empty() || bench_.cycle_ >= bench_.reset_release_) return;
  if (when == "all" || bench_.cycle_ + 1 == bench_.reset_release_) drive_ser_inputs(1);
}

void HoldRows::after_reset() {
  if (!bench_.options_.reset_ser.empty()) {
    ApbAccess read;
    read.address = kRegReconfigs;
    read.expect_now = [this]() { return uint32_t(bench_.reconfigs_); };
    read.expect_mask = ~0u;
    read.what = "RECONFIGS after a reset with the serializing inputs high";
    bench_.apb_queue_.push_back(read);
  }
  if (bench_.options_.ser_context) write_context();
  hold_block_ = 0;
  holding_ = false;
  seen_reconfigs_ = 0;
  flush_waiting_ = 0;
}

// CONTEXT alternates between 0 and the row's value, so that every serializing commit changes the owner
void HoldRows::write_context() {
  ApbAccess write;
  write.write = true;
  write.address = kRegContext;
  write.data = bench_.context_active_ == bench_.options_.ser_context ? 0 : bench_.options_.ser_context;
  bench_.context_pending_ = write.data;
  bench_.apb_queue_.push_back(write);
}

// the hold starts when the serializing instruction reaches the back end, and the older blocks commit during it
bool HoldRows::hold_serialize() {
  const Options &options = bench_.options_;
  const Serialize &ser = bench_.ser_;
  if (!options.ser_hold_max || ser.synthetic) return false;
  if (hold_block_ != ser.block) {
    hold_block_ = ser.block;
    hold_started_ = bench_.cycle_;
    hold_until_ = bench_.cycle_ + bench_.random_.range(options.ser_hold_min, options.ser_hold_max);
    hold_idx_ = ser.ftq_idx;
    hold_full_ = false;
    holding_ = true;
    holds_++;
  }
  if (!holding_) return false;
  if (bench_.cycle_ < hold_until_) return true;
  holding_ = false;
  uint64_t length = bench_.cycle_ - hold_started_;
  longest_hold_ = std::max(longest_hold_, length);
  shortest_hold_ = std::min(shortest_hold_, length);
  full_holds_ += hold_full_;
  bench_.note("serializing commit of entry %u held for %llu cycles%s", hold_idx_, (unsigned long long)length,
              hold_full_ ? " with the FTQ full" : "");
  return false;
}

void HoldRows::redirect(const Observation &seen, bool mine) {
  const unsigned entries = bench_.options_.ftq_entries;
  bool misfetch = !mine && seen.kind == kRdrMisfetch;

  // the newest entry is the one before the held head in the ring
  if (holding_ && misfetch) {
    bool head = !bench_.blocks_.empty() && bench_.blocks_.front().id == hold_block_;
    if (head && (seen.ftq_idx + 1) % entries == hold_idx_ && hold_full_) {
      held_misfetches_++;
      bench_.note("misfetch of entry %u, the newest, while the serializing commit of entry %u is held", seen.ftq_idx,
                  hold_idx_);
    } else {
      other_held_misfetches_++;
    }
  }
  if (misfetch && flush_cycle_ && bench_.cycle_ < flush_cycle_ + 64) misfetches_after_flush_++;

  if (!mine || !bench_.request_.serialize) {
    if (owner_changes_ == 1 && after_owner_.size() < 6 && bench_.cycle_ < owner_cycle_ + 100) {
      static const char *const kinds[] = {"serializing commit", "mispredict", "refetch", "misfetch"};
      char text[120];
      std::snprintf(text, sizeof text, "%s of entry %u at +%llu", kinds[seen.kind & 3], seen.ftq_idx,
                    (unsigned long long)(bench_.cycle_ - owner_cycle_));
      after_owner_.push_back(text);
    }
    return;
  }
  const Serialize &ser = bench_.request_.ser;
  uint32_t owner_before = (bench_.mode_.priv << 4) | bench_.context_active_;
  uint32_t owner_after = (ser.mode.priv << 4) | bench_.context_pending_;
  if (bench_.options_.ser_context && owner_before != owner_after) {
    if (!owner_changes_) {
      owner_cycle_ = bench_.cycle_;
      owner_idx_ = seen.ftq_idx;
    }
    owner_changes_++;
    context_due_ = true;
  }
  if (bench_.options_.run_flush && (bench_.flush_pending_ & bench_.options_.run_flush) == bench_.options_.run_flush) {
    flushes_applied_++;
    flush_cycle_ = bench_.cycle_;
    flush_waiting_ = 0;
  }
}

// FLUSH is written after the serializing commit that ends a run, so the next one applies it
void HoldRows::sample() {
  const Options &options = bench_.options_;
  if (holding_ && !bench_.room_.read()) hold_full_ = true;
  if (context_due_ && bench_.context_active_ == bench_.context_pending_) {
    context_due_ = false;
    write_context();
  }
  if (!options.run_flush || bench_.cycle_ < bench_.reset_release_) return;
  if (bench_.reconfigs_ == seen_reconfigs_) return;
  seen_reconfigs_ = bench_.reconfigs_;
  if (seen_reconfigs_ + 1 < options.run_flush_from || bench_.trace_done_) return;
  ApbAccess write;
  write.write = true;
  write.address = kRegFlush;
  write.data = options.run_flush;
  bench_.apb_queue_.push_back(write);
  bench_.flush_pending_ |= options.run_flush;
  flush_waiting_ = options.run_flush;
  flushes_written_++;
}

void HoldRows::report(std::string &text, bool &met) {
  const Options &options = bench_.options_;
  if (!active()) return;
  char figure[600] = "";
  size_t used = 0;
  auto add = [&](const char *format, auto... values) {
    used += std::snprintf(figure + used, sizeof figure - used, format, values...);
    if (used >= sizeof figure) used = sizeof figure - 1;
  };
  if (!options.reset_ser.empty()) {
    add("serializing inputs high in %llu reset cycles over %llu resets", (unsigned long long)reset_ser_cycles_,
        (unsigned long long)resets_);
    if (!reset_ser_cycles_) bench_.fail("the serializing inputs were never driven in reset");
  }
  if (options.ser_hold_max) {
    add("%s%llu serializing commits held %llu to %llu cycles, %llu of them with the FTQ full, %llu misfetches of the "
        "newest entry with the held block at the head (at least %u), %llu other misfetches during a hold",
        used ? ", " : "", (unsigned long long)holds_, (unsigned long long)(holds_ ? shortest_hold_ : 0),
        (unsigned long long)longest_hold_, (unsigned long long)full_holds_, (unsigned long long)held_misfetches_,
        options.min_held_misfetches, (unsigned long long)other_held_misfetches_);
    if (!full_holds_) bench_.fail("no held serializing commit saw the FTQ full");
    if (held_misfetches_ < options.min_held_misfetches)
      bench_.fail("only " + std::to_string(held_misfetches_) +
                  " misfetches of the newest entry were applied while a held serializing block was the head");
  }
  if (options.run_flush) {
    add("%sFLUSH %03x written for %llu serializing commits and applied by %llu, %llu misfetches within 64 cycles of "
        "one",
        used ? ", " : "", options.run_flush, (unsigned long long)flushes_written_,
        (unsigned long long)flushes_applied_, (unsigned long long)misfetches_after_flush_);
    if (!flushes_applied_ || flushes_applied_ != flushes_written_ - (flush_waiting_ ? 1 : 0))
      bench_.fail("FLUSH was written for " + std::to_string(flushes_written_) + " serializing commits and applied by " +
                  std::to_string(flushes_applied_));
  }
  if (options.ser_context) {
    std::string after;
    for (const std::string &event : after_owner_) after += (after.empty() ? "" : ", ") + event;
    add("%s%llu owner changes at serializing commits, the first at entry %u (cycle %llu) and then %s",
        used ? ", " : "", (unsigned long long)owner_changes_, owner_idx_, (unsigned long long)owner_cycle_,
        after.empty() ? "no redirect within 100 cycles" : after.c_str());
    if (!owner_changes_) bench_.fail("no serializing commit changed the owner");
  }
  text += (text.empty() ? "" : "; ") + std::string(figure);
  (void)met;
}

}  // namespace gm
