#include "gm_tb_tpf.h"

#include <algorithm>
#include <cstdio>

#include "gm_tb.h"

namespace gm {

namespace {

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "%llx", (unsigned long long)value);
  return text;
}

constexpr uint32_t kTpfEnable = GM_IFU_CTRL_TPF_EN_MASK;
constexpr uint32_t kFlushTpf = GM_IFU_FLUSH_TPF_MASK;
constexpr unsigned kHoldCycles = 300;
constexpr unsigned kFinalWait = 2000;
enum ChangeKind { kKeptFlush, kKeptDisable, kKeptOwner };

}  // namespace

TpfCheck::TpfCheck(Testbench &bench) : bench_(bench) {
  const Options &options = bench_.options_;
  checking_ = options.tpf_check;
  uint64_t pass = bench_.image_.symbol("tpf_pass");
  for (size_t i = 0; pass && i < bench_.steps_.size(); i++)
    if (bench_.steps_[i].pc == pass) pass_steps_.push_back(i);
  uint64_t shared = bench_.image_.symbol("tpf_shared");
  if (shared) model_.shared_line = shared >> 6;
}

void TpfCheck::fail(const std::string &reason) { bench_.fail("temporal prefetcher: " + reason); }

bool TpfCheck::probes() {
  if (!checking_) return true;
  const std::string top = "TOP.gm_ifu.";
  trigger_valid_ = Probe(top + "gm_icache_tpf_trig_valid");
  trigger_line_ = Probe(top + "gm_icache_tpf_trig_line");
  trigger_hit_ = Probe(top + "gm_tpf_trig_hit");
  fill_valid_ = Probe(top + "gm_icache_tpf_fill_valid");
  fill_line_ = Probe(top + "gm_icache_tpf_fill_line");
  restart_ = Probe(top + "u_tpf.gm_tpf_restart");
  push_valid_ = Probe(top + "u_tpf.gm_tpf_push_valid");
  push_line_ = Probe(top + "u_tpf.gm_tpf_push_line");
  fill_hinted_ = Probe(top + "gm_icache_tpf_fill_hinted");
  fill_record_ = Probe(top + "gm_icache_tpf_fill_rec_en");
  fill_miss_ = Probe(top + "gm_icache_tpf_fill_l2miss");
  bool ready = true;
  for (const Probe *probe : {&trigger_valid_, &trigger_line_, &trigger_hit_, &fill_valid_, &fill_line_, &fill_hinted_,
                             &fill_record_, &fill_miss_, &restart_, &push_valid_, &push_line_}) {
    if (probe->found()) continue;
    fail("observation point " + probe->path() + " is missing");
    ready = false;
  }
  return ready;
}

void TpfCheck::reset() {
  model_.reset();
  model_.configure(true, false, bench_.owner());
  counts_at_reset_ = model_.counts();
  final_state_ = 0;
  last_trigger_ = bench_.cycle_;
  for (Burst &burst : bursts_) burst = Burst();
  triggers_.clear();
  fills_.clear();
  change_pending_ = false;
  fence_now_ = false;
  was_valid_ = false;
  idle_with_hints_ = 0;
  after_first_pass_ = false;
  cycles_ = stall_cycles_ = fetch_misses_ = hints_sent_ = 0;
  pass_cycles_ = pass_stalls_ = pass_misses_ = 0;
  step_ = 0;
  step_since_ = 0;
  bench_.hint_port_->held = false;
}

// the rows start with the prefetcher off, or with partitioning on, through one serializing commit
void TpfCheck::after_reset() {
  const Options &options = bench_.options_;
  uint32_t ctrl = bench_.ctrl_pending_;
  if (options.tpf_off || (options.tpf_compare && phase_ == 0)) ctrl &= ~kTpfEnable;
  if (options.tpf_case == "owners") ctrl |= kCtrlPartition;
  if (ctrl != bench_.ctrl_pending_) queue_write(kRegCtrl, ctrl);
}

void TpfCheck::queue_write(unsigned address, uint32_t data) {
  ApbAccess write;
  write.write = true;
  write.address = address;
  write.data = data;
  if (address == kRegCtrl) bench_.ctrl_pending_ = data;
  if (address == kRegContext) bench_.context_pending_ = data;
  if (address == kRegFlush) bench_.flush_pending_ |= data;
  bench_.apb_queue_.push_back(write);
  bench_.want_synthetic_ser_ = true;
}

