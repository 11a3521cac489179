#include <algorithm>
#include <cstdio>
#include <string>

#include "gm_tb.h"

namespace gm {

namespace {

constexpr unsigned kWarmReturnTarget = 16;
constexpr uint64_t kWatchCycles = 60;

}  // namespace

void Testbench::finding_drive() {
  if (cycle_ < reset_release_ || trace_done_) return;
  bool busy = discarding_ || request_.active || queued_.active || ser_.active;

  // an older slot of the misfetched entry mispredicts once the corrected block has been delivered
  if (older_after_misfetch_.armed) {
    if (cycle_ > older_after_misfetch_.since + kWatchCycles) {
      older_after_misfetch_.armed = false;
    } else if (!busy && !blocks_.empty() && blocks_.back().ftq_idx == older_after_misfetch_.ftq_idx) {
      for (size_t i = 0; i < records_.size(); i++) {
        const Record &record = records_[i];
        if (record.block != blocks_.back().id || !record.slot_valid || record.slot != 0 || record.straddle) continue;
        const Step &step = steps_[record.step];
        if (step.trap || record.step + 1 >= steps_.size() || !resolve_pending(record.step)) continue;
        Insn insn = decode(step.bits);
        if (insn.cti != Cti::cond) continue;
        bool taken = steps_[record.step + 1].pc != step.pc + insn.length;
        note("older slot 0 mispredict of entry %u after its misfetch, at %llx", record.ftq_idx,
             (unsigned long long)step.pc);
        inject_mispredict(i, taken);
        older_after_misfetch_done_++;
        older_after_misfetch_.armed = false;
        return;
      }
    }
  }

  // a redirect at the corrected block X, at a conditional branch of X that has not resolved yet
  if (x_watch_.armed) {
    if (cycle_ > x_watch_.since + kWatchCycles) {
      x_watch_.armed = false;
    } else if (!busy) {
      uint64_t block = 0;
      for (const Record &record : records_)
        if (record.step >= x_watch_.first_step) {
          block = record.block;
          break;
        }
      if (!block) return;
      for (size_t i = records_.size(); i-- > 0;) {
        const Record &record = records_[i];
        if (record.block != block || record.straddle) continue;
        const Step &step = steps_[record.step];
        if (step.trap || record.step + 1 >= steps_.size() || !resolve_pending(record.step)) continue;
        Insn insn = decode(step.bits);
        if (insn.cti != Cti::cond) continue;
        bool taken = steps_[record.step + 1].pc != step.pc + insn.length;
        if (!taken && !(record.slot_valid && record.slot == 0)) continue;
        note("redirect at the corrected block, branch %llx of entry %u", (unsigned long long)step.pc, record.ftq_idx);
        inject_mispredict(i, taken);
        x_injections_++;
        x_watch_.armed = false;
        x_watch_.injected_step = record.step;
        return;
      }
    }
  }
}

void Testbench::finding_redirect(const Observation &seen, bool mine) {
  unsigned mask = options_.ftq_entries - 1;
  // a watch for the corrected block ends with any later redirect
  x_watch_.armed = false;
  if (!mine) {
    if (seen.kind != kRdrMisfetch) return;
    if (options_.misfetch_then_older && !older_after_misfetch_.armed && !request_.active) {
      older_after_misfetch_seen_++;
      older_after_misfetch_.armed = true;
      older_after_misfetch_.ftq_idx = seen.ftq_idx;
      older_after_misfetch_.since = cycle_;
    }
    // the return target after a not-taken slot 0 mispredict has its decode information in r+1
    if (return_x_.armed && seen.ftq_idx == return_x_.ftq_idx && cycle_ <= return_x_.since + kWatchCycles) {
      return_x_.armed = false;
      if (return_x_.warm) {
        return_x_misfetches_++;
        if (first_return_x_misfetch_.empty()) {
          char text[200];
          std::snprintf(text, sizeof text, "; the first at return target %llx (entry %u) in cycle %llu",
                        (unsigned long long)return_x_.target, seen.ftq_idx, (unsigned long long)cycle_);
          first_return_x_misfetch_ = text;
        }
      }
    }
    return;
  }

  return_x_.armed = false;
  if (request_.serialize) return;

  if (options_.x_redirect && request_.kind == kMispredict && request_.injected && request_.taken &&
      request_.label == "injected-taken" && !x_watch_.armed && request_.step != x_watch_.injected_step) {
    x_watch_.armed = true;
    x_watch_.first_step = request_.step + 1;
    x_watch_.since = cycle_;
  }

  if (options_.return_x && request_.kind == kMispredict && !request_.taken &&
      request_.label.rfind("mispredict-cond-slot0", 0) == 0 && request_.step + 2 < steps_.size()) {
    const Step &next = steps_[request_.step + 1];
    if (!next.trap && decode(next.bits).cti == Cti::ret) {
      return_x_.armed = true;
      return_x_.ftq_idx = (seen.ftq_idx + 1) & mask;
      return_x_.since = cycle_;
      return_x_.target = steps_[request_.step + 2].pc & ((1ull << 56) - 1);
      auto found = committed_block_starts_.find(return_x_.target);
      return_x_.warm = found != committed_block_starts_.end() && found->second >= kWarmReturnTarget;
      return_x_cases_++;
      return_x_warm_ += return_x_.warm;
    }
  }
}

// a trap of the program that changes the owner under partitioning and applies a BTB flush
void Testbench::finding_serialize(uint32_t owner_before, uint32_t owner_after, uint32_t flushes) {
  if (!options_.trap_owner_flush) return;
  const Serialize &ser = request_.ser;
  if (!ser.synthetic) {
    trap_commits_++;
    if (owner_before != owner_after && (ctrl_active_ & kCtrlPartition) && (flushes & kFlushBtb)) {
      trap_owner_flushes_++;
      strict_owner_check_ = true;
    }
  }
  // the next trap of the program applies a new context and another flush
  ApbAccess write;
  write.write = true;
  write.address = kRegContext;
  write.data = (context_pending_ + 1) & 15;
  context_pending_ = write.data;
  apb_queue_.push_back(write);
  write.address = kRegFlush;
  write.data = kFlushBtb;
  flush_pending_ |= kFlushBtb;
  apb_queue_.push_back(write);
}

std::string Testbench::finding_report(bool &target_met) {
  std::string text;
  char part[400];
  auto need = [&](uint64_t seen, unsigned minimum, const char *what) {
    if (seen < minimum)
      fail("only " + std::to_string(seen) + " " + what + ", " + std::to_string(minimum) + " needed");
  };
  if (options_.misfetch_then_older) {
    std::snprintf(part, sizeof part,
                  "%llu misfetches followed by a mispredict of an older slot 0 branch of the same entry (%llu "
                  "misfetches watched)",
                  (unsigned long long)older_after_misfetch_done_, (unsigned long long)older_after_misfetch_seen_);
    text += part;
    need(older_after_misfetch_done_, options_.misfetch_then_older, "older mispredicts after a misfetch");
  }
  if (options_.min_hold_first) {
    unsigned held = 0;
    unsigned held_warm = 0;
    unsigned held_misfetch = 0;
    for (const RestartSample &sample : restarts_) {
      if (!sample.hold_first || !sample.window.complete()) continue;
      held++;
      held_warm += sample.warm;
      held_misfetch += sample.warm && sample.misfetch;
    }
    std::snprintf(part, sizeof part,
                  "%s%llu back-end redirects with final selection held in the cycle after; of %u such windows "
                  "completed, %u on warm blocks, %u of them with a misfetch",
                  text.empty() ? "" : "; ", (unsigned long long)hold_first_windows_, held, held_warm, held_misfetch);
    text += part;
    need(hold_first_windows_, options_.min_hold_first, "redirects with a hold in the cycle after");
  }
  if (options_.x_redirect) {
    std::snprintf(part, sizeof part, "%s%llu redirects at a branch of the corrected block", text.empty() ? "" : "; ",
                  (unsigned long long)x_injections_);
    text += part;
    need(x_injections_, options_.x_redirect, "redirects at the corrected block");
  }
  if (options_.return_x) {
    std::snprintf(part, sizeof part,
                  "%s%llu not-taken slot 0 mispredicts whose corrected block is the return target of their block "
                  "(%llu with a target committed at least 16 times), %llu misfetches of that target",
                  text.empty() ? "" : "; ", (unsigned long long)return_x_cases_, (unsigned long long)return_x_warm_,
                  (unsigned long long)return_x_misfetches_);
    text += part;
    text += first_return_x_misfetch_;
    need(return_x_warm_, options_.return_x, "not-taken slot 0 mispredicts before a committed return target");
    if (return_x_misfetches_)
      fail(std::to_string(return_x_misfetches_) + " return targets committed before misfetched after a not-taken "
           "slot 0 mispredict of their block");
  }
  if (options_.trap_owner_flush) {
    std::snprintf(part, sizeof part,
                  "%s%llu of %llu program traps changed the owner under partitioning and flushed the BTB, %llu "
                  "taken predictions checked against their owner's training since the last flush",
                  text.empty() ? "" : "; ", (unsigned long long)trap_owner_flushes_,
                  (unsigned long long)trap_commits_, (unsigned long long)owner_checked_);
    text += part;
    need(trap_owner_flushes_, options_.trap_owner_flush, "traps with an owner change and a BTB flush");
    if (!owner_checked_) fail("no taken prediction was checked against its owner");
  }
  if (options_.min_both_ways) {
    std::snprintf(part, sizeof part, "%s%llu blocks selected with both BTB ways matching", text.empty() ? "" : "; ",
                  (unsigned long long)both_way_blocks_);
    text += part;
    if (!way_matches_.found())
      fail("observation point " + way_matches_.path() + " is missing, so matching BTB ways cannot be counted");
    need(both_way_blocks_, options_.min_both_ways, "blocks with both BTB ways matching");
  }
  (void)target_met;
  return text;
}

}  // namespace gm
