#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <string>
#include <vector>

#include "gm_tb.h"

namespace gm {

Observation Testbench::observe() {
  Observation seen;
  seen.advance = advance_.read();
  seen.redirect = rdr_valid_.read();
  seen.kind = rdr_kind_.read();
  seen.ftq_idx = unsigned(rdr_ftq_idx_.read());
  seen.fetch_idx = unsigned(rdr_fetch_idx_.read());
  seen.fetch_offset = unsigned(rdr_fetch_offset_.read());
  seen.fire = fire_.read();
  seen.fire_idx = unsigned(fetch_idx_.read());
  seen.fire_offset = unsigned(fetch_offset_.read());
  seen.fire_epoch = fetch_epoch_probe_.read();
  seen.fire_pc = fetch_pc_.read();
  seen.history = history_.read();
  seen.count = history_count_.read();
  seen.pointer = ras_pointer_.read();
  seen.top = ras_top_.read();
  seen.fetch_valid = fetch_valid_.read();
  seen.fetch_ready = fetch_ready_.read();
  seen.table_stall = cbp_stall_.read() || btb_stall_.read() || ijp_stall_.read() || dip_stall_.read();
  seen.room = room_.read();
  seen.block_valid = block_valid_.read();
  seen.entry_wait = entry_wait_.read();
  seen.entry_free = entry_free_.read();
  seen.stall_tables = unsigned(cbp_stall_.read() != 0) | unsigned(btb_stall_.read() != 0) << 1 |
                      unsigned(ijp_stall_.read() != 0) << 2 | unsigned(dip_stall_.read() != 0) << 3;
  seen.training_used = unsigned(training_queue_.read());
  seen.cbp_training = cbp_record_valid_.read() != 0;
  seen.btb_training = btb_busy_.read() != 0;
  return seen;
}

void Testbench::observe_redirect(const Observation &seen) {
  if (options_.verbose && history_observable())
    note("history %llu bits %016llx, stack pointer %llu top %llx", (unsigned long long)seen.count,
         (unsigned long long)seen.history, (unsigned long long)seen.pointer,
         (unsigned long long)seen.top);
  if (history_sample_next_) {
    ObservedState &state = history_pending_.samples[history_pending_.sampled++];
    state.history = seen.history;
    state.count = seen.count;
    state.pointer = seen.pointer;
    state.top = seen.top;
    if (history_pending_.sampled == 2) {
      history_checks_.push_back(history_pending_);
      history_sample_next_ = false;
    }
  }
  if (!seen.redirect) return;
  if (history_sample_next_) {
    history_checks_.push_back(history_pending_);
    history_sample_next_ = false;
  }
  redirects_seen_++;
  unsigned ftq_idx = seen.ftq_idx;
  uint64_t kind_value = seen.kind;
  expect_restart_fetch_ = true;
  restart_fetch_idx_ = seen.fetch_idx;
  restart_fetch_offset_ = seen.fetch_offset;

  // an older redirect that followed may have been applied in place of the first
  if (queued_.active && ftq_idx == queued_.ftq_idx && !(request_.active && ftq_idx == request_.ftq_idx)) {
    request_ = queued_;
    queued_ = Request();
  }
  bool mine = request_.active && ftq_idx == request_.ftq_idx &&
              !(options_.order_test && kind_value == kRdrMisfetch);
  holds_->redirect(seen, mine);
  if (directed()) directed_redirect(seen, mine);
  if (finding_rows()) finding_redirect(seen, mine);
  if (loop_) {
    LoopRedirect redirect;
    redirect.ftq_idx = ftq_idx;
    redirect.kind = !mine ? LoopRedirect::misfetch
                    : request_.serialize ? LoopRedirect::serialize
                    : request_.kind == kRefetch ? LoopRedirect::refetch
                                                : LoopRedirect::mispredict;
    redirect.offset = request_.offset;
    redirect.taken = request_.taken;
    loop_->redirect(redirect);
  }
  note("redirect of entry %u, kind %llu, fetch resumes at entry %u offset %u%s", ftq_idx,
       (unsigned long long)kind_value, restart_fetch_idx_, restart_fetch_offset_, mine ? "" : " (internal)");
  FetchModel::Redirect event;
  event.ftq_idx = ftq_idx;
  HistoryCheck check;
  check.ftq_idx = ftq_idx;
  check.cycle = cycle_;

  if (!mine) {
    misfetches_seen_++;
    if (arch_ >= options_.warmup) {
      late_mispredicts_["misfetch"]++;
      late_mispredicts_["any"]++;
    }
    for (RestartSample &sample : restarts_)
      if (!sample.window.complete()) sample.misfetch = true;
    misfetched_.insert(ftq_idx);
    rdr_kinds_[kind_value] = "misfetch";
    event.kind = FetchModel::Kind::misfetch;
    std::string error = model_->redirect(event);
    if (!error.empty()) fail("reference model: " + error);
    check.kind = "misfetch";
    // the misfetched block is checked whole before any of it is delivered, so it is younger than every block so far
    check.min_sequence = model_->sequence() + 1;
    history_pending_ = check;
    history_sample_next_ = history_observable();
    return;
  }

  if (request_.serialize) {
    rdr_kinds_[kind_value] = "serialize";
    const Serialize &ser = request_.ser;
    // a commit without a command or a change of mode restarts like a mispredict
    bool warm = ser.command == kCommandNone && mode_ == ser.mode && ctrl_pending_ == ctrl_active_ &&
                context_pending_ == context_active_ && !flush_pending_;
    reconfig_kind_ = ser.command == kCommandFenceI ? 1 : ser.command == kCommandSfence ? 2 : warm ? 0 : 3;
    restarts_.erase(std::remove_if(restarts_.begin(), restarts_.end(),
                                   [](const RestartSample &old) { return !old.window.complete(); }),
                    restarts_.end());
    if (warm) {
      RestartSample sample;
      sample.label = "serialize";
      sample.window = RestartWindow(request_.presented);
      sample.step = arch_;
      sample.warm = warm_start(corrected_start());
      sample.hold_first = seen.block_valid && !seen.room;
      hold_first_windows_ += sample.hold_first;
      restarts_.push_back(sample);
    }
    uint32_t owner_before = (mode_.priv << 4) | context_active_;
    bool flush_history = flush_pending_ & kFlushHistory;
    bool flush_ras = flush_pending_ & kFlushRas;
    if ((ctrl_active_ ^ ctrl_pending_) & kCtrlCacheEnable) cache_enable_changed_ = cycle_;
    uint32_t ctrl_before = ctrl_active_;
    uint32_t flushes = flush_pending_;
    ctrl_active_ = ctrl_pending_;
    context_active_ = context_pending_;
    flush_pending_ = 0;
    last_entry_ = ser.ftq_idx;
    uint32_t owner_after = (ser.mode.priv << 4) | context_active_;
    if (!(mode_ == ser.mode)) {
      previous_mode_ = mode_;
      mode_changed_ = cycle_;
    }
    mode_ = ser.mode;
    reconfigs_++;
    tpf_->serialized(ctrl_before, flushes, owner_before, ser.command);
    if (options_.owners || trap_owner_rows()) {
      if (owner_before != owner_after) owner_switches_++;
      apply_owner_config(ctrl_before, flushes);
    }
    finding_serialize(owner_before, owner_after, flushes, ctrl_before);
    misfetched_.clear();
    if (options_.measure == "prefetch") {
      first_fire_cycle_ = 0;
      measured_fires_ = 0;
      ApbAccess read;
      read.address = kRegActiveCtrl;
      read.expect_kind = ApbAccess::active_ctrl;
      read.expect_mask = ~0u;
      read.what = "ACTIVE_CTRL after the prefetch setting";
      apb_queue_.push_back(read);
    }
    if (!blocks_.empty() && blocks_.front().id == ser.block) {
      remember_block_start(ser.block);
      for (const Record &record : records_) {
        if (record.block != ser.block) break;
        while (next_commit_step_ < record.step && steps_[next_commit_step_].trap) next_commit_step_++;
        if (record.step != next_commit_step_)
          fail("serializing commit retires step " + std::to_string(record.step) + " where the trace continues at step " +
               std::to_string(next_commit_step_));
        next_commit_step_ = record.step + 1;
        committed_++;
      }
      while (!records_.empty() && records_.front().block == ser.block) records_.pop_front();
      blocks_.pop_front();
      last_progress_ = cycle_;
    } else {
      fail("serializing commit applied while older blocks are uncommitted");
    }
    event.kind = FetchModel::Kind::serialize;
    event.pc = ser.pc;
    event.target = ser.restart;
    event.clear_history = flush_history || owner_before != owner_after;
    event.clear_stack = flush_ras || owner_before != owner_after;
    model_->configure(ctrl_active_ & kCtrlPolicy, ctrl_active_ & kCtrlRasEnable);
    if (!(ctrl_active_ & kCtrlRasEnable)) stack_unspecified_ = true;
    if (options_.fresh_owner && owner_before != owner_after && (ctrl_active_ & (1u << 9)) && ser.synthetic) {
      fresh_block_check_ = true;
      fresh_block_started_ = false;
    }
    arch_ = ser.resume_step;
    if (ser.synthetic) want_synthetic_ser_ = false;
    if (options_.apb_changes) {
      ApbAccess read;
      read.expect_mask = ~0u;
      read.address = kRegActiveCtrl;
      read.expect_kind = ApbAccess::active_ctrl;
      read.what = "ACTIVE_CTRL after a serializing commit";
      apb_queue_.push_back(read);
      read.address = kRegActiveMode;
      read.expect_kind = ApbAccess::active_mode;
      read.expect_mask = 0xff;
      read.what = "ACTIVE_MODE after a serializing commit";
      apb_queue_.push_back(read);
      read.address = kRegFlush;
      read.expect_kind = ApbAccess::flush_pending;
      read.expect_mask = 0x1ff;
      read.what = "FLUSH after a serializing commit";
      apb_queue_.push_back(read);
    }
    ser_ = Serialize();
    reconfig_open_ = true;
    reconfig_lane_open_ = true;
    reconfig_epoch_ = fetch_epoch_;
    reconfig_shown_ = 0;
    reconfig_presented_ = request_.presented;
    reconfig_restart_ = ser.restart & ((1ull << 56) - 1);
    check.kind = "serialize";
  } else {
    rdr_kinds_[kind_value] = request_.kind == kRefetch ? "refetch" : "mispredict";
    if (request_.kind == kMispredict && options_.refetch_mispredicted &&
        random_.chance(options_.refetch_mispredicted)) {
      refetch_mispredicted_pending_ = true;
      refetch_mispredicted_step_ = request_.step;
    }
    // the rest of a block after a not-taken mispredict may exit through a slot that the repair
    // takes from the block's predecode
    if (request_.kind == kMispredict && !request_.taken) misfetched_.insert(ftq_idx);
    event.kind = request_.kind == kRefetch ? FetchModel::Kind::refetch : FetchModel::Kind::mispredict;
    event.pc = request_.pc;
    event.taken = request_.taken;
    event.target = request_.target;
    check.kind = request_.label;
    restarts_.erase(std::remove_if(restarts_.begin(), restarts_.end(),
                                   [](const RestartSample &old) { return !old.window.complete(); }),
                    restarts_.end());
    RestartSample sample;
    sample.label = request_.label;
    sample.window = RestartWindow(request_.presented);
    sample.step = arch_;
    sample.warm = warm_start(corrected_start());
    sample.hold_first = seen.block_valid && !seen.room;
    hold_first_windows_ += sample.hold_first;
    restarts_.push_back(sample);
    if (request_.kind == kRefetch) restart_steps_.insert(request_.step);
  }
  std::string error = model_->redirect(event);
  if (!error.empty()) fail("reference model: " + error);
  if (event.kind != FetchModel::Kind::refetch && history_observable()) {
    history_pending_ = check;
    history_sample_next_ = true;
  }
  history_dropped_ += history_checks_.size();
  history_checks_.clear();
  Request applied = request_;
  request_ = Request();
  discarding_ = false;
  if (queued_.active) {
    request_ = queued_;
    queued_ = Request();
    discarding_ = true;
  }
  if (full_) full_->redirected(applied);
}

std::string Testbench::compare_state(const HistoryCheck &check, const ObservedState &state, const Expected &expected) {
  char text[300];
  uint64_t bits = std::min<uint64_t>(64, std::min(expected.count, state.count));
  uint64_t mask = bits >= 64 ? ~0ull : (1ull << bits) - 1;
  bool counts_agree = std::min<uint64_t>(expected.count, 64) == std::min<uint64_t>(state.count, 64);
  if (!counts_agree || ((expected.history ^ state.history) & mask)) {
    std::snprintf(text, sizeof text,
                  "history after %s redirect of entry %u (cycle %llu): %llu bits %016llx, model %llu bits %016llx",
                  check.kind.c_str(), check.ftq_idx, (unsigned long long)check.cycle, (unsigned long long)state.count,
                  (unsigned long long)state.history, (unsigned long long)expected.count,
                  (unsigned long long)expected.history);
    return text;
  }
  unsigned size = options_.ras_entries;
  // the pointer of a disabled stack is not specified, so the stack is not compared after it has been disabled
  if (stack_unspecified_) return "";
  if (state.pointer % size != expected.stack.pointer % size) {
    std::snprintf(text, sizeof text, "stack pointer after %s redirect of entry %u (cycle %llu) is %llu, model %u",
                  check.kind.c_str(), check.ftq_idx, (unsigned long long)check.cycle, (unsigned long long)state.pointer,
                  expected.stack.pointer);
    return text;
  }
  uint64_t top_mask = (1ull << 56) - 1;
  if (!expected.stack.top_known()) stack_tops_unknown_++;
  if (expected.stack.top_known() && ((state.top ^ expected.stack.top()) & top_mask)) {
    std::snprintf(text, sizeof text, "stack top after %s redirect of entry %u (cycle %llu) is %llx, model %llx",
                  check.kind.c_str(), check.ftq_idx, (unsigned long long)check.cycle, (unsigned long long)state.top,
                  (unsigned long long)expected.stack.top());
    return text;
  }
  return "";
}

void Testbench::check_history() {
  for (size_t i = 0; i < history_checks_.size();) {
    const HistoryCheck &check = history_checks_[i];
    if (!model_->settled(check.ftq_idx, check.min_sequence)) {
      i++;
      continue;
    }
    Expected expected = model_->expected_after(check.ftq_idx, check.min_sequence);
    std::string mismatch;
    for (unsigned sample = 0; sample < check.sampled; sample++) {
      mismatch = compare_state(check, check.samples[sample], expected);
      if (mismatch.empty()) break;
    }
    if (!mismatch.empty()) fail(mismatch);
    history_checked_++;
    history_checks_.erase(history_checks_.begin() + i);
  }
}

void Testbench::observe_fetch(const Observation &seen) {
  if (!seen.fire) return;
  fires_++;
  if (!first_fire_cycle_) first_fire_cycle_ = cycle_;
  last_fire_cycle_ = cycle_;
  measured_fires_++;
  unsigned idx = seen.fire_idx;
  unsigned offset = seen.fire_offset;
  fetch_pc_last_ = seen.fire_pc & ((1ull << 56) - 1);
  uint64_t epoch = seen.fire_epoch;
  uint64_t pc = seen.fire_pc;
  char text[200];
  note("fetch entry %u offset %u epoch %llu pc %llx", idx, offset, (unsigned long long)epoch, (unsigned long long)pc);

  if (first_fetch_) {
    if (pc != (steps_.front().pc & ((1ull << 56) - 1))) {
      std::snprintf(text, sizeof text, "first fetch after reset at %llx, reset pc %llx", (unsigned long long)pc,
                    (unsigned long long)steps_.front().pc);
      fail(text);
    }
    first_fetch_ = false;
  } else if (fetch_epoch_known_ && epoch == fetch_epoch_) {
    if (idx != (last_fetch_idx_ + 1) % options_.ftq_entries) {
      std::snprintf(text, sizeof text, "FTQ entry %u fetched after entry %u in one epoch", idx, last_fetch_idx_);
      fail(text);
    }
  } else if (expect_restart_fetch_) {
    if (idx != restart_fetch_idx_ || offset != restart_fetch_offset_) {
      std::snprintf(text, sizeof text, "first fetch of a new epoch from entry %u offset %u, redirect named %u offset %u",
                    idx, offset, restart_fetch_idx_, restart_fetch_offset_);
      fail(text);
    }
    expect_restart_fetch_ = false;
  } else {
    std::snprintf(text, sizeof text, "fetch epoch changed without a redirect (entry %u)", idx);
    fail(text);
  }
  if (directed()) directed_fetch(seen);
  fetch_epoch_known_ = true;
  fetch_epoch_ = epoch;
  last_fetch_idx_ = idx;

  if (reconfig_open_ && pc == reconfig_restart_) {
    uint64_t taken = cycle_ - reconfig_presented_;
    uint64_t shown = (reconfig_shown_ ? reconfig_shown_ : cycle_) - reconfig_presented_;
    reconfig_max_ = std::max(reconfig_max_, taken);
    reconfig_shown_max_[reconfig_kind_] = std::max(reconfig_shown_max_[reconfig_kind_], shown);
    reconfig_accept_max_[reconfig_kind_] = std::max(reconfig_accept_max_[reconfig_kind_], taken);
    reconfig_kind_count_[reconfig_kind_]++;
    reconfig_count_++;
    reconfig_open_ = false;
    last_reconfig_ = taken;
    note("restart block of the serializing commit fetched after %llu cycles", (unsigned long long)taken);
    if (options_.measure == "reconfig") {
      ApbAccess read;
      read.address = kRegReconfCycles;
      read.expect_kind = ApbAccess::reconf_cycles;
      read.expect_mask = ~0u;
      read.what = "RECONF_CYCLES";
      apb_queue_.push_back(read);
    }
  }
}

// Every cycle from the redirect to the fifth block goes to the window of each redirect still open. A cycle
// without a fetch is charged to a hold when the corrected block waited for its entry or final selection had no
// FTQ room in the cycle before, to the cache when F0 offered a block that it did not take, to a BTB miss once a
// misfetch has corrected a block of the window, and to a training steal that held final selection in the cycle
// before.
void Testbench::observe_restart(const Observation &seen) {
  bool restart_kind = seen.redirect && seen.kind != kRdrMisfetch && seen.kind != kRdrRefetch;
  RestartCycle cycle;
  cycle.fire = seen.fire;
  cycle.cache_wait = seen.fetch_valid && !seen.fetch_ready;
  cycle.steal = previous_.table_stall;
  cycle.hold = (restart_kind && !seen.entry_free) || seen.entry_wait || (previous_.block_valid && !previous_.room) ||
               previous_.entry_wait;
  uint64_t pc = seen.fire_pc & ((1ull << 56) - 1);

  // a table stall of the cycle before, within the five cycles after the newest back-end redirect
  if (previous_.table_stall && !restarts_.empty()) {
    const RestartSample &newest = restarts_.back();
    uint64_t offset = cycle_ - 1 - newest.window.presented();
    if (cycle_ - 1 > newest.window.presented() && offset <= RestartWindow::kQuietCycles) {
      static const char *const kTableNames[EarlyStalls::kTables] = {"conditional predictor", "BTB",
                                                                    "indirect predictor", "decode tables"};
      EarlyStalls &stalls = early_stalls_;
      stalls.cycles++;
      stalls.by_offset[offset]++;
      for (unsigned table = 0; table < EarlyStalls::kTables; table++)
        stalls.by_table[table] += (previous_.stall_tables >> table) & 1;
      bool half = previous_.training_used > 8;
      stalls.queue_half += half;
      stalls.cbp_record += previous_.cbp_training;
      stalls.btb_record += previous_.btb_training;
      stalls.no_training += !half && !previous_.cbp_training && !previous_.btb_training && !previous_.training_used;
      std::string tables;
      for (unsigned table = 0; table < EarlyStalls::kTables; table++)
        if ((previous_.stall_tables >> table) & 1) tables += std::string(tables.empty() ? "" : " and ") + kTableNames[table];
      char text[300];
      std::snprintf(text, sizeof text,
                    "%s stall in cycle %llu, r+%llu after the %s redirect of cycle %llu, training queue %u, "
                    "conditional predictor record %d, BTB record %d",
                    tables.c_str(), (unsigned long long)(cycle_ - 1), (unsigned long long)offset, newest.label.c_str(),
                    (unsigned long long)newest.window.presented(), previous_.training_used, previous_.cbp_training,
                    previous_.btb_training);
      note("%s", text);
      if (stalls.first.empty()) stalls.first = text;
    }
  }

  for (RestartSample &sample : restarts_) {
    if (sample.window.complete() || cycle_ <= sample.window.presented()) continue;
    RestartCycle own = cycle;
    own.btb_miss = sample.misfetch;
    sample.window.step(cycle_, own);
    if (seen.fire) {
      sample.pcs.push_back(pc);
      if (sample.pcs.size() > 1 && !warm_start(pc)) sample.warm = false;
    } else {
      note("no fetch after the %s redirect of cycle %llu: %s", sample.label.c_str(),
           (unsigned long long)sample.window.presented(), kRestartCauseNames[sample.window.last_cause()]);
    }
    if (sample.window.complete())
      note("restart %s from cycle %llu: first block after %llu cycles, %llu bubbles%s", sample.label.c_str(),
           (unsigned long long)sample.window.presented(), (unsigned long long)sample.window.delay(),
           (unsigned long long)sample.window.bubbles(), sample.misfetch ? ", misfetch" : "");
  }
}

std::string Testbench::restart_report(bool &target_met) {
  std::map<std::string, RestartKind> kinds = restart_kinds(false);
  RestartKind all;
  for (const auto &entry : kinds) {
    const RestartKind &kind = entry.second;
    all.count += kind.count;
    all.met += kind.met;
    all.warm += kind.warm;
    all.warm_met += kind.warm_met;
    all.timed += kind.timed;
    all.timed_met += kind.timed_met;
    all.restart_bubbles += kind.restart_bubbles;
    all.delay += kind.delay;
    all.worst_delay = std::max(all.worst_delay, kind.worst_delay);
    all.bubbles += kind.bubbles;
    all.worst_bubbles = std::max(all.worst_bubbles, kind.worst_bubbles);
    for (unsigned cause = 0; cause < kCauses; cause++) all.causes[cause] += kind.causes[cause];
  }
  print_restart_kinds(false);
  const EarlyStalls &stalls = early_stalls_;
  std::printf("table stalls in the five cycles after a back-end redirect: %llu cycles; conditional predictor %llu, "
              "BTB %llu, indirect predictor %llu, decode tables %llu; at r+1..r+5 %llu %llu %llu %llu %llu; with "
              "the training queue more than half full %llu, with a conditional predictor training record %llu, with "
              "a BTB training record %llu, with no training work %llu%s%s\n",
              (unsigned long long)stalls.cycles, (unsigned long long)stalls.by_table[0],
              (unsigned long long)stalls.by_table[1], (unsigned long long)stalls.by_table[2],
              (unsigned long long)stalls.by_table[3], (unsigned long long)stalls.by_offset[1],
              (unsigned long long)stalls.by_offset[2], (unsigned long long)stalls.by_offset[3],
              (unsigned long long)stalls.by_offset[4], (unsigned long long)stalls.by_offset[5],
              (unsigned long long)stalls.queue_half, (unsigned long long)stalls.cbp_record,
              (unsigned long long)stalls.btb_record, (unsigned long long)stalls.no_training,
              stalls.first.empty() ? "" : "; first: ", stalls.first.c_str());
  target_met = all.warm > 0 && all.warm_met == all.warm && all.timed_met == all.timed;
  std::string causes;
  for (unsigned cause = 0; cause < kCauses; cause++)
    causes += std::string(cause ? ", " : "") + kRestartCauseNames[cause] + " " + std::to_string(all.causes[cause]);
  char text[900];
  std::snprintf(text, sizeof text,
                "%u of %u warm redirects with a free entry and a ready cache met the restart target, "
                "%u of %u over all, %u of %u on warm blocks kept the restart timing (%llu bubbles of the restart "
                "itself) (corrected block after %.2f cycles, worst %llu; %.2f bubbles in five blocks, "
                "worst %llu; idle cycles by cause: %s)",
                all.warm_met, all.warm, all.met, all.count, all.timed_met, all.timed,
                (unsigned long long)all.restart_bubbles, all.count ? double(all.delay) / all.count : 0.0,
                (unsigned long long)all.worst_delay, all.count ? double(all.bubbles) / all.count : 0.0,
                (unsigned long long)all.worst_bubbles, causes.c_str());
  return text;
}

}  // namespace gm

