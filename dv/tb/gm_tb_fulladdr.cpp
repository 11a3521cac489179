#include "gm_tb_fulladdr.h"

#include <algorithm>
#include <cstdio>

#include "gm_tb.h"

namespace gm {

namespace {

// the first address above the 56-bit physical space
constexpr uint64_t kTop = 1ull << 56;
constexpr uint64_t kNever = ~0ull;
constexpr uint64_t kHoldLimit = 300;
constexpr uint64_t kYoungerWait = 64;
constexpr uint64_t kCaseLimit = 2000;
const char *const kYoungerLabel = "younger-full";

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "%llx", (unsigned long long)value);
  return text;
}

bool indirect(Cti kind) { return kind == Cti::ijmp || kind == Cti::icall || kind == Cti::ret; }

}  // namespace

// csrrw, csrrs and csrrc of satp
Mode mode_after(const Step &step) {
  Mode mode = step.mode;
  unsigned funct3 = (step.bits >> 12) & 7;
  if ((step.bits & 0x7f) != 0x73 || (step.bits >> 20) != 0x180) return mode;
  if (funct3 == 1) mode.satp = step.rs1_value;
  if (funct3 == 2) mode.satp |= step.rs1_value;
  if (funct3 == 3) mode.satp &= ~step.rs1_value;
  return mode;
}

FullAddressCheck::FullAddressCheck(Testbench &bench) : bench_(bench) {}

// The code between gm_top_code and gm_top_code_end is placed so that it ends at the top of the physical space, and
// the block starts there from reset. Its steps come from the instruction set: each instruction that fits below the
// top runs in machine mode, and the fetch at the top, or of an instruction that crosses it, takes an access fault
// with the top as tval. The trap goes to the program's entry, where the emulator's trace begins.
std::string FullAddressCheck::prepare() {
  Testbench &bench = bench_;
  if (!bench.options_.top_code) return "";
  uint64_t start = bench.original_.symbol("gm_top_code");
  uint64_t end = bench.original_.symbol("gm_top_code_end");
  if (!start || end <= start || end - start > 4096)
    return "the program has no gm_top_code of at most a page to place at the top of the physical space";
  for (uint64_t address = start; address < end; address++) top_code_.push_back(bench.original_.read8(address));
  top_base_ = kTop - top_code_.size();

  std::vector<Step> steps;
  for (uint64_t pc = top_base_;;) {
    Step step;
    step.pc = pc;
    uint64_t at = pc - top_base_;
    unsigned length = pc < kTop ? insn_length(top_code_[at]) : 2;
    if (pc + length > kTop) {
      step.trap = true;
      step.cause = 1;
      step.tval = pc < kTop ? kTop : pc;
      steps.push_back(step);
      break;
    }
    step.bits = top_code_[at] | (uint32_t(top_code_[at + 1]) << 8);
    if (length == 4) step.bits |= (uint32_t(top_code_[at + 2]) << 16) | (uint32_t(top_code_[at + 3]) << 24);
    Insn insn = decode(step.bits);
    Store store;
    if (is_cti(insn.cti) || insn.serializing || store_of(step, store))
      return "gm_top_code at " + hex(pc) + " holds a control transfer, a serializing instruction or a store";
    steps.push_back(step);
    pc += length;
  }
  bench.steps_.insert(bench.steps_.begin(), steps.begin(), steps.end());
  place(bench.original_);
  place(bench.image_);
  return "";
}

// physical page 0 holds a copy of the program's first page, so that a fetch that wraps past the top returns
// instructions instead of an error response
void FullAddressCheck::place(Image &image) const {
  if (top_code_.empty()) return;
  for (size_t byte = 0; byte < top_code_.size(); byte++) image.write8(top_base_ + byte, top_code_[byte]);
  image.add_memory(top_base_ >> 12);
  for (uint64_t byte = 0; byte < 4096; byte++) image.write8(byte, image.read8(kRamBase + byte));
  image.add_memory(0);
}

void FullAddressCheck::reset() {
  holds_.clear();
  exit_pending_ = false;
  if (phase_ != idle) younger_aborted_++;
  phase_ = idle;
}

