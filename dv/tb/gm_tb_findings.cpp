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
        older_after_misfetch_moved_ += loop_ && loop_->restore_moved(older_after_misfetch_.ftq_idx);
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
    // a block selected with both BTB ways matching takes one way whole, and both hold the same block, so it
    // does not misfetch once warm
    auto both = both_way_selected_.find(seen.ftq_idx);
    if (options_.min_both_ways && both != both_way_selected_.end() && cycle_ <= both->second + kWatchCycles &&
        arch_ >= steps_.size() / 4) {
      both_way_misfetches_++;
      if (first_both_way_misfetch_.empty())
        first_both_way_misfetch_ = "; the first of entry " + std::to_string(seen.ftq_idx) + " in cycle " +
                                   std::to_string(cycle_) + ", selected in cycle " + std::to_string(both->second);
    }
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
        uint64_t &misfetches = return_x_.mispredicted ? return_mispredict_misfetches_ : return_x_misfetches_;
        std::string &first = return_x_.mispredicted ? first_return_mispredict_misfetch_ : first_return_x_misfetch_;
        misfetches++;
        if (first.empty()) {
          char text[200];
          std::snprintf(text, sizeof text, "; the first at return target %llx (entry %u) in cycle %llu",
                        (unsigned long long)return_x_.target, seen.ftq_idx, (unsigned long long)cycle_);
          first = text;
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
      return_x_.mispredicted = false;
      return_x_.ftq_idx = (seen.ftq_idx + 1) & mask;
      return_x_.since = cycle_;
      return_x_.target = steps_[request_.step + 2].pc & ((1ull << 56) - 1);
      auto found = committed_block_starts_.find(return_x_.target);
      return_x_.warm = found != committed_block_starts_.end() && found->second >= kWarmReturnTarget;
      return_x_cases_++;
      return_x_warm_ += return_x_.warm;
    }
  }

  // the resolved target of a mispredicted return takes its decode information from the return-decode table read
  // with that target
  if (options_.return_mispredict_x && request_.kind == kMispredict && request_.taken && request_.step + 1 < steps_.size() &&
      !steps_[request_.step].trap && decode(steps_[request_.step].bits).cti == Cti::ret) {
    return_x_.armed = true;
    return_x_.mispredicted = true;
    return_x_.ftq_idx = (seen.ftq_idx + 1) & mask;
    return_x_.since = cycle_;
    return_x_.target = request_.target & ((1ull << 56) - 1);
    auto found = committed_block_starts_.find(return_x_.target);
    return_x_.warm = found != committed_block_starts_.end() && found->second >= kWarmReturnTarget;
    return_mispredict_cases_++;
    return_mispredict_warm_ += return_x_.warm;
  }
}