bool TpfCheck::want_reset() {
  if (!reset_wanted_) return false;
  reset_wanted_ = false;
  resets_done_++;
  return true;
}

bool TpfCheck::another_phase() {
  if (!bench_.options_.tpf_compare || phase_ != 0) return false;
  Figures &figures = figures_[0];
  figures.cycles = cycles_;
  figures.stalls = stall_cycles_;
  figures.misses = fetch_misses_;
  figures.late_cycles = cycles_ - pass_cycles_;
  figures.late_stalls = stall_cycles_ - pass_stalls_;
  figures.late_misses = fetch_misses_ - pass_misses_;
  if (!after_first_pass_) fail("the disabled run never reached its second pass");
  phase_ = 1;
  bench_.l2_->lines.clear();
  return true;
}

void TpfCheck::drive() {
  uint64_t cycle = bench_.cycle_;
  bool ready = bench_.hint_port_->ready(cycle);
  // an access in the first cycle after a reset
  if (resets_done_ && cycle == bench_.reset_release_) ready = true;
  hint_ready_ = ready;
  bench_.dut_->gm_ifu_hint_ready = ready;
  if (cycle >= bench_.reset_release_) directed();
}

void TpfCheck::sample() {
  Vgm_ifu &dut = *bench_.dut_;
  Sampled &now = now_;
  now = Sampled();
  now.hint_valid = dut.gm_ifu_hint_valid;
  now.hint_addr = dut.gm_ifu_hint_addr;
  now.hint_ready = hint_ready_;
  l2_user_ = bench_.l2_->current().user;
  now.ar_fire = dut.gm_ifu_ar_valid && dut.gm_ifu_ar_ready;
  now.ar_id = dut.gm_ifu_ar_id;
  now.ar_addr = dut.gm_ifu_ar_addr;
  now.ar_cache = dut.gm_ifu_ar_cache;
  now.r_fire = dut.gm_ifu_r_valid && dut.gm_ifu_r_ready;
  now.r_id = dut.gm_ifu_r_id;
  now.r_resp = dut.gm_ifu_r_resp;
  now.r_last = dut.gm_ifu_r_last;
  now.fetch_stall = bench_.fetch_valid_.read() && !bench_.fetch_ready_.read();
  if (checking_) {
    now.trigger = trigger_valid_.read();
    now.trigger_line = trigger_line_.read();
    now.trigger_hit = trigger_hit_.read();
    now.fill = fill_valid_.read();
    now.fill_line = fill_line_.read();
    now.fill_hinted = fill_hinted_.read();
    now.fill_record = fill_record_.read();
    now.fill_miss = fill_miss_.read();
    now.restart = restart_.read();
    now.push = push_valid_.read();
    now.push_line = push_line_.read();
  }
  sampled_ = true;
}

void TpfCheck::serialized(uint32_t ctrl_before, uint32_t flushes, uint32_t owner_before, unsigned command) {
  uint32_t ctrl = bench_.ctrl_active_;
  change_pending_ = true;
  change_.flush = flushes & kFlushTpf;
  change_.enable = ctrl & kTpfEnable;
  change_.partition = ctrl & kCtrlPartition;
  change_.owner = bench_.owner();
  fence_now_ = command == kCommandFenceI;
  change_before_owner_ = owner_before;
  if (((ctrl ^ ctrl_before) & kCtrlPartition) && owner_before == change_.owner &&
      (model_.hint_queue() || model_.stream_active()))
    partition_changes_++;
  if (presented_now()) {
    if (change_.flush) kept_after_[kKeptFlush]++;
    if ((ctrl_before & kTpfEnable) && !change_.enable) kept_after_[kKeptDisable]++;
    if (owner_before != change_.owner) kept_after_[kKeptOwner]++;
  }
}