bool FullAddressCheck::hold(size_t step, Hold &held) {
  Testbench &bench = bench_;
  for (Resolve &resolve : bench.resolves_) {
    if (resolve.step != step || resolve.kind == kResolved || resolve.due == kNever) continue;
    held.step = step;
    held.delay = resolve.due > bench.cycle_ ? resolve.due - bench.cycle_ : 1;
    held.since = bench.cycle_;
    resolve.due = kNever;
    return true;
  }
  return false;
}

void FullAddressCheck::release(size_t step, uint64_t delay) {
  for (Resolve &resolve : bench_.resolves_)
    if (resolve.step == step && resolve.due == kNever) resolve.due = bench_.cycle_ + delay;
}

void FullAddressCheck::release_branch() {
  release(branch_step_, 1);
  if (bench_.hold_block_ == branch_block_) bench_.hold_block_ = 0;
  phase_ = idle;
}

// Each fetch fault of the trace is refetched once, in turn by naming the fault lane itself and the exit before it
// (the exit's block is held uncommitted for this). The new epoch must deliver the same fault lane again.
bool FullAddressCheck::refetch_trap(const Lane &lane) {
  Testbench &bench = bench_;
  if (!bench.options_.refetch_traps) return false;
  size_t step = bench.arch_;
  auto found = trap_refetches_.find(step);
  if (found != trap_refetches_.end()) {
    TrapRefetch &first = found->second;
    if (first.seen_again) return false;
    first.seen_again = true;
    faults_again_++;
    if (lane.ftq_idx != first.lane.ftq_idx || lane.offset != first.lane.offset)
      bench.fail("fault at " + hex(lane.pc) + " delivered again in entry " + std::to_string(lane.ftq_idx) + " offset " +
                 std::to_string(lane.offset) + " after its refetch, first in entry " +
                 std::to_string(first.lane.ftq_idx) + " offset " + std::to_string(first.lane.offset));
    return false;
  }
  trap_refetches_[step].lane = lane;
  bench.hold_block_ = 0;

  bool exit_turn = (fault_lane_refetches_ + exit_refetches_) % 2 == 1;
  if (exit_turn && !bench.records_.empty() && bench.records_.back().step + 1 == step &&
      bench.refetch_record(bench.records_.size() - 1, "refetch-fault-exit")) {
    exit_refetches_++;
    bench.note("refetch of the exit before the fault at %llx", (unsigned long long)lane.pc);
    return true;
  }
  Resolve refetch;
  refetch.due = bench.cycle_ + bench.random_.range(1, std::max(1u, bench.options_.resolve_delay));
  refetch.step = step;
  refetch.ftq_idx = lane.ftq_idx;
  refetch.offset = lane.offset;
  refetch.kind = kRefetch;
  refetch.label = "refetch-fault-lane";
  bench.resolves_.push_back(refetch);
  bench.discarding_ = true;
  fault_lane_refetches_++;
  bench.note("refetch of the fault lane at %llx (entry %u offset %u)", (unsigned long long)lane.pc, lane.ftq_idx,
             lane.offset);
  return true;
}

// A mispredict of a taken exit waits until the next lane has been delivered, so that the model checks the chain
// rule on it. A chosen mispredict instead waits for a younger indirect transfer on the wrong path, which is
// mispredicted first to an address that cannot be fetched.
void FullAddressCheck::mispredicted(const Lane &lane, bool taken, uint64_t target) {
  Testbench &bench = bench_;
  if (bench.resolves_.empty()) return;
  const Resolve resolve = bench.resolves_.back();
  if (bench.options_.younger_full && phase_ == idle && bench.random_.chance(500) && hold(resolve.step, branch_hold_)) {
    phase_ = wait_younger;
    phase_since_ = bench.cycle_;
    branch_ = lane;
    branch_step_ = resolve.step;
    branch_block_ = resolve.block;
    branch_taken_ = taken;
    branch_target_ = target;
    branch_fallthrough_ = lane.pc + decode(lane.bits).length;
    bench.hold_block_ = resolve.block;
    return;
  }
  Hold held;
  if (bench.options_.chain_check && lane.pred_taken && hold(resolve.step, held)) holds_.push_back(held);
}