// a trap of the program that changes the owner under partitioning and applies a BTB flush
void Testbench::finding_serialize(uint32_t owner_before, uint32_t owner_after, uint32_t flushes, uint32_t ctrl_before) {
  if (!trap_owner_rows()) return;
  const Serialize &ser = request_.ser;
  if (!ser.synthetic) {
    trap_commits_++;
    bool change = owner_before != owner_after && (ctrl_active_ & kCtrlPartition);
    bool disabled = (ctrl_before & kCtrlBtbEnable) && !(ctrl_active_ & kCtrlBtbEnable);
    if (change && (flushes & kFlushBtb)) {
      trap_owner_flushes_++;
      strict_owner_check_ = true;
    }
    if (change && disabled) {
      trap_owner_disables_++;
      strict_owner_check_ = true;
    }
  }
  // the next trap of the program applies a new context and another flush, or turns the BTB off or on again
  ApbAccess write;
  write.write = true;
  write.address = kRegContext;
  write.data = (context_pending_ + 1) & 15;
  context_pending_ = write.data;
  apb_queue_.push_back(write);
  if (options_.trap_owner_disable) {
    write.address = kRegCtrl;
    write.data = ctrl_pending_ ^ kCtrlBtbEnable;
    ctrl_pending_ = write.data;
  } else {
    write.address = kRegFlush;
    write.data = kFlushBtb;
    flush_pending_ |= kFlushBtb;
  }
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
                  "misfetches watched), %llu of them after a wrong path that moved a synced loop count",
                  (unsigned long long)older_after_misfetch_done_, (unsigned long long)older_after_misfetch_seen_,
                  (unsigned long long)older_after_misfetch_moved_);
    text += part;
    need(older_after_misfetch_done_, options_.misfetch_then_older, "older mispredicts after a misfetch");
    // a row m written from the wrong path shows only where that path moved a count
    if (options_.misfetch_moved) {
      if (!loop_) fail("the loop check is off, so a corrupted row m cannot be seen");
      need(older_after_misfetch_moved_, options_.misfetch_moved,
           "older mispredicts after a wrong path that moved a loop count");
    }
  }
  if (options_.min_hold_first) {
    unsigned held = 0;
    unsigned held_warm = 0;
    unsigned held_misfetch = 0;
    unsigned held_timing = 0;
    for (const RestartSample &sample : restarts_) {
      if (!sample.hold_first || !sample.window.complete()) continue;
      held++;
      held_warm += sample.warm;
      held_misfetch += sample.warm && sample.misfetch;
      held_timing += sample.warm && sample.window.timing_met();
    }
    uint64_t x_hits = loop_ ? loop_->held_x_hits() : 0;
    std::snprintf(part, sizeof part,
                  "%s%llu back-end redirects with final selection held in the cycle after; of %u such windows "
                  "completed, %u on warm blocks, %u of them with a misfetch, %u keeping the restart timing; %llu "
                  "corrected blocks after such a hold hit a loop entry",
                  text.empty() ? "" : "; ", (unsigned long long)hold_first_windows_, held, held_warm, held_misfetch,
                  held_timing, (unsigned long long)x_hits);
    text += part;
    need(hold_first_windows_, options_.min_hold_first, "redirects with a hold in the cycle after");
    // a count applied twice shows only on an entry that the corrected block hits
    if (options_.held_loop_hits) {
      if (!loop_) fail("the loop check is off, so a count applied twice cannot be seen");
      need(x_hits, options_.held_loop_hits, "corrected blocks hitting a loop entry after a hold in the cycle after");
    }
    // the successor of a held corrected block is selected from the registered row, so a warm block never
    // misfetches for it
    if (held_misfetch)
      fail(std::to_string(held_misfetch) + " windows on warm blocks after a hold in the cycle after the redirect "
           "had a misfetch");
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
  if (options_.return_mispredict_x) {
    std::snprintf(part, sizeof part,
                  "%s%llu mispredicted returns (%llu with a target committed at least 16 times), %llu misfetches of "
                  "that target",
                  text.empty() ? "" : "; ", (unsigned long long)return_mispredict_cases_,
                  (unsigned long long)return_mispredict_warm_, (unsigned long long)return_mispredict_misfetches_);
    text += part;
    text += first_return_mispredict_misfetch_;
    need(return_mispredict_warm_, options_.return_mispredict_x, "mispredicted returns to a committed target");
    if (return_mispredict_misfetches_)
      fail(std::to_string(return_mispredict_misfetches_) + " return targets committed before misfetched after a "
           "mispredict of their return");
  }
  if (options_.trap_owner_disable) {
    std::snprintf(part, sizeof part,
                  "%s%llu of %llu program traps changed the owner under partitioning and turned the BTB off, %llu "
                  "direct transfers checked while it was off, %llu taken predictions checked against their owner's "
                  "training",
                  text.empty() ? "" : "; ", (unsigned long long)trap_owner_disables_,
                  (unsigned long long)trap_commits_, (unsigned long long)btb_off_transfers_,
                  (unsigned long long)owner_checked_);
    text += part;
    need(trap_owner_disables_, options_.trap_owner_disable, "traps with an owner change and a BTB disable");
    if (!btb_off_transfers_) fail("no direct transfer was checked while the BTB was off");
  }
  if (options_.min_both_ways) {
    std::snprintf(part, sizeof part,
                  "%s%llu blocks selected with both BTB ways matching, %llu of them misfetched after the first "
                  "quarter of the run",
                  text.empty() ? "" : "; ", (unsigned long long)both_way_blocks_,
                  (unsigned long long)both_way_misfetches_);
    text += part;
    text += first_both_way_misfetch_;
    if (both_way_misfetches_)
      fail(std::to_string(both_way_misfetches_) + " blocks selected with both BTB ways matching misfetched after the "
           "first quarter of the run" + first_both_way_misfetch_);
    if (!way_matches_.found())
      fail("observation point " + way_matches_.path() + " is missing, so matching BTB ways cannot be counted");
    if (!selection_entry_.found())
      fail("observation point " + selection_entry_.path() + " is missing, so a misfetch cannot be tied to its block");
    need(both_way_blocks_, options_.min_both_ways, "blocks with both BTB ways matching");
  }
  (void)target_met;
  return text;
}

}  // namespace gm