void TpfCheck::apply_change(uint64_t cycle) {
  for (Burst &burst : bursts_) {
    if (!burst.active) continue;
    if (change_.flush) burst.record_enable = false;
    if (fence_now_ && burst.cacheable) {
      if (burst.trigger_cycle < cycle) burst.poisoned = true;
      else burst.maybe_poisoned = true;
    }
  }
  for (Trigger &trigger : triggers_) {
    if (trigger.matched) continue;
    if (change_.flush) trigger.record_enable = false;
    if (fence_now_) {
      if (trigger.cycle < cycle) trigger.poisoned = true;
      else trigger.maybe_poisoned = true;
    }
  }
  // a burst that has ended but whose fill is not reported yet may count as in flight
  for (Fill &fill : fills_) {
    if (change_.flush) fill.record_known = false;
    if (fence_now_) fill.optional = true;
  }
  model_.change(cycle, change_, presented_now());
  last_change_ = cycle;
}

void TpfCheck::edge() {
  if (!sampled_) return;
  sampled_ = false;
  uint64_t cycle = bench_.cycle_;
  Sampled &now = now_;

  // hint port rules
  if (now.hint_valid && (now.hint_addr & 63)) fail("hint address " + hex(now.hint_addr) + " has bits 5:0 set");
  if (was_valid_ && !was_ready_ && (!now.hint_valid || now.hint_addr != was_addr_))
    fail("hint " + hex(was_addr_) + " was withdrawn or changed before it was sent");
  bool sent = now.hint_valid && now.hint_ready;
  was_valid_ = now.hint_valid;
  was_addr_ = now.hint_addr;
  was_ready_ = now.hint_ready;

  cycles_++;
  stall_cycles_ += now.fetch_stall;
  if (now.r_fire && now.r_last && l2_user_) fetch_misses_++;
  if (sent) {
    hints_sent_++;
    bench_.hint_port_->take(cycle, now.hint_addr & ~63ull, *bench_.l2_);
  }

  // pass boundaries
  if (pass_steps_.size() > 1 && !after_first_pass_ && bench_.arch_ >= pass_steps_[1]) {
    after_first_pass_ = true;
    pass_cycles_ = cycles_;
    pass_stalls_ = stall_cycles_;
    pass_misses_ = fetch_misses_;
  }

  if (!checking_) {
    change_pending_ = false;
    return;
  }
  unsigned owner_now = change_pending_ ? change_before_owner_ : bench_.owner();

  // triggers, answered from the window as it stood before any change of this cycle
  if (now.trigger) {
    last_trigger_ = cycle;
    bool hinted = model_.trigger(cycle, now.trigger_line, owner_now, change_pending_);
    if (hinted != now.trigger_hit)
      fail("trigger of line " + hex(now.trigger_line) + " answered " + (now.trigger_hit ? "hinted" : "not hinted") +
           " where the window gives " + (hinted ? "hinted" : "not hinted"));
    bench_.note("trigger of line %llx answered %d, model %d", (unsigned long long)now.trigger_line, now.trigger_hit,
                hinted);
    // three queued triggers within 16 cycles of the end of four fills in consecutive cycles, while their
    // records take the index port
    if (!hinted && !change_pending_ && (bench_.ctrl_active_ & kTpfEnable)) {
      queued_cycles_.push_back(cycle);
      if (queued_cycles_.size() > 3) queued_cycles_.pop_front();
      if (queued_cycles_.size() == 3 && max_fill_run_ >= 4 && queued_cycles_.front() > last_fill_run_end_ &&
          cycle <= last_fill_run_end_ + 16)
        trigger_bursts_++;
    }
    Trigger trigger;
    trigger.cycle = cycle;
    trigger.line = now.trigger_line;
    trigger.owner = owner_now;
    trigger.hinted = hinted;
    trigger.record_enable = !(change_pending_ && change_.flush);
    triggers_.push_back(trigger);
  }
  while (!triggers_.empty() && triggers_.front().matched) triggers_.pop_front();
  if (!triggers_.empty() && triggers_.front().cycle + 400 < cycle) {
    fail("trigger of line " + hex(triggers_.front().line) + " in cycle " + std::to_string(triggers_.front().cycle) +
         " issued no cacheable burst");
    triggers_.pop_front();
  }

  // bursts and their triggers
  if (now.ar_fire) {
    Burst &burst = bursts_[now.ar_id & 3];
    burst = Burst();
    burst.active = true;
    burst.line = now.ar_addr >> 6;
    burst.cacheable = now.ar_cache == 0xf;
    if (burst.cacheable) {
      for (Trigger &trigger : triggers_) {
        if (trigger.matched || trigger.line != burst.line) continue;
        trigger.matched = true;
        burst.triggered = true;
        burst.trigger_cycle = trigger.cycle;
        burst.owner = trigger.owner;
        burst.hinted = trigger.hinted;
        burst.record_enable = trigger.record_enable;
        burst.poisoned = trigger.poisoned;
        burst.maybe_poisoned = trigger.maybe_poisoned;
        break;
      }
      if (!burst.triggered) fail("cacheable burst for line " + hex(burst.line) + " without a trigger");
      bench_.note("burst ID %u for line %llx, trigger in cycle %llu, hinted %d", now.ar_id,
                  (unsigned long long)burst.line, (unsigned long long)burst.trigger_cycle, burst.hinted);
    } else {
      uncached_bursts_++;
    }
  }

  // restart, pushes, the presented hint and the sent one
  if (now.restart) {
    bench_.note("stream restart");
    std::string problem = model_.restart(cycle);
    if (!problem.empty()) fail(problem);
    bench_.note("%s", model_.last_restart_text_.c_str());
  }
  size_t queued_before = model_.hint_queue();
  if (now.push) {
    bench_.note("push of line %llx", (unsigned long long)now.push_line);
    std::string problem = model_.push(cycle, now.push_line, sent ? 1 : 0);
    if (!problem.empty()) fail(problem);
    if (bench_.ctrl_active_ & kCtrlPartition) owner_checked_++;
  }
  if (now.hint_valid) {
    std::string problem = model_.presented(now.hint_addr >> 6);
    if (!problem.empty()) fail(problem);
  }
  if (queued_before && !now.hint_valid) {
    if (++idle_with_hints_ > 2) fail("the hint queue holds lines and the port presents none");
  } else {
    idle_with_hints_ = 0;
  }
  if (sent) {
    bench_.note("hint %llx sent", (unsigned long long)now.hint_addr);
    std::string problem = model_.send(now.hint_addr >> 6);
    if (!problem.empty()) fail(problem);
  }

  if (change_pending_) apply_change(cycle);
  change_pending_ = false;

  // read beats, in the order of their last beats
  if (now.r_fire)
    bench_.note("read beat ID %u resp %u last %d RUSER %d", now.r_id, now.r_resp, now.r_last, l2_user_);
  if (now.fill)
    bench_.note("fill of line %llx, L2 miss %d, hinted %d, record enable %d", (unsigned long long)now.fill_line,
                now.fill_miss, now.fill_hinted, now.fill_record);
  if (now.r_fire) {
    Burst &burst = bursts_[now.r_id & 3];
    if (!burst.active) {
      fail("read beat for ID " + std::to_string(now.r_id) + " with no burst");
    } else {
      burst.beats++;
      burst.bad = burst.bad || now.r_resp != 0;
      if (now.r_last) {
        if (burst.cacheable && burst.bad) error_bursts_++;
        if (burst.cacheable && burst.poisoned) poisoned_bursts_++;
        if (burst.cacheable && l2_user_ && !burst.record_enable) flushed_misses_++;
        if (burst.cacheable && !burst.bad && !burst.poisoned) {
          Fill fill;
          fill.line = burst.line;
          fill.owner = burst.owner;
          fill.hinted = burst.hinted;
          fill.record_enable = burst.record_enable;
          fill.l2_miss = l2_user_;
          fill.optional = burst.maybe_poisoned;
          fill.cycle = cycle;
          fills_.push_back(fill);
        }
        burst.active = false;
      }
    }
  }
  if (now.fill) {
    while (!fills_.empty() && fills_.front().optional && fills_.front().line != now.fill_line) fills_.pop_front();
    if (fills_.empty()) {
      fail("fill of line " + hex(now.fill_line) + " reported with no cacheable burst ended");
    } else {
      Fill fill = fills_.front();
      fills_.pop_front();
      if (fill.line != now.fill_line)
        fail("fill of line " + hex(now.fill_line) + " reported where the next ended burst is for line " + hex(fill.line));
      if (now.fill_hinted != fill.hinted)
        fail("fill of line " + hex(fill.line) + " carries a hinted bit other than its trigger's answer");
      if (!fill.record_known) fill.record_enable = now.fill_record;
      if (now.fill_record != fill.record_enable)
        fail("fill of line " + hex(fill.line) + " carries a record-enable bit other than the flushes give");
      if (now.fill_miss != fill.l2_miss)
        fail("fill of line " + hex(fill.line) + " carries L2-miss bit " + std::to_string(now.fill_miss) +
             " where RUSER of its last beat was " + std::to_string(fill.l2_miss));
      model_.fill(cycle, fill.line, fill.owner, fill.hinted, fill.record_enable, fill.l2_miss);
      fill_run_ = last_fill_ + 1 == cycle ? fill_run_ + 1 : 1;
      max_fill_run_ = std::max(max_fill_run_, fill_run_);
      if (fill_run_ >= 4) last_fill_run_end_ = cycle;
      last_fill_ = cycle;
    }
  }
  while (!fills_.empty() && fills_.front().optional && fills_.front().cycle + 64 < cycle) fills_.pop_front();
  if (!fills_.empty() && fills_.front().cycle + 64 < cycle) {
    fail("burst for line " + hex(fills_.front().line) + " ended in cycle " + std::to_string(fills_.front().cycle) +
         " and no fill was reported");
    fills_.pop_front();
  }

  std::string problem = model_.idle_check(cycle);
  if (!problem.empty()) fail(problem);
  for (const std::string &text : model_.take_problems()) fail(text);

  // status counters, read about every thousand cycles
  if (cycle % 1000 == 0 && bench_.apb_queue_.empty()) queue_reads(false);
}