void FullAddressCheck::lane(const Lane &lane) {
  Testbench &bench = bench_;
  // the model has compared this lane with the prediction of the lane before
  chain_exits_ += exit_pending_;
  exit_pending_ = lane.pred_taken && !lane.exc;
  for (const Hold &held : holds_) release(held.step, held.delay);
  chain_held_ += holds_.size();
  holds_.clear();

  if (phase_ == wait_younger && bench.discarding_ && !lane.exc && indirect(decode(lane.bits).cti)) {
    younger_ = lane;
    phase_ = present_younger;
    phase_since_ = bench.cycle_;
  }

  if (phase_ == check_branch && !bench.discarding_) {
    release_branch();
    if (lane.exc || lane.pc != branch_.pc) {
      younger_aborted_++;
      return;
    }
    uint64_t predicted = lane.pred_taken ? lane.pred_target : branch_fallthrough_;
    uint64_t expected = branch_taken_ ? branch_target_ : branch_fallthrough_;
    younger_cases_++;
    younger_same_entry_ += younger_.ftq_idx == branch_.ftq_idx;
    if (lane.pred_taken != branch_taken_ || predicted != expected)
      bench.fail("refetched exit at " + hex(lane.pc) + " (entry " + std::to_string(lane.ftq_idx) + " offset " +
                 std::to_string(lane.offset) + ") predicts taken " + std::to_string(lane.pred_taken) + " target " +
                 hex(lane.pred_target) + " where its mispredict resolved taken " + std::to_string(branch_taken_) +
                 " to " + hex(expected) + ", after a younger mispredict at " + hex(younger_.pc) + " to " +
                 hex(younger_target_));
  }
}

void FullAddressCheck::redirected(const Request &applied) {
  Testbench &bench = bench_;
  exit_pending_ = false;
  switch (phase_) {
    case younger_applied:
      if (applied.label != kYoungerLabel) break;
      // the older mispredict is still to come, so the back end keeps discarding
      bench.discarding_ = true;
      release(branch_step_, bench.random_.range(2, 5));
      phase_ = branch_applied;
      phase_since_ = bench.cycle_;
      return;
    case branch_applied:
      if (applied.serialize || applied.kind != kMispredict || applied.step != branch_step_) break;
      phase_ = refetch_branch;
      phase_since_ = bench.cycle_;
      return;
    case refetched:
      if (applied.serialize || applied.kind != kRefetch || applied.step != branch_step_) break;
      phase_ = check_branch;
      phase_since_ = bench.cycle_;
      return;
    default:
      return;
  }
  bench.note("younger case at %llx ended by the %s redirect of entry %u", (unsigned long long)branch_.pc,
             applied.label.c_str(), applied.ftq_idx);
  younger_aborted_++;
  release_branch();
}

void FullAddressCheck::drive_early() {
  Testbench &bench = bench_;
  for (auto held = holds_.begin(); held != holds_.end();) {
    if (bench.cycle_ < held->since + kHoldLimit) {
      ++held;
      continue;
    }
    release(held->step, 1);
    chain_timeouts_++;
    held = holds_.erase(held);
  }

  if (bench.options_.refetch_traps && !bench.records_.empty()) {
    const Record &last = bench.records_.back();
    size_t next = last.step + 1;
    if (next < bench.steps_.size() && bench.steps_[next].trap && bench.steps_[next].pc != bench.steps_[last.step].pc &&
        !trap_refetches_.count(next))
      bench.hold_block_ = last.block;
  }

  if (phase_ == wait_younger && bench.cycle_ > phase_since_ + kYoungerWait) {
    younger_missing_++;
    release_branch();
  }
  if (phase_ == refetch_branch && !bench.request_.active && !bench.ser_.active) {
    size_t index = bench.records_.size();
    for (size_t i = 0; i < bench.records_.size(); i++)
      if (bench.records_[i].step == branch_step_) index = i;
    if (index < bench.records_.size() && bench.refetch_record(index, "refetch-after-younger")) {
      phase_ = refetched;
    } else {
      younger_aborted_++;
      release_branch();
    }
  }
  if (phase_ != idle && bench.cycle_ > phase_since_ + kCaseLimit) {
    bench.fail("younger mispredict case of the exit at " + hex(branch_.pc) + " made no progress for " +
               std::to_string(kCaseLimit) + " cycles");
    release_branch();
  }
}