namespace gm {

// under partitioning a predicted target must be one that the owner in effect has trained. Targets are compared
// instead of addresses because one owner's entries may alias between branches.
void Testbench::check_owner_prediction(const Lane &lane) {
  if (lane.exc) return;
  Cti kind = decode(lane.bits).cti;
  bool direct = kind == Cti::cond || kind == Cti::jump || kind == Cti::call;
  bool indirect = kind == Cti::ijmp || kind == Cti::icall;
  // after a trap that flushed the BTB, no prediction is excused, not even in the first cycles
  bool settled = cycle_ > config_changed_ + 4 || strict_owner_check_;
  if (strict_owner_check_) strict_owner_lanes_++;
  if (kind == Cti::ret && !(ctrl_active_ & kCtrlRasEnable) && settled) {
    ras_off_returns_++;
    if (lane.pred_taken) {
      ras_off_taken_++;
      char message[120];
      std::snprintf(message, sizeof message, "return at %llx predicted taken while RAS_EN is clear",
                    (unsigned long long)lane.pc);
      fail(message);
    }
  }
  if (!direct && !indirect) return;
  bool corrected = misfetched_.count(lane.ftq_idx) != 0;
  uint32_t current = owner();
  char text[240];

  if (direct && !(ctrl_active_ & kCtrlBtbEnable) && settled) {
    btb_off_transfers_++;
    if (lane.pred_taken && !corrected) {
      btb_off_taken_++;
      std::snprintf(text, sizeof text, "taken %s predicted at %llx while BTB_EN is clear", cti_name(kind),
                    (unsigned long long)lane.pc);
      fail(text);
    }
  }
  if (indirect && !(ctrl_active_ & kCtrlIjpEnable) && settled) {
    ijp_off_indirect_++;
    if (lane.pred_taken) {
      ijp_off_taken_++;
      std::snprintf(text, sizeof text, "%s at %llx predicted to %llx while IJP_EN is clear", cti_name(kind),
                    (unsigned long long)lane.pc, (unsigned long long)lane.pred_target);
      fail(text);
    }
  }

  // a block corrected by predecode may leave its direct transfers in the BTB, owned by the owner in effect
  if (direct && corrected) {
    if ((ctrl_active_ & kCtrlBtbEnable) && lane.pred_taken) btb_targets_[current].insert(lane.pred_target);
    return;
  }
  if (!lane.pred_taken || !(ctrl_active_ & kCtrlPartition) || !settled) return;
  const std::set<uint64_t> &trained = direct ? btb_targets_[current] : ijp_targets_[current];
  owner_checked_++;
  if (!trained.count(lane.pred_target)) {
    std::snprintf(text, sizeof text,
                  "%s at %llx predicted to %llx for owner priv %u context %u, a target that owner has not trained "
                  "into the %s",
                  cti_name(kind), (unsigned long long)lane.pc, (unsigned long long)lane.pred_target, current >> 4,
                  current & 15, direct ? "BTB" : "indirect predictor");
    fail(text);
  }
}

void Testbench::train_owner(const Record &record) {
  const Step &step = steps_[record.step];
  if (step.trap || record.step + 1 >= steps_.size()) return;
  Insn insn = decode(step.bits);
  if (!is_cti(insn.cti) || insn.cti == Cti::ret) return;
  uint64_t target = steps_[record.step + 1].pc;
  if (target == step.pc + insn.length) return;
  RecentCommit commit;
  commit.target = target;
  commit.indirect = insn.cti == Cti::ijmp || insn.cti == Cti::icall;
  commit.owner = owner();
  commit.cycle = cycle_;
  if (ctrl_active_ & kCtrlBtbEnable) btb_targets_[commit.owner].insert(target);
  if (commit.indirect && (ctrl_active_ & kCtrlIjpEnable)) ijp_targets_[commit.owner].insert(target);
  note("commit trains target %llx for owner %02x, ctrl %03x", (unsigned long long)target, commit.owner, ctrl_active_);
  recent_commits_.push_back(commit);
  while (!recent_commits_.empty() && recent_commits_.front().cycle + 128 < cycle_) recent_commits_.pop_front();
}

// records still queued when a table is enabled again may train it, so commits of the last 128 cycles count as
// trained. A flush or a change of policy discards everything trained before it.
void Testbench::apply_owner_config(uint32_t ctrl_before, uint32_t flushes) {
  owners_seen_.insert(owner());
  note("owner %02x, ctrl %03x, flushes %03x", owner(), ctrl_active_, flushes);
  if (ctrl_before != ctrl_active_) enable_changes_++;
  config_changed_ = cycle_;
  bool policy = (ctrl_before ^ ctrl_active_) & kCtrlPolicy;
  bool btb_flush = (flushes & kFlushBtb) || policy;
  bool ijp_flush = flushes & kFlushIjp;
  if (btb_flush) btb_targets_.clear();
  if (ijp_flush) ijp_targets_.clear();
  table_flushes_ += btb_flush + ijp_flush;
  bool btb_enabled = !(ctrl_before & kCtrlBtbEnable) && (ctrl_active_ & kCtrlBtbEnable);
  bool ijp_enabled = !(ctrl_before & kCtrlIjpEnable) && (ctrl_active_ & kCtrlIjpEnable);
  for (const RecentCommit &commit : recent_commits_) {
    if (commit.cycle + 128 < cycle_) continue;
    if (btb_enabled && !btb_flush) btb_targets_[commit.owner].insert(commit.target);
    if (ijp_enabled && !ijp_flush && commit.indirect) ijp_targets_[commit.owner].insert(commit.target);
  }
}

}  // namespace gm