// the drop count at the end is bounded from below only when every trigger of the last lookup bound
// has been looked up, and every queued trigger that had to hit restarted the stream or was dropped
void TpfCheck::queue_reads(bool final) {
  register_reads_++;
  bool settled = bench_.cycle_ > last_trigger_ + model_.lookup_bound;
  ApbAccess hints;
  hints.address = GM_IFU_TPF_HINTS;
  hints.what = "TPF_HINTS";
  uint64_t low = hints_sent_;
  hints.check = [this, low](uint32_t value) -> std::string {
    if (value >= low && value <= hints_sent_) return "";
    return "TPF_HINTS reads " + std::to_string(value) + " where " + std::to_string(low) + " to " +
           std::to_string(hints_sent_) + " hints were sent";
  };
  bench_.apb_queue_.push_back(hints);

  ApbAccess drops;
  drops.address = GM_IFU_TPF_TRIGGER_DROPS;
  drops.what = "TPF_TRIGGER_DROPS";
  uint64_t must_hit = model_.counts().must_hit - counts_at_reset_.must_hit;
  uint64_t changes = model_.counts().changes - counts_at_reset_.changes;
  drops.check = [this, final, settled, must_hit, changes](uint32_t value) -> std::string {
    register_drops_ = value;
    if (value && bench_.options_.tpf_no_drops)
      return "TPF_TRIGGER_DROPS reads " + std::to_string(value) + ", and a queue of one entry per MSHR drops nothing here";
    const TpfModel::Counts &counts = model_.counts();
    uint64_t possible = counts.drops_possible - counts_at_reset_.drops_possible;
    uint64_t queued = counts.queued - counts_at_reset_.queued;
    uint64_t restarts = counts.lookups_hit - counts_at_reset_.lookups_hit;
    // a restart takes one queued trigger, so the rest bound the drops
    uint64_t high = std::min(possible, queued > restarts ? queued - restarts : 0);
    if (value > high)
      return "TPF_TRIGGER_DROPS reads " + std::to_string(value) + " where at most " + std::to_string(high) +
             " triggers since reset could have been dropped (" + std::to_string(possible) +
             " found the queue possibly full, " + std::to_string(queued) + " queued or dropped, " +
             std::to_string(restarts) + " restarts)";
    if (!final || !bench_.options_.tpf_drop_count) return "";
    drops_read_at_end_ = true;
    if (!settled) return "TPF_TRIGGER_DROPS was read at the end while triggers were still being looked up";
    // a change clears at most four queued triggers
    uint64_t unserved = restarts + 4 * changes;
    uint64_t low = must_hit > unserved ? must_hit - unserved : 0;
    if (value >= low) return "";
    return "TPF_TRIGGER_DROPS reads " + std::to_string(value) + " where " + std::to_string(must_hit) +
           " queued triggers found their line in the index and " + std::to_string(restarts) + " restarts and " +
           std::to_string(changes) + " changes leave at least " + std::to_string(low) + " dropped";
  };
  bench_.apb_queue_.push_back(drops);

  ApbAccess hinted;
  hinted.address = GM_IFU_TPF_HINTED_FILLS;
  hinted.what = "TPF_HINTED_FILLS";
  uint64_t hinted_low = model_.counts().hinted_records - counts_at_reset_.hinted_records;
  hinted.check = [this, hinted_low](uint32_t value) -> std::string {
    uint64_t high = model_.counts().hinted_records - counts_at_reset_.hinted_records;
    uint64_t optional = model_.counts().optional_records - counts_at_reset_.optional_records;
    if (value + optional >= hinted_low && value <= high) return "";
    return "TPF_HINTED_FILLS reads " + std::to_string(value) + " where the model recorded " +
           std::to_string(hinted_low) + " to " + std::to_string(high) + " hinted fills since reset";
  };
  bench_.apb_queue_.push_back(hinted);
}

