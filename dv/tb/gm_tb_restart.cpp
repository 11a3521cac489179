#include <algorithm>
#include <cstdio>
#include <cstring>
#include <string>
#include <vector>

#include "gm_tb.h"

namespace gm {

namespace {

constexpr uint64_t kAddressMask = (1ull << 56) - 1;
constexpr unsigned kFiveBlocks = 5;

bool needs_resolve(Cti type) { return type == Cti::cond || type == Cti::ijmp || type == Cti::icall || type == Cti::ret; }

}  // namespace

bool Testbench::directed() const {
  return !options_.inject.empty() || options_.streaming || options_.younger_resolve || options_.redirect_pair ||
         options_.full_ftq || options_.misfetch_race || options_.no_warm_misfetch || options_.order_test ||
         options_.held_misfetch;
}

// gm_iag_adv_p0 is the documented advance of the final-selection register
bool Testbench::directed_probes() {
  advance_ = Probe("TOP.gm_ifu.gm_iag_adv_p0");
  if (advance_.found()) return true;
  fail("observation point " + advance_.path() + " is missing, so the directed restart stimulus cannot be timed");
  return false;
}

void Testbench::directed_setup() {
  std::string error;
  arch_blocks_ = partition(steps_, false, error);
  if (!error.empty()) fail("architectural blocks: " + error);
  arch_block_of_.assign(steps_.size(), SIZE_MAX);
  for (size_t block = 0; block < arch_blocks_.size(); block++) {
    size_t end = block + 1 < arch_blocks_.size() ? arch_blocks_[block + 1].first_step : steps_.size();
    for (size_t step = arch_blocks_[block].first_step; step < end; step++) arch_block_of_[step] = block;
  }
  for (const Step &step : steps_) executed_.insert(step.pc & kAddressMask);
}

void Testbench::track_advance(const Observation &seen) {
  streak_ = seen.advance ? streak_ + 1 : 0;
  low_streak_ = seen.advance ? 0 : low_streak_ + 1;
  if (held_watch_ && cycle_ <= held_watch_ + 3 && cycle_ > held_watch_ && !seen.advance &&
      blocks_.size() + 2 < options_.ftq_entries) {
    held_restarts_++;
    held_watch_ = 0;
  }
}

bool Testbench::resolve_pending(size_t step) const {
  for (const Resolve &resolve : resolves_)
    if (resolve.step == step && resolve.kind == kResolved) return true;
  return false;
}

// everything after the point is replayed by the redirect, so its records, blocks and resolves are dropped
void Testbench::squash_after(size_t index, bool keep_point) {
  Record point = records_[index];
  std::vector<Resolve> kept;
  for (const Resolve &resolve : resolves_)
    if (resolve.step < point.step || (keep_point && resolve.step == point.step)) kept.push_back(resolve);
  resolves_ = kept;
  records_.resize(keep_point ? index + 1 : index);
  while (!blocks_.empty() && blocks_.back().id != point.block) blocks_.pop_back();
  if (!blocks_.empty()) {
    BackBlock &block = blocks_.back();
    block.count = 0;
    block.unresolved = 0;
    block.complete = false;
    for (const Record &record : records_)
      if (record.block == point.block) block.count++;
    for (const Resolve &resolve : resolves_)
      if (resolve.block == point.block) block.unresolved++;
    if (block.count == 0) blocks_.pop_back();
  }
  last_entry_ = (!blocks_.empty() && blocks_.back().id == point.block) ? point.ftq_idx :
                (point.ftq_idx - 1) & (options_.ftq_entries - 1);
  arch_ = keep_point ? point.step + 1 : point.step;
  discarding_ = true;
}

void Testbench::refetch_at(size_t index, const std::string &label) {
  const Record &point = records_[index];
  Resolve refetch;
  refetch.due = cycle_;
  refetch.block = point.block;
  refetch.step = point.step;
  refetch.ftq_idx = point.ftq_idx;
  refetch.offset = point.offset;
  refetch.slot = point.slot;
  refetch.kind = kRefetch;
  refetch.label = label;
  squash_after(index, false);
  resolves_.push_back(refetch);
}

// a mispredict that carries the architectural outcome, which the interface allows for any instruction
void Testbench::inject_mispredict(size_t index, bool taken) {
  Record point = records_[index];
  const Step &next = steps_[point.step + 1];
  squash_after(index, true);
  resolves_.erase(std::remove_if(resolves_.begin(), resolves_.end(),
                                 [&](const Resolve &resolve) { return resolve.step == point.step; }),
                  resolves_.end());
  Resolve resolve;
  resolve.due = cycle_;
  resolve.block = point.block;
  resolve.step = point.step;
  resolve.ftq_idx = point.ftq_idx;
  resolve.offset = point.offset;
  resolve.slot = point.slot;
  resolve.kind = kMispredict;
  resolve.taken = taken;
  resolve.target = taken ? next.pc : 0;
  resolve.pred_taken = taken;
  resolve.label = taken ? "injected-taken" : "injected-nottaken";
  resolves_.push_back(resolve);

  BackBlock &block = blocks_.back();
  block.unresolved = 0;
  for (const Resolve &pending : resolves_)
    if (pending.block == block.id) block.unresolved++;
  block.complete = taken || !(point.slot_valid && point.slot == 0);
  if (block.complete) block.due = cycle_ + random_.range(0, options_.commit_delay);
}

void Testbench::inject_serialize(size_t index) {
  squash_after(index, true);
  const Record &point = records_.back();
  Serialize ser;
  ser.restart = steps_[point.step + 1].pc;
  ser.mode = steps_[point.step + 1].mode;
  ser.resume_step = point.step + 1;
  ser.synthetic = true;
  ser.injected = true;
  start_serialize(point, ser);
}

// picks the youngest record before the step limit that suits the kind, optionally only in one block
bool Testbench::inject_at(const std::string &kind, size_t first_step_limit, uint64_t only_block) {
  bool plain_mode = ctrl_pending_ == ctrl_active_ && context_pending_ == context_active_ && !flush_pending_ &&
                    apb_queue_.empty() && !apb_busy_ && !want_synthetic_ser_;
  for (size_t i = records_.size(); i-- > 0;) {
    const Record record = records_[i];
    if (record.step >= first_step_limit) continue;
    if (only_block && record.block != only_block) return false;
    const Step &step = steps_[record.step];
    if (step.trap || record.straddle || record.step + 1 >= steps_.size()) continue;
    const Step &next = steps_[record.step + 1];
    if (next.trap) continue;
    Insn insn = decode(step.bits);
    bool taken = next.pc != step.pc + insn.length;
    bool resolvable = !needs_resolve(insn.cti) || resolve_pending(record.step);
    bool chosen = false;
    if (kind == "taken" && is_cti(insn.cti) && taken && resolvable) {
      inject_mispredict(i, true);
      chosen = true;
    } else if (kind == "nottaken" && insn.cti == Cti::cond && !taken && record.slot_valid && record.slot == 0 &&
               resolvable) {
      inject_mispredict(i, false);
      chosen = true;
    } else if (kind == "refetch") {
      refetch_at(i, "injected-refetch");
      chosen = true;
    } else if (kind == "serialize" && plain_mode && !is_cti(insn.cti) && !insn.serializing && !taken &&
               next.mode == mode_ && !only_block) {
      inject_serialize(i);
      chosen = true;
    }
    if (chosen) {
      injected_++;
      injected_kinds_[kind]++;
      note("injected %s at pc %llx (entry %u offset %u)", kind.c_str(), (unsigned long long)step.pc, record.ftq_idx,
           record.offset);
      return true;
    }
  }
  return false;
}

void Testbench::inject() {
  if (options_.inject.empty() || options_.full_ftq) return;
  if (discarding_ || trace_done_ || ser_.active || request_.active || queued_.active) return;
  if (arch_ + 64 >= steps_.size() || streak_ < options_.streaming) return;
  for (const DirectedSample &sample : samples_)
    if (sample.fires.size() < kFiveBlocks) return;
  if (!random_.chance(options_.inject_rate)) return;
  const std::string &kind = options_.inject[random_.range(0, options_.inject.size() - 1)];
  inject_at(kind, SIZE_MAX, 0);
}

// a mispredict of a branch of the oldest uncommitted block, with its architectural outcome
bool Testbench::inject_at_head() {
  uint64_t head = blocks_.front().id;
  for (size_t i = records_.size(); i-- > 0;) {
    const Record record = records_[i];
    if (record.block != head) continue;
    const Step &step = steps_[record.step];
    if (step.trap || record.straddle || record.step + 1 >= steps_.size() || steps_[record.step + 1].trap) continue;
    Insn insn = decode(step.bits);
    bool taken = steps_[record.step + 1].pc != step.pc + insn.length;
    if (needs_resolve(insn.cti) && !resolve_pending(record.step)) continue;
    if (!(is_cti(insn.cti) && taken) && !(insn.cti == Cti::cond && record.slot_valid && record.slot == 0)) continue;
    inject_mispredict(i, taken);
    injected_++;
    injected_kinds_[taken ? "taken" : "nottaken"]++;
    note("injected %s at pc %llx of the head block (entry %u offset %u)", taken ? "taken" : "nottaken",
         (unsigned long long)step.pc, record.ftq_idx, record.offset);
    return true;
  }
  return false;
}

// commits and resolves are held until the FTQ is full, then the newest block is redirected twice,
// and optionally the head block after that, while the corrected block waits for the head's entry
void Testbench::full_ftq_step() {
  if (!options_.full_ftq) return;
  auto release = [&](bool done) {
    hold_commits_ = false;
    hold_resolves_ = false;
    full_phase_ = 0;
    full_next_ = cycle_ + random_.range(150, 300);
    if (done)
      full_done_++;
    else
      full_aborted_++;
  };
  bool quiet = cycle_ > last_lane_cycle_ + 8 && low_streak_ >= 8;
  switch (full_phase_) {
    case 0:
      if (cycle_ < full_next_ || discarding_ || request_.active || ser_.active || trace_done_ ||
          arch_ + 400 >= steps_.size())
        return;
      hold_commits_ = true;
      hold_resolves_ = true;
      full_phase_ = 1;
      full_since_ = cycle_;
      return;
    case 1:
    case 2: {
      if (cycle_ > full_since_ + 400) return release(false);
      if (discarding_ || request_.active || !quiet || blocks_.empty() || records_.empty()) return;
      if (full_phase_ == 2 && records_.back().step <= full_step_) return;
      uint64_t newest = blocks_.back().id;
      if (records_.back().block != newest) return;

      // a slot 0 branch resolved not taken leaves the second redirect to the same entry
      bool nottaken_first = random_.chance(500);
      const char *first = nottaken_first ? "nottaken" : "taken";
      const char *second = nottaken_first ? "taken" : "nottaken";
      if (!inject_at(first, SIZE_MAX, newest) && !inject_at(second, SIZE_MAX, newest)) return release(false);
      full_step_ = records_.back().step;
      full_phase_++;
      full_since_ = cycle_;
      return;
    }
    case 3:
      if (options_.full_ftq_head) {
        if (cycle_ > full_since_ + 400) return release(false);
        if (discarding_ || request_.active || !quiet || blocks_.empty()) return;
        if (!inject_at_head()) return release(false);
        full_phase_++;
        full_since_ = cycle_;
        return;
      }
      [[fallthrough]];
    default:
      if (request_.active) return;
      if (cycle_ > full_since_ + 60) release(true);
      return;
  }
}

void Testbench::directed_drive_early() {
  if (cycle_ < reset_release_ || !directed()) return;
  order_drive();
  full_ftq_step();
  if (pair_due_ == cycle_) {
    pair_due_ = 0;
    std::vector<std::string> kinds = {"taken", "nottaken", "refetch"};
    std::shuffle(kinds.begin(), kinds.end(), random_.engine);
    for (const std::string &kind : kinds) {
      if (std::find(options_.inject.begin(), options_.inject.end(), kind) == options_.inject.end()) continue;
      if (inject_at(kind, pair_step_, 0)) {
        resolves_.back().pair = true;
        pairs_++;
        break;
      }
    }
  }
  inject();
}

void Testbench::present_younger() {
  if (younger_due_ != cycle_) return;
  younger_due_ = 0;
  if (dut_->gm_ifu_ser_valid || (dut_->gm_ifu_res_valid & 2)) return;
  unsigned lane = (dut_->gm_ifu_res_valid & 1) ? 1 : 0;
  bool refetch = younger_presented_ % 2;
  set_bits(dut_->gm_ifu_res_ftq_idx, lane * idx_width_, idx_width_, younger_idx_);
  set_bits(dut_->gm_ifu_res_offset, lane * 4, 4, younger_offset_);
  set_bits(dut_->gm_ifu_res_slot, lane, 1, younger_slot_);
  set_bits(dut_->gm_ifu_res_kind, lane * 2, 2, refetch ? kRefetch : kMispredict);
  set_bits(dut_->gm_ifu_res_taken, lane, 1, refetch ? 0 : 1);
  set_bits(dut_->gm_ifu_res_target, lane * 64, 64, steps_.front().pc);
  dut_->gm_ifu_res_valid |= 1u << lane;
  younger_presented_++;
  note("younger %s presented for entry %u offset %u", refetch ? "refetch" : "mispredict", younger_idx_,
       younger_offset_);
}

// a redirect presented in this cycle arms the stimulus that must meet it one or more cycles later
void Testbench::on_presented() {
  const Request &request = queued_.active ? queued_ : request_;
  if (!request.active || request.presented != cycle_) return;
  if (request.injected) presented_injections_++;

  // a younger redirect in the next cycle names the youngest lane delivered so far
  if (options_.younger_resolve) {
    younger_idx_ = last_lane_.ftq_idx;
    younger_offset_ = last_lane_.offset;
    younger_slot_ = last_lane_.slot;
    if (younger_idx_ == request.ftq_idx && younger_offset_ <= request.offset) {
      younger_offset_ = request.offset + 1;
      younger_slot_ = 1;
    }
    if (younger_offset_ <= 15) younger_due_ = cycle_ + 1;
  }

  if (options_.redirect_pair && request.injected && !request.serialize && !queued_.active) {
    pair_due_ = cycle_ + 1 + pairs_ % 4;
    pair_step_ = request.step;
  }

  // a block that would misfetch, fetched before the redirect in the same epoch
  if (options_.misfetch_race)
    for (const Fire &fire : recent_fires_)
      if (fire.epoch == fetch_epoch_ && fire.cycle < cycle_ && !executed_.count(fire.pc))
        race_candidates_.push_back({fire.pc, cycle_ + 1 - fire.cycle});
}

void Testbench::directed_drive_late() {
  if (cycle_ < reset_release_ || !directed()) return;
  present_younger();
  order_present_younger();
  on_presented();
}

void Testbench::close_samples(const std::string &why, bool internal) {
  for (auto sample = samples_.begin(); sample != samples_.end();) {
    if (sample->fires.size() >= kFiveBlocks) {
      ++sample;
      continue;
    }
    if (sample->qualified && internal) {
      directed_met_[sample->kind].first++;
      note("misfetch in the five blocks after the %s redirect of cycle %llu (%s)", sample->kind.c_str(),
           (unsigned long long)sample->presented, sample->warm ? "warm" : "cold");
    }
    // a warm redirect that a misfetch interrupts misses the target, and the run goes on to give the figure
    if (sample->qualified && sample->warm && internal && first_warm_miss_.empty())
      first_warm_miss_ = "a misfetch (" + why + ") corrected block " + std::to_string(sample->fires.size() + 1) +
                         " of the five blocks after the warm " + sample->kind + " redirect presented in cycle " +
                         std::to_string(sample->presented);
    sample = samples_.erase(sample);
  }
}

void Testbench::directed_redirect(const Observation &seen, bool mine) {
  order_redirect(seen, mine);
  if (!seen.redirect) return;
  if (!mine) {
    // a misfetch of the newest allocated entry while final selection is held; whether that block is still in the
    // register is not visible from the probes, so the allocation index may lead it by one
    misfetches_counted_++;
    unsigned distance = (alloc_idx_.read() - seen.ftq_idx) & (options_.ftq_entries - 1);
    if (seen.kind == kRdrMisfetch && !seen.advance && distance <= 1) held_misfetches_++;
    if (seen.kind == kRdrMisfetch)
      held_distance_[(seen.advance ? 100 : 0) + ((alloc_idx_.read() - seen.ftq_idx) & (options_.ftq_entries - 1))]++;
    char text[120];
    std::snprintf(text, sizeof text, "entry %u in cycle %llu", seen.ftq_idx, (unsigned long long)cycle_);
    close_samples(text, true);
    for (auto fire = recent_fires_.rbegin(); fire != recent_fires_.rend(); ++fire) {
      if (fire->idx != seen.ftq_idx || fire->epoch != fetch_epoch_) continue;
      if (!executed_.count(fire->pc)) {
        misfetch_latency_.insert(unsigned(cycle_ - fire->cycle));
        misfetch_pcs_.insert(fire->pc);
      } else if (committed_pcs_[fire->pc] >= 8 && arch_ > steps_.size() / 4 && arch_ < steps_.size() * 9 / 10) {
        warm_misfetches_++;
        bool after_backend =
            std::find(backend_epochs_.begin(), backend_epochs_.end(), fire->epoch) != backend_epochs_.end();
        bool first = std::none_of(recent_fires_.begin(), recent_fires_.end(), [&](const Fire &other) {
          return other.epoch == fire->epoch && other.cycle < fire->cycle;
        });
        if (after_backend && first)
          warm_misfetch_corrected_++;
        else if (after_backend)
          warm_misfetch_following_++;
        if (first_warm_misfetch_.empty()) {
          char where[160];
          std::snprintf(where, sizeof where, "entry %u (block at %llx, fetched in cycle %llu) misfetched in cycle %llu",
                        seen.ftq_idx, (unsigned long long)fire->pc, (unsigned long long)fire->cycle,
                        (unsigned long long)cycle_);
          first_warm_misfetch_ = where;
        }
      }
      break;
    }
    return;
  }
  close_samples(request_.label, false);
  held_watch_ = request_.presented;
  mark_epoch_ = true;
  if (!request_.injected || options_.measure != "restart") return;

  DirectedSample sample;
  sample.presented = request_.presented;
  sample.old_epoch = fetch_epoch_;
  unsigned mask = options_.ftq_entries - 1;
  size_t step = request_.serialize ? request_.ser.resume_step - 1 : request_.step;
  sample.kind = request_.serialize ? "serialize" : request_.label.substr(9);
  bool rest = sample.kind == "nottaken" || sample.kind == "refetch";
  size_t block = step < arch_block_of_.size() ? arch_block_of_[step] : SIZE_MAX;
  bool usable = block != SIZE_MAX && block + kFiveBlocks + 1 < arch_blocks_.size() && step + 64 < steps_.size();
  if (usable && rest) {
    sample.first_idx = request_.ftq_idx;
    sample.first_pcs.push_back(arch_blocks_[block].start & kAddressMask);
    sample.first_pcs.push_back(steps_[sample.kind == "refetch" ? step : step + 1].pc & kAddressMask);
    for (size_t next = block + 1; next < block + kFiveBlocks; next++)
      sample.expected.push_back(arch_blocks_[next].start & kAddressMask);
  } else if (usable) {
    // the corrected block starts a block of its own, so the path after it is divided afresh
    std::string error;
    std::vector<Step> path(steps_.begin() + step + 1, steps_.begin() + step + 64);
    std::vector<ArchBlock> blocks = partition(path, false, error);
    usable = error.empty() && blocks.size() > kFiveBlocks;
    sample.first_idx = (request_.ftq_idx + 1) & mask;
    for (size_t next = 0; usable && next < kFiveBlocks; next++)
      (next ? sample.expected : sample.first_pcs).push_back(blocks[next].start & kAddressMask);
  }
  bool warm = step > steps_.size() / 8;
  bool room = blocks_.size() + 1 < options_.ftq_entries;
  sample.qualified = usable && warm && room && request_.streak >= options_.streaming;
  // warm as in every restart row: the corrected block and the four after it start where committed blocks started
  sample.warm = sample.qualified && warm_start(corrected_start());
  for (uint64_t pc : sample.expected) sample.warm = sample.warm && warm_start(pc);
  samples_.push_back(sample);
}

void Testbench::evaluate(DirectedSample &sample) {
  if (!sample.qualified) return;
  char text[240];
  const Fire &first = sample.fires[0];
  bool first_ok = first.idx == sample.first_idx &&
                  std::find(sample.first_pcs.begin(), sample.first_pcs.end(), first.pc) != sample.first_pcs.end();
  if (!first_ok) {
    std::snprintf(text, sizeof text,
                  "first block after the %s redirect presented in cycle %llu fetched from entry %u at %llx, "
                  "expected entry %u at %llx",
                  sample.kind.c_str(), (unsigned long long)sample.presented, first.idx, (unsigned long long)first.pc,
                  sample.first_idx, (unsigned long long)sample.first_pcs[0]);
    fail(text);
    return;
  }
  // a later block off the architectural path is a prediction that the back end corrects, so it only misses the
  // target
  for (size_t i = 1; i < kFiveBlocks; i++) {
    if (sample.fires[i].pc == sample.expected[i - 1]) continue;
    std::snprintf(text, sizeof text,
                  "block %zu after the warm %s redirect presented in cycle %llu fetched at %llx, the architectural "
                  "path is at %llx",
                  i + 1, sample.kind.c_str(), (unsigned long long)sample.presented,
                  (unsigned long long)sample.fires[i].pc, (unsigned long long)sample.expected[i - 1]);
    directed_met_[sample.kind].first++;
    if (sample.warm && first_warm_miss_.empty()) first_warm_miss_ = text;
    return;
  }
  bool next_cycle = first.cycle == sample.presented + 1;
  bool few_bubbles = sample.fires[kFiveBlocks - 1].cycle <= sample.presented + 6;
  auto &entry = directed_met_[sample.kind];
  entry.first++;
  if (next_cycle && few_bubbles) entry.second++;
  directed_evaluated_++;
  directed_delay_ += first.cycle - sample.presented;
  directed_bubbles_ += sample.fires[kFiveBlocks - 1].cycle - first.cycle - (kFiveBlocks - 1);
  note("%s %s redirect of cycle %llu: blocks in cycles %llu %llu %llu %llu %llu", sample.warm ? "warm" : "cold",
       sample.kind.c_str(), (unsigned long long)sample.presented, (unsigned long long)sample.fires[0].cycle,
       (unsigned long long)sample.fires[1].cycle, (unsigned long long)sample.fires[2].cycle,
       (unsigned long long)sample.fires[3].cycle, (unsigned long long)sample.fires[4].cycle);
}

void Testbench::directed_fetch(const Observation &seen) {
  Fire fire;
  fire.cycle = cycle_;
  fire.idx = seen.fire_idx;
  fire.pc = seen.fire_pc & kAddressMask;
  fire.epoch = seen.fire_epoch;
  recent_fires_.push_back(fire);
  while (recent_fires_.size() > 64) recent_fires_.pop_front();
  order_fetch(fire);
  if (mark_epoch_ && fire.epoch != fetch_epoch_) {
    backend_epochs_.push_back(fire.epoch);
    if (backend_epochs_.size() > 8) backend_epochs_.pop_front();
    mark_epoch_ = false;
  }

  // an entry still held by an uncommitted block is fetched again only to continue that block; while a redirect
  // is outstanding the fetched epoch may be one that it squashes
  if (options_.entry_check && !discarding_ && !request_.active && !queued_.active && !ser_.active)
    for (size_t i = 0; i < blocks_.size(); i++) {
      const BackBlock &block = blocks_[i];
      if (block.ftq_idx != fire.idx) continue;
      bool continued = i + 1 == blocks_.size() && !block.complete && !block.released;
      if (continued) continue;
      char text[160];
      std::snprintf(text, sizeof text, "FTQ entry %u fetched at %llx while it still holds an uncommitted block",
                    fire.idx, (unsigned long long)fire.pc);
      fail(text);
    }

  for (DirectedSample &sample : samples_) {
    if (sample.fires.size() >= kFiveBlocks || fire.epoch == sample.old_epoch) continue;
    if (!sample.fires.empty() && fire.epoch != sample.fires[0].epoch) continue;
    sample.fires.push_back(fire);
    if (sample.fires.size() == kFiveBlocks) evaluate(sample);
  }
  samples_.erase(std::remove_if(samples_.begin(), samples_.end(),
                                [](const DirectedSample &sample) { return sample.fires.size() >= kFiveBlocks; }),
                 samples_.end());
}

void Testbench::directed_report(std::string &text, bool &target_met) {
  char part[800];
  if (!options_.inject.empty()) {
    std::snprintf(part, sizeof part, "%s%llu redirects injected, %llu presented", text.empty() ? "" : "; ",
                  (unsigned long long)injected_, (unsigned long long)presented_injections_);
    text += part;
    for (const auto &entry : injected_kinds_) text += ", " + entry.first + " " + std::to_string(entry.second);
    if (presented_injections_ < options_.min_injections)
      fail("only " + std::to_string(presented_injections_) + " injected redirects were presented, " +
           std::to_string(options_.min_injections) + " needed");
  }
  if (options_.younger_resolve) {
    std::snprintf(part, sizeof part, "; %llu younger redirects presented in the cycle after a redirect",
                  (unsigned long long)younger_presented_);
    text += part;
    if (younger_presented_ < options_.min_injections)
      fail("only " + std::to_string(younger_presented_) + " younger redirects were presented");
  }
  if (options_.redirect_pair) {
    std::snprintf(part, sizeof part, "; %llu older redirects one to four cycles after another", (unsigned long long)pairs_);
    text += part;
    if (pairs_ < options_.min_injections) fail("only " + std::to_string(pairs_) + " redirect pairs were presented");
  }
  if (options_.full_ftq) {
    std::snprintf(part, sizeof part, "; %llu double redirects of the newest block with the FTQ full%s (%llu abandoned)",
                  (unsigned long long)full_done_, options_.full_ftq_head ? ", each followed by one of the head block" : "",
                  (unsigned long long)full_aborted_);
    text += part;
    if (full_done_ < std::max(1u, options_.min_injections))
      fail("the FTQ-full double redirect completed only " + std::to_string(full_done_) + " times");
  }
  if (options_.misfetch_race) {
    unsigned hits = 0;
    for (const auto &candidate : race_candidates_)
      if (misfetch_pcs_.count(candidate.first) && misfetch_latency_.count(unsigned(candidate.second))) hits++;
    std::string latencies;
    for (unsigned latency : misfetch_latency_) latencies += (latencies.empty() ? "" : ",") + std::to_string(latency);
    std::snprintf(part, sizeof part,
                  "; %u redirects presented one cycle before a pending misfetch (fetch to misfetch %s cycles, %zu "
                  "misfetching blocks)",
                  hits, latencies.empty() ? "never seen" : latencies.c_str(), misfetch_pcs_.size());
    text += part;
    if (hits < options_.misfetch_race)
      fail("a redirect met a misfetch in the next cycle only " + std::to_string(hits) + " times, " +
           std::to_string(options_.misfetch_race) + " needed");
  }
  if (options_.held_misfetch) {
    std::snprintf(part, sizeof part, "%s%llu of %llu misfetches named the newest allocated entry with final selection held",
                  text.empty() ? "" : "; ", (unsigned long long)held_misfetches_,
                  (unsigned long long)misfetches_counted_);
    text += part;
    std::string distances;
    for (const auto &entry : held_distance_)
      distances += (distances.empty() ? "" : " ") + std::string(entry.first >= 100 ? "advancing+" : "held+") +
                   std::to_string(entry.first % 100) + ":" + std::to_string(entry.second);
    std::printf("misfetches by allocation index minus misfetched entry: %s\n", distances.c_str());
    if (held_misfetches_ < options_.held_misfetch)
      fail("only " + std::to_string(held_misfetches_) + " misfetches of the newest entry with final selection held, " +
           std::to_string(options_.held_misfetch) + " needed");
  }
  if (options_.no_warm_misfetch) {
    std::snprintf(part, sizeof part,
                  "%s%llu misfetches on warm code (%llu of a corrected block, %llu later after a back-end redirect), "
                  "%llu restarts with the prediction side held",
                  text.empty() ? "" : "; ", (unsigned long long)warm_misfetches_,
                  (unsigned long long)warm_misfetch_corrected_, (unsigned long long)warm_misfetch_following_,
                  (unsigned long long)held_restarts_);
    text += part;
    if (warm_misfetches_) fail("misfetch on warm code: " + first_warm_misfetch_);
  }
  if (options_.measure == "restart" && !options_.inject.empty()) {
    unsigned total = 0;
    unsigned met = 0;
    unsigned warm_total = 0;
    unsigned warm_met = 0;
    unsigned timed = 0;
    unsigned timed_met = 0;
    std::string kinds;
    for (const auto &entry : restart_kinds(true)) {
      const RestartKind &kind = entry.second;
      total += kind.count;
      met += kind.met;
      warm_total += kind.warm;
      warm_met += kind.warm_met;
      timed += kind.timed;
      timed_met += kind.timed_met;
      kinds += ", " + entry.first + " warm " + std::to_string(kind.warm_met) + "/" + std::to_string(kind.warm) +
               " cold " + std::to_string(kind.met - kind.warm_met) + "/" + std::to_string(kind.count - kind.warm) +
               " timing " + std::to_string(kind.timed_met) + "/" + std::to_string(kind.timed);
    }
    std::snprintf(part, sizeof part,
                  "%u of %u warm and %u of %u cold injected redirects met the restart target, %u of %u on warm "
                  "blocks kept the restart timing%s; ",
                  warm_met, warm_total, met - warm_met, total - warm_total, timed_met, timed, kinds.c_str());
    text = part + text;
    if (!first_warm_miss_.empty()) text += "; first miss on the architectural path: " + first_warm_miss_;
    target_met = total >= std::max(1u, options_.min_injections) && warm_total > 0 && warm_met == warm_total &&
                 timed_met == timed;
    print_restart_kinds(true);
  }
}

}  // namespace gm