// the younger mispredict names an indirect transfer delivered after the branch, with an address above the 56-bit
// space in machine mode and a non-canonical one under translation
void FullAddressCheck::drive_late() {
  Testbench &bench = bench_;
  if (phase_ != present_younger || bench.request_.active || bench.dut_->gm_ifu_ser_valid) return;
  unsigned used = bench.dut_->gm_ifu_res_valid;
  if (used & 2) return;
  unsigned lane = used & 1;
  uint64_t high = bench.mode_.translated() ? 48 + younger_cases_ % 16 : 56 + younger_cases_ % 8;
  younger_target_ = (younger_.pc + 0x40) ^ (1ull << high);
  unsigned width = bench.idx_width_;
  set_bits(bench.dut_->gm_ifu_res_ftq_idx, lane * width, width, younger_.ftq_idx);
  set_bits(bench.dut_->gm_ifu_res_offset, lane * 4, 4, younger_.offset);
  set_bits(bench.dut_->gm_ifu_res_slot, lane, 1, younger_.slot);
  set_bits(bench.dut_->gm_ifu_res_kind, lane * 2, 2, kMispredict);
  set_bits(bench.dut_->gm_ifu_res_taken, lane, 1, 1);
  set_bits(bench.dut_->gm_ifu_res_target, lane * 64, 64, younger_target_);
  bench.dut_->gm_ifu_res_valid |= 1u << lane;

  Request request;
  request.active = true;
  request.kind = kMispredict;
  request.ftq_idx = younger_.ftq_idx;
  request.offset = younger_.offset;
  request.pc = younger_.pc;
  request.taken = true;
  request.target = younger_target_;
  request.presented = bench.cycle_;
  request.step = branch_step_;
  request.label = kYoungerLabel;
  bench.request_ = request;
  phase_ = younger_applied;
  phase_since_ = bench.cycle_;
  bench.note("younger mispredict of entry %u offset %u to %llx ahead of the branch at %llx", younger_.ftq_idx,
             younger_.offset, (unsigned long long)younger_target_, (unsigned long long)branch_.pc);
}

void FullAddressCheck::report(std::string &text, bool &met) {
  const Options &options = bench_.options_;
  std::string added;
  char line[400];
  if (options.refetch_traps) {
    std::snprintf(line, sizeof line,
                  "%llu fault lanes and %llu exits before a fault refetched, %llu of %zu faults delivered again",
                  (unsigned long long)fault_lane_refetches_, (unsigned long long)exit_refetches_,
                  (unsigned long long)faults_again_, trap_refetches_.size());
    added += line;
    if (!fault_lane_refetches_ || !exit_refetches_ || faults_again_ != trap_refetches_.size()) met = false;
  }
  if (options.chain_check) {
    std::snprintf(line, sizeof line,
                  "%s%llu taken exits compared with the next lane of their epoch, %llu mispredicts of taken exits held "
                  "until it (%llu released after %llu cycles)",
                  added.empty() ? "" : ", ", (unsigned long long)chain_exits_, (unsigned long long)chain_held_,
                  (unsigned long long)chain_timeouts_, (unsigned long long)kHoldLimit);
    added += line;
    if (!chain_exits_) met = false;
  }
  if (options.younger_full) {
    std::snprintf(line, sizeof line,
                  "%s%llu refetched exits after a younger mispredict to an unfetchable address (at least %u), "
                  "%llu with the younger transfer in the exit's entry, %llu without a younger indirect lane, "
                  "%llu ended by another redirect",
                  added.empty() ? "" : ", ", (unsigned long long)younger_cases_, options.younger_full,
                  (unsigned long long)younger_same_entry_, (unsigned long long)younger_missing_,
                  (unsigned long long)younger_aborted_);
    added += line;
    if (younger_cases_ < options.younger_full || !younger_same_entry_) met = false;
  }
  if (options.top_code) {
    std::snprintf(line, sizeof line, "%s%zu bytes of code below the top of the physical space from %llx",
                  added.empty() ? "" : ", ", top_code_.size(), (unsigned long long)top_base_);
    added += line;
  }
  if (added.empty()) return;
  text += (text.empty() ? "" : "; ") + added;
}

}  // namespace gm