// the counters are read once more after the trace, once triggers have stopped for the lookup bound or
// after a limit when the front end keeps missing
bool TpfCheck::finished() {
  if (!checking_) return true;
  uint64_t cycle = bench_.cycle_;
  bool idle = bench_.apb_queue_.empty() && !bench_.apb_busy_;
  switch (final_state_) {
    case 0:
      final_since_ = cycle;
      final_state_ = 1;
      return false;
    case 1:
      if (cycle <= last_trigger_ + model_.lookup_bound && cycle < final_since_ + kFinalWait) return false;
      if (!idle) return false;
      queue_reads(true);
      final_state_ = 2;
      return false;
    case 2:
      if (!idle) return false;
      final_state_ = 3;
      return true;
    default:
      return true;
  }
}

void TpfCheck::directed() {
  const std::string &kind = bench_.options_.tpf_case;
  uint64_t cycle = bench_.cycle_;
  HintPort &port = *bench_.hint_port_;
  bool busy = bench_.want_synthetic_ser_ || !bench_.apb_queue_.empty() || bench_.apb_busy_;
  if (kind.empty() || bench_.trace_done_) return;

  if (kind == "hold") {
    // hold ready low behind a full hint queue, apply a change with a hint presented, then let it go
    static const unsigned kinds[3] = {kKeptFlush, kKeptDisable, kKeptOwner};
    unsigned round = step_ / 4;
    if (round >= 3) return;
    switch (step_ % 4) {
      case 0:
        if (now_.hint_valid && model_.stream_active() && cycle > last_change_ + 200) {
          port.held = true;
          step_since_ = cycle;
          step_++;
        }
        break;
      case 1:
        if (cycle < step_since_ + kHoldCycles || busy) break;
        if (kinds[round] == kKeptFlush) queue_write(kRegFlush, kFlushTpf);
        if (kinds[round] == kKeptDisable) queue_write(kRegCtrl, bench_.ctrl_pending_ & ~kTpfEnable);
        if (kinds[round] == kKeptOwner) queue_write(kRegContext, (bench_.context_pending_ + 5) & 15);
        step_since_ = cycle;
        step_++;
        break;
      case 2:
        if (last_change_ > step_since_ && cycle > last_change_ + 50) {
          port.held = false;
          if (kinds[round] == kKeptDisable) queue_write(kRegCtrl, bench_.ctrl_pending_ | kTpfEnable);
          step_since_ = cycle;
          step_++;
        }
        break;
      case 3:
        if (cycle > step_since_ + 100) step_++;
        break;
    }
  } else if (kind == "flush_miss") {
    // FLUSH.TPF while a cacheable burst is out, every few thousand cycles
    if (busy || cycle < last_change_ + 3000) return;
    for (const Burst &burst : bursts_) {
      if (!burst.active || !burst.cacheable) continue;
      queue_write(kRegFlush, kFlushTpf);
      last_change_ = cycle;
      break;
    }
  } else if (kind == "partition") {
    // PART_EN turned over with the stream busy and no change of owner
    if (busy || cycle < last_change_ + 2500 || !(model_.hint_queue() || model_.stream_active())) return;
    queue_write(kRegCtrl, bench_.ctrl_pending_ ^ kCtrlPartition);
    last_change_ = cycle;
  } else if (kind == "cache_off") {
    // one stretch with IC_EN clear after the first pass
    if (busy || !after_first_pass_) return;
    if (step_ == 0) {
      queue_write(kRegCtrl, bench_.ctrl_pending_ & ~kCtrlCacheEnable);
      step_since_ = cycle;
      step_ = 1;
    } else if (step_ == 1 && cycle > step_since_ + 6000) {
      queue_write(kRegCtrl, bench_.ctrl_pending_ | kCtrlCacheEnable);
      step_ = 2;
    }
  } else if (kind == "owners") {
    // two owners take turns on the same code with partitioning on
    if (busy || cycle < last_change_ + 4000) return;
    queue_write(kRegContext, bench_.context_pending_ == 0 ? next_context_ : 0);
    last_change_ = cycle;
  } else if (kind == "reset") {
    // a reset while the stream has lines to send
    if (resets_done_ >= 2 || model_.record_count() < 64) return;
    if (now_.hint_valid && model_.stream_active()) {
      resets_mid_stream_++;
      reset_wanted_ = true;
    }
  }
}