namespace gm {

namespace {

constexpr uint64_t kPcMask = (1ull << 56) - 1;
constexpr unsigned kMisfetchLatency = 6;
const char *const kReconfigKinds[4] = {"plain", "fence.i", "sfence.vma", "mode or register change"};

}  // namespace

// a block start is warm once a committed block has started there, so that its own BTB entry can exist
void Testbench::remember_block_start(uint64_t block) {
  bool first = true;
  for (const Record &record : records_) {
    if (record.block != block) continue;
    if (first) committed_block_starts_[(record.straddle ? record.pc + 2 : record.pc) & kPcMask]++;
    if (first || restart_steps_.erase(record.step))
      committed_starts_.insert((record.straddle ? record.pc + 2 : record.pc) & kPcMask);
    first = false;
  }
}

bool Testbench::warm_start(uint64_t pc) const { return committed_starts_.count(pc & kPcMask) != 0; }

// the block that a redirect's lookup starts from: the rest of a not-taken mispredict is predicted from its own
// block, every other corrected block from its own address
uint64_t Testbench::corrected_start() const {
  if (request_.serialize) return request_.ser.restart & kPcMask;
  if (request_.kind == kRefetch) return steps_[request_.step].pc & kPcMask;
  if (request_.taken) return request_.target & kPcMask;
  uint64_t block = 0;
  for (const Record &record : records_)
    if (record.step == request_.step) block = record.block;
  for (const Record &record : records_)
    if (record.block == block) return (record.straddle ? record.pc + 2 : record.pc) & kPcMask;
  return steps_[request_.step].pc & kPcMask;
}

// Each window of five blocks after a redirect must keep the restart's timing: every cycle without a block is
// charged to a stall, a BTB miss or a hold. The warm mode takes the windows of redirects after the warm-up step,
// the redirect mode those whose blocks start where committed blocks started.
std::string Testbench::window_report(bool &target_met) {
  uint64_t warm_step = options_.warmup ? options_.warmup : steps_.size() / 4;
  bool warm_mode = options_.window_check == "warm";
  std::map<std::string, std::pair<unsigned, unsigned>> kinds;
  unsigned windows = 0;
  unsigned checked = 0;
  unsigned failed = 0;
  uint64_t bubbles = 0;
  uint64_t causes[kCauses] = {};
  std::string first_failed;
  for (const RestartSample &sample : restarts_) {
    if (!sample.window.complete()) continue;
    windows++;
    bool in_scope = warm_mode ? sample.step >= warm_step : sample.warm;
    if (!in_scope) continue;
    checked++;
    for (unsigned cause = 0; cause < kCauses; cause++) causes[cause] += sample.window.charged(RestartCause(cause));
    unsigned extra = sample.window.restart_bubbles();
    kinds[sample.label].first++;
    kinds[sample.label].second += extra;
    bubbles += extra;
    if (!extra) continue;
    failed++;
    if (first_failed.empty()) {
      const std::vector<uint64_t> &fires = sample.window.fires();
      char where[240];
      std::snprintf(where, sizeof where,
                    ", first the %s redirect of cycle %llu with blocks in cycles %llu %llu %llu %llu %llu",
                    sample.label.c_str(), (unsigned long long)sample.window.presented(), (unsigned long long)fires[0],
                    (unsigned long long)fires[1], (unsigned long long)fires[2], (unsigned long long)fires[3],
                    (unsigned long long)fires[4]);
      first_failed = where;
    }
  }
  std::printf("bubbles of the restart itself in the five blocks after a redirect, per kind: windows, bubbles\n");
  for (const auto &entry : kinds)
    std::printf("  %-36s %5u %5u\n", entry.first.c_str(), entry.second.first, entry.second.second);
  std::string charged;
  for (unsigned cause = 0; cause < kCauses; cause++)
    charged += std::string(cause ? ", " : "") + kRestartCauseNames[cause] + " " + std::to_string(causes[cause]);
  char text[900];
  std::snprintf(text, sizeof text,
                "%u of %u windows of five blocks after a redirect checked (%s), %u with a bubble of the restart "
                "itself (%llu bubbles)%s; idle cycles by cause: %s",
                checked, windows, warm_mode ? ("after step " + std::to_string(warm_step)).c_str() : "warm blocks",
                failed, (unsigned long long)bubbles, first_failed.c_str(), charged.c_str());
  if (!checked) fail("no window of five blocks after a redirect was in scope, so the restart timing was not checked");
  target_met = target_met && failed == 0;
  return text;
}

// the restart block is presented at F0 when the queue offers it in the new epoch; it is accepted when the cache
// takes it, after any fill or walk that its lookup needs
void Testbench::observe_reconfig(const Observation &seen) {
  if (!reconfig_open_ || reconfig_shown_) return;
  if (seen.fetch_valid && (seen.fire_pc & kPcMask) == reconfig_restart_ && seen.fire_epoch != reconfig_epoch_) {
    reconfig_shown_ = cycle_;
    note("restart block of the serializing commit presented at F0 after %llu cycles",
         (unsigned long long)(cycle_ - reconfig_presented_));
  }
}

// the first instruction of the restart block at the decode port, after any fill the cache needed past F0
void Testbench::observe_reconfig_lane(const Lane &lane) {
  if (!reconfig_lane_open_ || (lane.pc & kPcMask) != reconfig_restart_) return;
  reconfig_lane_open_ = false;
  uint64_t delivered = cycle_ - reconfig_presented_;
  reconfig_deliver_max_[reconfig_kind_] = std::max(reconfig_deliver_max_[reconfig_kind_], delivered);
}

std::string Testbench::reconfig_report(bool &target_met) {
  uint64_t shown = 0;
  uint64_t accepted = 0;
  uint64_t delivered = 0;
  for (unsigned kind = 0; kind < 4; kind++) {
    shown = std::max(shown, reconfig_shown_max_[kind]);
    accepted = std::max(accepted, reconfig_accept_max_[kind]);
    delivered = std::max(delivered, reconfig_deliver_max_[kind]);
  }
  char text[700];
  std::snprintf(text, sizeof text,
                "restart block presented at F0 within %llu cycles (limit 24), accepted by the cache after any walk "
                "within %llu and its first instruction at decode after any fill within %llu, over %llu serializing "
                "commits; by kind, count and presented/accepted/decoded:",
                (unsigned long long)shown, (unsigned long long)accepted, (unsigned long long)delivered,
                (unsigned long long)reconfig_count_);
  std::string out = text;
  for (unsigned kind = 0; kind < 4; kind++) {
    std::snprintf(text, sizeof text, "%s %s %llu %llu/%llu/%llu", kind ? "," : "", kReconfigKinds[kind],
                  (unsigned long long)reconfig_kind_count_[kind], (unsigned long long)reconfig_shown_max_[kind],
                  (unsigned long long)reconfig_accept_max_[kind], (unsigned long long)reconfig_deliver_max_[kind]);
    out += text;
  }
  target_met = reconfig_count_ > 0 && shown <= 24;

  // a program that carries a command must have it measured
  bool fence = false;
  bool sfence = false;
  for (const Step &step : steps_) {
    if (step.trap) continue;
    Insn insn = decode(step.bits);
    fence = fence || insn.fence_i;
    sfence = sfence || insn.sfence_vma;
  }
  if ((fence && !reconfig_kind_count_[1]) || (sfence && !reconfig_kind_count_[2])) {
    out += "; a command of the program was never measured";
    target_met = false;
  }
  return out;
}

// per redirect kind, the redirects whose five blocks were fetched, split by the one warm condition of every
// restart row: the corrected block and the four after it start where committed blocks started, and no stall of
// the cache, hold or BTB miss is seen in the window
std::map<std::string, RestartKind> Testbench::restart_kinds(bool injected) const {
  std::map<std::string, RestartKind> kinds;
  for (const RestartSample &sample : restarts_) {
    if (!sample.window.complete()) continue;
    if (injected && sample.label.rfind("injected", 0) != 0 && sample.label != "serialize") continue;
    bool met = sample.window.target_met();
    bool warm = sample.eligible();
    RestartKind &kind = kinds[sample.label];
    kind.count++;
    kind.met += met;
    kind.warm += warm;
    kind.warm_met += warm && met;
    if (sample.warm) {
      kind.timed++;
      kind.timed_met += sample.window.timing_met();
      kind.restart_bubbles += sample.window.restart_bubbles();
    }
    kind.delay += sample.window.delay();
    kind.worst_delay = std::max(kind.worst_delay, sample.window.delay());
    kind.bubbles += sample.window.bubbles();
    kind.worst_bubbles = std::max(kind.worst_bubbles, sample.window.bubbles());
    for (unsigned cause = 0; cause < kCauses; cause++) kind.causes[cause] += sample.window.charged(RestartCause(cause));
  }
  return kinds;
}

void Testbench::print_restart_kinds(bool injected) {
  std::printf("restart per kind at FTQ %u: warm met/warm, cold met/cold, restart timing kept/windows on warm blocks "
              "with the bubbles of the restart itself, cycles to the corrected block (mean, worst), bubbles in five "
              "blocks (mean, worst), idle cycles by cause\n",
              options_.ftq_entries);
  for (const auto &entry : restart_kinds(injected)) {
    const RestartKind &kind = entry.second;
    std::printf("  %-36s warm %u/%u cold %u/%u timing %u/%u restart bubbles %llu  %.2f %llu  %.2f %llu ",
                entry.first.c_str(), kind.warm_met, kind.warm, kind.met - kind.warm_met, kind.count - kind.warm,
                kind.timed_met, kind.timed, (unsigned long long)kind.restart_bubbles, double(kind.delay) / kind.count,
                (unsigned long long)kind.worst_delay, double(kind.bubbles) / kind.count,
                (unsigned long long)kind.worst_bubbles);
    for (unsigned cause = 0; cause < kCauses; cause++)
      std::printf(" %s %llu,", kRestartCauseNames[cause], (unsigned long long)kind.causes[cause]);
    std::printf("\n");
  }
}

// the block after the corrected block: the target allows one bubble in the five blocks, wherever it falls
std::string Testbench::successor_report(bool &target_met) {
  std::map<uint64_t, unsigned> gaps;
  std::map<std::string, std::pair<unsigned, unsigned>> kinds;
  unsigned warm = 0;
  unsigned late = 0;
  unsigned late_missed = 0;
  std::string first_missed;
  for (const RestartSample &sample : restarts_) {
    if (!sample.window.complete() || !sample.eligible()) continue;
    const std::vector<uint64_t> &fires = sample.window.fires();
    uint64_t gap = fires[1] - fires[0];
    warm++;
    gaps[gap]++;
    kinds[sample.label].first++;
    if (gap > 1) {
      late++;
      kinds[sample.label].second++;
      if (!sample.window.target_met()) {
        late_missed++;
        if (first_missed.empty()) {
          char where[200];
          std::snprintf(where, sizeof where, ", first %s redirect of cycle %llu with blocks in cycles %llu %llu %llu "
                        "%llu %llu", sample.label.c_str(), (unsigned long long)sample.window.presented(),
                        (unsigned long long)fires[0], (unsigned long long)fires[1], (unsigned long long)fires[2],
                        (unsigned long long)fires[3], (unsigned long long)fires[4]);
          first_missed = where;
        }
      }
    }
  }
  std::string histogram;
  for (const auto &entry : gaps)
    histogram += (histogram.empty() ? "" : ", ") + std::to_string(entry.first) + " cycles " +
                 std::to_string(entry.second);
  std::string per_kind;
  for (const auto &entry : kinds)
    per_kind += (per_kind.empty() ? "" : ", ") + entry.first + " " + std::to_string(entry.second.second) + "/" +
                std::to_string(entry.second.first);
  char text[900];
  std::snprintf(text, sizeof text,
                "successor of the corrected block at the cache after %u warm redirects: %s; late in %u (%s), %u of "
                "them missing the restart target%s",
                warm, histogram.empty() ? "none" : histogram.c_str(), late, per_kind.c_str(), late_missed,
                first_missed.c_str());
  if (!warm) fail("no warm redirect completed its five blocks, so the successor was not measured");
  target_met = target_met && late_missed == 0;
  return text;
}

// redirect order, rule 1: a taken mispredict of a call is followed, with decode held, by a misfetch on its new
// path and then by a mispredict of a squashed instruction younger than the call, which must be dropped. Rule 2:
// a refetch inside a cold block, presented before the block's own misfetch, restarts at a block whose jump the
// record does not know; with decode held, its misfetch is met by a refetch of the first instruction of the same
// entry, which is older than the misfetch and must be applied.
void Testbench::order_drive() {
  if (!options_.order_test) return;
  if (order_hold_decode_) dut_->gm_ifu_dec_ready = 0;
  unsigned mask = options_.ftq_entries - 1;
  switch (order_.phase) {
    case OrderCase::idle: {
      if (discarding_ || request_.active || queued_.active || ser_.active || trace_done_) return;
      for (const Resolve &resolve : resolves_)
        if (resolve.kind != kResolved) return;
      if (cycle_ < order_.since + 30 || arch_ + 64 >= steps_.size()) return;
      // rule 2 starts in the cycle after a cold block was delivered, before that block's own misfetch
      if (options_.order_test == 2 && last_lane_cycle_ + 1 != cycle_) return;
      for (size_t i = records_.size(); i-- > 0;) {
        const Record &record = records_[i];
        const Step &step = steps_[record.step];
        if (step.trap || record.straddle) continue;
        Insn insn = decode(step.bits);
        if (options_.order_test == 1) {
          if ((insn.cti != Cti::call && insn.cti != Cti::icall) || i + 1 >= records_.size()) continue;
          if (needs_resolve(insn.cti) && !resolve_pending(record.step)) continue;
          const Record &after = records_[i + 1];
          if (after.ftq_idx != ((record.ftq_idx + 1) & mask)) continue;
          order_.ftq_idx = record.ftq_idx;
          order_.step = after.step;
          order_.lead = after.offset;
          order_.phase = OrderCase::first;
          order_.since = cycle_;
          order_hold_decode_ = true;
          dut_->gm_ifu_dec_ready = 0;
          inject_mispredict(i, true);
          note("order case 1: taken mispredict of the call at %llx (entry %u)", (unsigned long long)step.pc,
               record.ftq_idx);
          return;
        }
        if (is_cti(insn.cti) || record.offset < 3 || order_used_.count(step.pc)) continue;
        size_t earlier = records_.size();
        for (size_t j = i; j-- > 0 && records_[j].block == record.block;)
          if (records_[j].offset >= 1 && records_[j].offset + 2 <= record.offset) earlier = j;
        if (earlier == records_.size() || warm_start(records_[earlier].pc)) continue;
        // the rest of the block must hold a jump, which its record does not know before the block's misfetch
        bool jump = false;
        for (size_t next = record.step + 1; next < record.step + 8 && next < steps_.size(); next++) {
          Insn later = decode(steps_[next].bits);
          if (!is_cti(later.cti)) continue;
          jump = later.cti == Cti::jump && (steps_[next].pc >> 5) == (step.pc >> 5);
          break;
        }
        if (!jump) continue;
        order_used_.insert(step.pc);
        order_.ftq_idx = record.ftq_idx;
        order_.step = records_[earlier].step;
        order_.phase = OrderCase::first;
        order_.since = cycle_;
        order_hold_decode_ = true;
        dut_->gm_ifu_dec_ready = 0;
        refetch_at(i, "order-first");
        note("order case 2: refetch at %llx (entry %u offset %u) before its block misfetches",
             (unsigned long long)step.pc, record.ftq_idx, record.offset);
        return;
      }
      return;
    }
    case OrderCase::first:
    case OrderCase::misfetch:
      if (cycle_ > order_.since + 60) {
        order_missed_++;
        order_hold_decode_ = false;
        order_.phase = OrderCase::idle;
        order_.since = cycle_;
        note("order case abandoned");
      }
      return;
    case OrderCase::second: {
      if (options_.order_test != 2 || cycle_ < order_.due) return;
      if (request_.active || queued_.active) return;
      size_t index = records_.size();
      for (size_t i = 0; i < records_.size(); i++)
        if (records_[i].step == order_.step) index = i;
      if (index == records_.size()) {
        fail("the earlier instruction of the refetched entry left the back end before its refetch");
        order_hold_decode_ = false;
        order_.phase = OrderCase::idle;
        return;
      }
      refetch_at(index, "order-older");
      order_.phase = OrderCase::settle;
      order_.since = cycle_;
      order_.due = cycle_;
      note("order case 2: older refetch of entry %u offset %u presented %llu cycles after the fetch of the rest",
           records_[index].ftq_idx, records_[index].offset, (unsigned long long)(cycle_ - order_.fire_cycle));
      return;
    }
    case OrderCase::settle:
      if (options_.order_test == 2 && cycle_ > order_.since + 20) {
        order_hold_decode_ = false;
        order_.phase = OrderCase::idle;
        order_.since = cycle_;
      }
      if (options_.order_test == 1 && cycle_ > order_.since + 4) {
        order_hold_decode_ = false;
        order_done_++;
        order_.phase = OrderCase::idle;
        order_.since = cycle_;
      }
      return;
  }
}

// rule 1: the younger mispredict goes on the lane the back end leaves free, after the misfetch is applied
void Testbench::order_present_younger() {
  if (options_.order_test != 1 || order_.phase != OrderCase::second || cycle_ < order_.due) return;
  if (dut_->gm_ifu_ser_valid || (dut_->gm_ifu_res_valid & 2)) return;
  unsigned lane = (dut_->gm_ifu_res_valid & 1) ? 1 : 0;
  unsigned idx = (order_.ftq_idx + 1) & (options_.ftq_entries - 1);
  set_bits(dut_->gm_ifu_res_ftq_idx, lane * idx_width_, idx_width_, idx);
  set_bits(dut_->gm_ifu_res_offset, lane * 4, 4, order_.lead);
  set_bits(dut_->gm_ifu_res_slot, lane, 1, 1);
  set_bits(dut_->gm_ifu_res_kind, lane * 2, 2, kMispredict);
  set_bits(dut_->gm_ifu_res_taken, lane, 1, 1);
  set_bits(dut_->gm_ifu_res_target, lane * 64, 64, steps_.front().pc);
  dut_->gm_ifu_res_valid |= 1u << lane;
  order_dropped_++;
  order_.phase = OrderCase::settle;
  order_.since = cycle_;
  note("order case 1: squashed mispredict of entry %u offset %u presented after the misfetch", idx, order_.lead);
}

void Testbench::order_fetch(const Fire &fire) {
  if (options_.order_test != 2 || order_.phase != OrderCase::misfetch) return;
  if (fire.epoch == order_.old_epoch || fire.idx != order_.ftq_idx) return;
  order_.fire_cycle = fire.cycle;
  // the older refetch is presented from the cycle that meets the misfetch to two cycles after it
  order_.due = fire.cycle + kMisfetchLatency - 1 + (order_done_ + order_missed_) % 4;
  order_.phase = OrderCase::second;
}

void Testbench::order_redirect(const Observation &seen, bool mine) {
  if (!options_.order_test || !seen.redirect) return;
  switch (order_.phase) {
    case OrderCase::first:
      if (!mine) return;
      order_.phase = OrderCase::misfetch;
      order_.seen_misfetch = false;
      order_.old_epoch = fetch_epoch_;
      order_.since = cycle_;
      return;
    case OrderCase::misfetch:
      if (mine || options_.order_test != 1) return;
      order_.phase = OrderCase::second;
      order_.due = cycle_ + 1;
      return;
    case OrderCase::second:
      if (!mine && options_.order_test == 2 && !order_.seen_misfetch) {
        order_meets_[int64_t(cycle_) - int64_t(order_.due)]++;
        order_.seen_misfetch = true;
      }
      return;
    case OrderCase::settle:
      if (options_.order_test == 1 && !mine && seen.kind != kRdrMisfetch &&
          seen.ftq_idx == ((order_.ftq_idx + 1) & (options_.ftq_entries - 1))) {
        fail("a mispredict of entry " + std::to_string(seen.ftq_idx) +
             " younger than the applied mispredict of the call was applied after a misfetch, with decode held since that "
             "mispredict");
        return;
      }
      if (options_.order_test == 2 && !mine && !order_.seen_misfetch) {
        order_meets_[int64_t(cycle_) - int64_t(order_.due)]++;
        order_.seen_misfetch = true;
        return;
      }
      if (options_.order_test == 2 && mine) {
        if (!order_.seen_misfetch) order_no_misfetch_[order_.due - order_.fire_cycle]++;
        order_done_++;
        order_hold_decode_ = false;
        order_.phase = OrderCase::idle;
        order_.since = cycle_;
      }
      return;
    default:
      return;
  }
}

std::string Testbench::order_report(bool &target_met) {
  char text[600];
  unsigned needed = std::max(1u, options_.min_injections);
  if (options_.order_test == 1) {
    std::snprintf(text, sizeof text,
                  "%llu taken mispredicts of a call followed, with decode held, by a misfetch and a squashed younger "
                  "mispredict that was dropped (%llu cases without a misfetch abandoned)",
                  (unsigned long long)order_done_, (unsigned long long)order_missed_);
    target_met = target_met && order_done_ >= needed;
    return text;
  }
  // a misfetch applied before the older refetch was presented leaves the refetch to the drop rule; with none
  // seen, the refetch presented in the cycle before the misfetch was due met it in one cycle
  std::string meets;
  uint64_t met = 0;
  for (const auto &entry : order_meets_) {
    meets += (meets.empty() ? "" : ", ") + std::to_string(entry.first) + ": " + std::to_string(entry.second);
    if (entry.first <= 0) met += entry.second;
  }
  std::string unseen;
  for (const auto &entry : order_no_misfetch_) {
    unseen += (unseen.empty() ? "" : ", ") + std::to_string(entry.first) + ": " + std::to_string(entry.second);
  }
  std::snprintf(text, sizeof text,
                "%llu refetches of the first instruction of an entry whose later block misfetches were applied, %llu "
                "of them presented after the misfetch was applied (misfetch cycle from the refetch: %s; without a "
                "misfetch, refetch cycle from the fetch of the later block: %s); %llu cases abandoned",
                (unsigned long long)order_done_, (unsigned long long)met, meets.empty() ? "none" : meets.c_str(),
                unseen.empty() ? "none" : unseen.c_str(), (unsigned long long)order_missed_);
  target_met = target_met && order_done_ >= needed && met >= needed / 4;
  return text;
}

}  // namespace gm