void TpfCheck::need(const std::string &event, uint64_t count, std::string &text, bool &met) {
  for (const std::string &needed : bench_.options_.tpf_need) {
    if (needed != event) continue;
    if (count) continue;
    met = false;
    text += (text.empty() ? "" : "; ") + std::string("case not reached: ") + event;
  }
}

void TpfCheck::report(std::string &text, bool &met) {
  const TpfModel::Counts &counts = model_.counts();
  const Options &options = bench_.options_;
  std::string own;
  char line[2000];
  std::snprintf(line, sizeof line,
                "%llu fetch stall cycles, %llu L2 misses seen by fetch, %llu cycles, %llu hints sent",
                (unsigned long long)stall_cycles_, (unsigned long long)fetch_misses_, (unsigned long long)cycles_,
                (unsigned long long)hints_sent_);
  own = line;
  const L2Model &l2 = *bench_.l2_;
  const HintPort &port = *bench_.hint_port_;
  std::snprintf(line, sizeof line,
                "; L2 model: %llu misses, %llu reads that joined a hint's fetch, %llu lines replaced; hint port: %llu "
                "fetched, %llu dropped as held, %llu dropped at the fetch limit, %llu outside memory, ready held low "
                "for %llu cycles",
                (unsigned long long)l2.misses, (unsigned long long)l2.late_hinted,
                (unsigned long long)l2.lines.evictions, (unsigned long long)port.fetched,
                (unsigned long long)port.dropped_present, (unsigned long long)port.dropped_busy,
                (unsigned long long)port.dropped_outside, (unsigned long long)port.held_cycles);
  std::string models = line;
  if (options.tpf_compare) {
    const Figures &off = figures_[0];
    uint64_t late_misses = fetch_misses_ - pass_misses_;
    std::snprintf(line, sizeof line,
                  "gm_tpf disabled: %llu fetch stall cycles, %llu L2 misses seen by fetch, %llu cycles (after the "
                  "first pass %llu, %llu, %llu); enabled: %llu, %llu, %llu (after the first pass %llu, %llu, %llu), "
                  "%llu hints sent",
                  (unsigned long long)off.stalls, (unsigned long long)off.misses, (unsigned long long)off.cycles,
                  (unsigned long long)off.late_stalls, (unsigned long long)off.late_misses,
                  (unsigned long long)off.late_cycles, (unsigned long long)stall_cycles_,
                  (unsigned long long)fetch_misses_, (unsigned long long)cycles_,
                  (unsigned long long)(stall_cycles_ - pass_stalls_), (unsigned long long)late_misses,
                  (unsigned long long)(cycles_ - pass_cycles_), (unsigned long long)hints_sent_);
    own = line;
    if (phase_ != 1 || !after_first_pass_) {
      met = false;
      own += "; the enabled run did not complete its first pass";
    } else if (late_misses >= off.late_misses) {
      met = false;
      own += "; the enabled run does not have fewer L2 misses seen by fetch after the first pass";
    }
  }
  if (checking_) {
    std::snprintf(line, sizeof line,
                  "; model: %llu triggers (%llu in the window), %llu lookups queued (%llu that had to hit, %llu possibly dropped, "
                  "%llu read in TPF_TRIGGER_DROPS), %llu restarts "
                  "(%llu stopped at the first record, %llu of them stale), %llu "
                  "pushes (longest stream %llu), %llu sends, %llu fills (longest run of consecutive cycles %llu), %llu records (%llu hinted, "
                  "%llu hinted after leaving the window, %llu optional), %llu changes (%llu kept hints, %llu hints "
                  "cleared), hint queue full %llu times, %llu streams from the shared line, %llu pushes checked "
                  "against the owner; %llu uncached, %llu failed and %llu poisoned bursts, %llu L2 misses whose "
                  "record a flush disabled, %llu PART_EN changes with a busy stream, kept after flush %llu, disable "
                  "%llu, owner change %llu, %llu resets in mid-stream, %llu register reads, %llu times three queued "
                  "triggers after four consecutive fills",
                  (unsigned long long)counts.triggers, (unsigned long long)counts.window_hits,
                  (unsigned long long)counts.queued, (unsigned long long)counts.must_hit,
                  (unsigned long long)counts.drops_possible,
                  (unsigned long long)register_drops_, (unsigned long long)counts.restarts,
                  (unsigned long long)counts.first_record_failed, (unsigned long long)counts.stale_first_record,
                  (unsigned long long)counts.pushes, (unsigned long long)counts.longest_stream,
                  (unsigned long long)counts.sends,
                  (unsigned long long)counts.fills, (unsigned long long)max_fill_run_,
                  (unsigned long long)counts.records, (unsigned long long)counts.hinted_records,
                  (unsigned long long)counts.late_hinted_records, (unsigned long long)counts.optional_records,
                  (unsigned long long)counts.changes, (unsigned long long)counts.kept_hints,
                  (unsigned long long)counts.cleared_hints, (unsigned long long)counts.hint_queue_full,
                  (unsigned long long)counts.shared_line_streams, (unsigned long long)owner_checked_,
                  (unsigned long long)uncached_bursts_, (unsigned long long)error_bursts_,
                  (unsigned long long)poisoned_bursts_, (unsigned long long)flushed_misses_,
                  (unsigned long long)partition_changes_, (unsigned long long)kept_after_[kKeptFlush],
                  (unsigned long long)kept_after_[kKeptDisable], (unsigned long long)kept_after_[kKeptOwner],
                  (unsigned long long)resets_mid_stream_, (unsigned long long)register_reads_,
                  (unsigned long long)trigger_bursts_);
    own += line;
  }
  need("stream", counts.restarts, own, met);
  need("advance", counts.window_hits, own, met);
  need("long_stream", counts.longest_stream > 2 * TpfModel::kWindow, own, met);
  need("first_record_failed", counts.first_record_failed, own, met);
  need("stale", counts.stale_first_record, own, met);
  need("wrapped", model_.record_count() > TpfModel::kRecords, own, met);
  need("hint_queue_full", counts.hint_queue_full, own, met);
  need("hinted_record", counts.hinted_records, own, met);
  need("late_hinted_record", counts.late_hinted_records, own, met);
  need("shared_line", counts.shared_line_streams, own, met);
  need("consecutive_fills", max_fill_run_ >= 4, own, met);
  need("kept_flush", kept_after_[kKeptFlush], own, met);
  need("kept_disable", kept_after_[kKeptDisable], own, met);
  need("kept_owner", kept_after_[kKeptOwner], own, met);
  need("flushed_miss", flushed_misses_, own, met);
  need("partition_change", partition_changes_, own, met);
  need("uncached", uncached_bursts_, own, met);
  need("poisoned", poisoned_bursts_, own, met);
  need("error_burst", error_bursts_, own, met);
  need("reset_mid_stream", resets_mid_stream_, own, met);
  need("owner_checked", owner_checked_, own, met);
  need("drops", register_drops_, own, met);
  need("trigger_burst", trigger_bursts_, own, met);
  if (options.tpf_drop_count && !drops_read_at_end_) {
    met = false;
    own += "; TPF_TRIGGER_DROPS was not read after the trace";
  }
  own += models;
  bool wanted = options.tpf_check || options.tpf_compare || !options.tpf_case.empty() || !options.tpf_need.empty();
  if (wanted)
    text += (text.empty() ? "" : "; ") + own;
  else
    std::fprintf(stderr, "%s: %s\n", options.name.c_str(), own.c_str());
}

}  // namespace gm
