#include "gm_refmodel.h"

#include <algorithm>
#include <cstdio>

namespace gm {

static std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "%llx", (unsigned long long)value);
  return text;
}

void StackState::reset(unsigned size) {
  entries.assign(size, 0);
  known.assign(size, false);
  written.assign(size, 0);
  pointer = 0;
  count = 0;
  filled = false;
  may_fill = false;
}

void StackState::push(uint64_t value, uint64_t generation) {
  unsigned size = entries.size();
  entries[pointer % size] = value;
  known[pointer % size] = true;
  written[pointer % size] = generation;
  pointer = (pointer + 1) % size;
  if (count < size) count++;
  if (count == size) filled = true;
}

void StackState::pop() {
  unsigned size = entries.size();
  pointer = (pointer + size - 1) % size;
  if (count) count--;
}

bool StackState::top_known() const {
  unsigned size = entries.size();
  return known[(pointer + size - 1) % size];
}

uint64_t StackState::top() const {
  unsigned size = entries.size();
  return entries[(pointer + size - 1) % size];
}

std::vector<ArchBlock> partition(const std::vector<Step> &steps, bool no_bypass, std::string &error) {
  std::vector<ArchBlock> blocks;
  ArchBlock block;
  bool open = false;
  unsigned ctis = 0;

  auto finish = [&](bool taken) {
    if (!open) return;
    block.taken_exit = taken;
    blocks.push_back(block);
    open = false;
  };

  for (size_t i = 0; i < steps.size(); i++) {
    const Step &step = steps[i];
    if (step.trap) {
      finish(false);
      continue;
    }
    Insn insn = decode(step.bits);
    uint64_t next = step.pc + insn.length;
    bool has_next = i + 1 < steps.size();
    uint64_t actual = has_next ? steps[i + 1].pc : next;

    uint64_t carried_start = 0;
    if (open && step.pc + insn.length - block.start > block_length(block.start)) {
      carried_start = block_limit(block.start);
      finish(false);
    }
    if (!open) {
      block = ArchBlock();
      block.first_step = i;
      block.start = carried_start ? carried_start : step.pc;
      if (!carried_start && insn.length > block_length(step.pc)) {
        blocks.push_back(block);
        block.start = block_limit(step.pc);
      }
      ctis = 0;
      open = true;
    }
    uint64_t last_half = step.pc + insn.length - 2;
    if (last_half - block.start >= block_length(block.start)) {
      error = "instruction at " + hex(step.pc) + " does not fit its block";
      return blocks;
    }
    block.instructions++;

    bool last = false;
    bool taken = false;
    if (is_cti(insn.cti)) {
      ctis++;
      taken = actual != next;
      if (taken) last = true;
      if (no_bypass || ctis == 2 || insn.cti != Cti::cond) last = true;
    } else if (actual != next || insn.serializing) {
      last = true;
    }
    if (next == block_limit(block.start)) last = true;
    if (last) finish(taken);
  }
  finish(false);
  return blocks;
}

const char *const kRestartCauseNames[kCauses] = {"cache stall", "table stall", "BTB miss", "hold",
                                                 "table stall in the first five cycles", "restart"};

void RestartWindow::step(uint64_t cycle, const RestartCycle &seen) {
  if (complete() || cycle <= presented_) return;
  cache_wait_ = cache_wait_ || seen.cache_wait;
  hold_ = hold_ || seen.hold;
  btb_miss_ = btb_miss_ || seen.btb_miss;
  if (seen.fire) {
    fires_.push_back(cycle);
    return;
  }
  RestartCause cause = kCauseRestart;
  bool quiet = cycle - 1 > presented_ && cycle - 1 <= presented_ + kQuietCycles;
  if (seen.hold)
    cause = kCauseHold;
  else if (seen.cache_wait)
    cause = kCauseCache;
  else if (seen.btb_miss)
    cause = kCauseBtbMiss;
  else if (seen.steal)
    cause = quiet ? kCauseEarlySteal : kCauseSteal;
  causes_[cause]++;
  last_cause_ = cause;
}

bool RestartWindow::target_met() const {
  return complete() && fires_[0] == presented_ + 1 && fires_[kBlocks - 1] <= presented_ + 1 + kBlocks;
}

FetchModel::FetchModel(const ModelConfig &config) : config_(config) { reset(0); }

void FetchModel::reset(uint64_t reset_pc) {
  blocks_.clear();
  history_ = 0;
  count_ = 0;
  stack_.reset(config_.ras_entries);
  expected_pc_ = reset_pc;
  expected_from_lane_ = false;
  chain_known_ = true;
  fault_pending_ = false;
  stack_repair_pending_ = false;
  squash_may_fill_ = false;
  repairs_ = 0;
  clobbered_.assign(config_.ras_entries, 0);
  replayed_.clear();
  stack_known_ = true;
  cleared_at_ = cycle_;
}

// a repair puts back only the pointer, the top and the entry below it, so a deeper entry may hold what a squashed
// path pushed. Such an entry stays unknown until a block predicted after the repair pushes it again.
void FetchModel::repair_stack(StackState &stack) {
  settle_known(stack);
  repairs_++;
  unsigned size = stack.entries.size();
  for (unsigned index = 0; index < size; index++) {
    unsigned depth = (stack.pointer + size - index) % size;
    if (depth == 1 || depth == 2)
      stack.written[index] = repairs_;
    else
      clobbered_[index] = repairs_;
  }
}

void FetchModel::settle_known(StackState &stack) const {
  for (unsigned index = 0; index < stack.entries.size(); index++)
    if (stack.written[index] < clobbered_[index]) stack.known[index] = false;
}

// stack after every block delivered so far, the open one included
StackState FetchModel::latest_stack() const {
  StackState stack = stack_;
  if (!blocks_.empty() && !blocks_.back().closed) {
    uint64_t history = 0;
    uint64_t count = 0;
    apply_block(blocks_.back(), history, count, stack);
  }
  return stack;
}

// the filled state survives a repair. Blocks that were predicted but never delivered may have pushed too, so a squash
// leaves the filled state open when those pushes can reach the depth. There are at most one such block per FTQ entry
// and one in final selection, and final selection picks at most one block a cycle since the stack was cleared.
// A block pushes at the end of the cycle it spends in the final-selection register, and the clear takes effect in the
// repair cycle of its serializing commit, where the redirect is seen. Only blocks in the register from the next cycle
// on can push, so the cycle of the clear is not counted. The repair cycle of the squash is counted.
bool FetchModel::may_reach_depth(const StackState &latest) const {
  uint64_t reach = latest.count + config_.ftq_entries + 2;
  if (cycle_known_) reach = std::min<uint64_t>(reach, cycle_ - cleared_at_);
  return reach >= latest.entries.size();
}

void FetchModel::keep_filled(StackState &stack, const StackState &latest, bool squashed) const {
  stack.filled = stack.filled || latest.filled;
  stack.may_fill = stack.may_fill || latest.may_fill || (squashed && may_reach_depth(latest));
}

// a return is predicted to the top entry while the stack holds entries or has filled, and has no target otherwise
std::string FetchModel::check_return(const Block &block, const Lane &lane) {
  if (!config_.check_returns || !config_.stack_enabled || !stack_known_) return "";
  // a block fetched again after its return was resolved keeps the resolved target
  if (block.resolved && block.resolved_pc == lane.pc) return "";
  StackState stack = block.stack_before;
  settle_known(stack);
  const char *state = stack.filled ? ", filled)" : stack.may_fill ? ", may have filled)" : ")";
  std::string where = " at pc " + hex(lane.pc) + " (ftq " + std::to_string(lane.ftq_idx) + ", count " +
                      std::to_string(stack.count) + state;
  if (stack.count > 0 || stack.filled) {
    if (stack.count > 0)
      return_checks_.with_entries++;
    else
      return_checks_.filled_empty++;
    if (!lane.pred_taken) return "return has no predicted target" + where;
  } else if (!stack.may_fill) {
    return_checks_.empty++;
    if (lane.pred_taken)
      return "return predicted to " + hex(lane.pred_target) + " from a stack that never filled" + where;
  } else {
    return_checks_.unknown++;
  }
  uint64_t mask = (1ull << 56) - 1;
  if (lane.pred_taken && stack.top_known()) {
    return_checks_.targets++;
    if ((lane.pred_target ^ stack.top()) & mask)
      return "return predicted to " + hex(lane.pred_target) + " but the top entry holds " + hex(stack.top()) + where;
  }
  return "";
}

FetchModel::Block &FetchModel::open_block(unsigned ftq_idx, uint64_t start) {
  if (stack_repair_pending_) {
    stack_.may_fill = stack_.may_fill || squash_may_fill_;
    squash_may_fill_ = false;
    repair_stack(stack_);
    stack_repair_pending_ = false;
  }
  Block block;
  block.sequence = ++sequence_;
  block.ftq_idx = ftq_idx;
  block.start = start;
  block.history_before = history_;
  block.count_before = count_;
  block.stack_before = stack_;
  block.generation = repairs_;
  // a block fetched again after a refetch keeps the prediction it was given before
  auto replayed = replayed_.find(ftq_idx);
  if (replayed != replayed_.end()) {
    block.generation = replayed->second;
    replayed_.erase(replayed);
  }
  blocks_.push_back(block);
  while (blocks_.size() > 4 * 64 + 8) blocks_.pop_front();
  return blocks_.back();
}

FetchModel::Block *FetchModel::youngest(unsigned ftq_idx) {
  for (auto block = blocks_.rbegin(); block != blocks_.rend(); ++block)
    if (block->ftq_idx == ftq_idx) return &*block;
  return nullptr;
}

const FetchModel::Block *FetchModel::youngest(unsigned ftq_idx, uint64_t min_sequence) const {
  for (auto block = blocks_.rbegin(); block != blocks_.rend(); ++block)
    if (block->ftq_idx == ftq_idx) return block->sequence >= min_sequence ? &*block : nullptr;
  return nullptr;
}

void FetchModel::apply_block(const Block &block, uint64_t &history, uint64_t &count, StackState &stack) const {
  for (const Entry &entry : block.entries) {
    if (entry.cti == Cti::cond) {
      history = (history << 1) | (entry.taken ? 1 : 0);
      count++;
    }
    if (!config_.stack_enabled) continue;
    if (entry.taken && pushes(entry.cti)) stack.push(entry.pc + entry.length, block.generation);
    if (entry.taken && pops(entry.cti)) stack.pop();
  }
}

void FetchModel::close_current() {
  if (blocks_.empty() || blocks_.back().closed) return;
  Block &block = blocks_.back();
  block.closed = true;
  apply_block(block, history_, count_, stack_);
}

void FetchModel::reopen(Block &block) {
  history_ = block.history_before;
  count_ = block.count_before;
  stack_ = block.stack_before;
  block.closed = false;
  while (&blocks_.back() != &block) {
    replayed_[blocks_.back().ftq_idx] = blocks_.back().generation;
    blocks_.pop_back();
  }
}

std::string FetchModel::add_entry(Block &block, const Lane &lane, const Insn &insn) {
  std::string where = " at pc " + hex(lane.pc) + " (ftq " + std::to_string(lane.ftq_idx) + ")";
  if (block.ends) return "instruction after the block's exit" + where;
  if (lane.exc) {
    Entry entry;
    entry.pc = lane.pc;
    entry.length = 2;
    block.entries.push_back(entry);
    block.ends = true;
    return "";
  }
  if (int(lane.offset) <= block.last_offset) return "offset not increasing within a block" + where;
  block.last_offset = lane.offset;
  if (lane.offset > 15 || 2 * lane.offset >= block_length(block.start))
    return "instruction beyond the block limit" + where;

  Entry entry;
  entry.pc = lane.pc;
  entry.length = insn.length;
  entry.cti = insn.cti;
  entry.taken = lane.pred_taken;
  block.entries.push_back(entry);

  uint64_t next = lane.pc + insn.length;
  if (!is_cti(insn.cti)) {
    if (lane.slot_valid || lane.pred_taken) return "slot or prediction on a non-control instruction" + where;
    if (lane.pred_target != next) return "predicted next pc " + hex(lane.pred_target) + " on a non-control instruction" + where;
    return "";
  }

  block.ctis++;
  if (pops(insn.cti)) {
    std::string error = check_return(block, lane);
    if (!error.empty()) return error;
  }
  unsigned slot = 1;
  if (!config_.no_bypass && block.ctis == 1 && insn.cti == Cti::cond) slot = 0;
  if (!lane.slot_valid || lane.slot != slot)
    return std::string("control transfer (") + cti_name(insn.cti) + ") not in slot " + std::to_string(slot) + where;
  if (slot == 1 || lane.pred_taken) block.ends = true;
  if (!lane.pred_taken && lane.pred_target != next) return "not-taken prediction with target " + hex(lane.pred_target) + where;
  return "";
}

std::string FetchModel::deliver(const Lane &lane) {
  delivered_++;
  std::string where = " at pc " + hex(lane.pc) + " (ftq " + std::to_string(lane.ftq_idx) + ")";
  if (fault_pending_) return "delivery after a fault packet and before a redirect" + where;
  if (chain_known_ && lane.pc != expected_pc_)
    return "delivered pc " + hex(lane.pc) + " but the predicted path continues at " + hex(expected_pc_) +
           (expected_from_lane_ ? ", the prediction of the lane at " + hex(expected_from_) : "");

  Insn insn = decode(lane.bits);
  if (lane.exc) {
    fault_pending_ = true;
    insn = Insn();
    insn.length = 2;
  } else if (lane.rvc != (insn.length == 2)) {
    return "compressed flag disagrees with the instruction bits" + where;
  }
  uint64_t start = lane.exc ? lane.pc : block_start_of(lane, insn.length);
  if (lane.exc) {
    close_current();
    open_block(lane.ftq_idx, start);
    add_entry(blocks_.back(), lane, insn);
    close_current();
    return "";
  }

  Block *current = blocks_.empty() || blocks_.back().closed ? nullptr : &blocks_.back();
  if (current && current->ftq_idx == lane.ftq_idx && current->corrected && start != current->start) {
    current->start = start;
    current->last_offset = -1;
  } else if (!current || current->ftq_idx != lane.ftq_idx) {
    if (current) {
      const Entry &last = current->entries.back();
      uint64_t limit = block_limit(current->start);
      if (!current->ends && last.pc + last.length != limit && !(lane.pc == limit - 2 && start == limit))
        return "block at " + hex(current->start) + " ended at " + hex(last.pc + last.length) + " before its limit " +
               hex(limit) + " without an exit";
      close_current();
    }
    current = &open_block(lane.ftq_idx, start);
  } else if (start != current->start) {
    return "block start changed from " + hex(current->start) + " to " + hex(start) + where;
  }

  std::string error = add_entry(*current, lane, insn);
  expected_pc_ = lane.pred_taken ? lane.pred_target : lane.pc + insn.length;
  expected_from_lane_ = true;
  expected_from_ = lane.pc;
  return error;
}

std::string FetchModel::redirect(const Redirect &event) {
  fault_pending_ = false;
  if (event.kind != Kind::misfetch) expected_from_lane_ = false;
  if (event.kind == Kind::misfetch) {
    // the misfetched block is delivered later, but the squash happens now
    squash_may_fill_ = squash_may_fill_ || may_reach_depth(latest_stack());
    stack_repair_pending_ = true;
    replayed_.clear();
    return "";
  }
  stack_repair_pending_ = false;
  squash_may_fill_ = false;

  Block *block = youngest(event.ftq_idx);
  if (!block) {
    if (event.kind == Kind::serialize && blocks_.empty()) {
      expected_pc_ = event.target;
      return "";
    }
    return "redirect names ftq entry " + std::to_string(event.ftq_idx) + ", which delivered nothing";
  }
  StackState latest = latest_stack();
  if (event.kind != Kind::refetch) {
    keep_filled(block->stack_before, latest, true);
    repair_stack(block->stack_before);
    block->generation = repairs_;
  } else {
    // a block fetched again keeps its old prediction, which may come from before a younger block filled the stack
    block->stack_before.may_fill = block->stack_before.may_fill || latest.filled || latest.may_fill;
  }
  reopen(*block);
  if (event.kind != Kind::refetch) replayed_.clear();

  size_t keep = 0;
  while (keep < block->entries.size() && block->entries[keep].pc != event.pc) keep++;
  bool found = keep < block->entries.size();
  if (!found && event.kind != Kind::serialize)
    return "redirect at pc " + hex(event.pc) + " not found in ftq entry " + std::to_string(event.ftq_idx);

  std::vector<Entry> kept(block->entries.begin(), block->entries.begin() + keep);
  if (found && event.kind != Kind::refetch) {
    Entry point = block->entries[keep];
    if (event.kind == Kind::mispredict) point.taken = event.taken;
    kept.push_back(point);
  }
  block->entries = kept;
  block->ctis = 0;
  for (const Entry &entry : kept)
    if (is_cti(entry.cti)) block->ctis++;
  block->corrected = true;
  block->ends = false;

  switch (event.kind) {
    case Kind::mispredict: {
      const Entry &point = block->entries.back();
      block->resolved = true;
      block->resolved_pc = point.pc;
      bool slot0 = !config_.no_bypass && block->ctis == 1 && point.cti == Cti::cond;
      block->ends = event.taken || !slot0;
      expected_pc_ = event.taken ? event.target : point.pc + point.length;
      if (block->ends) close_current();
      break;
    }
    case Kind::refetch:
      expected_pc_ = event.pc;
      break;
    case Kind::serialize:
      block->ends = true;
      block->clears_history = event.clear_history;
      block->clears_stack = event.clear_stack;
      close_current();
      if (event.clear_history) {
        history_ = 0;
        count_ = 0;
      }
      if (event.clear_stack) {
        stack_.reset(config_.ras_entries);
        cleared_at_ = cycle_;
        if (config_.stack_enabled) stack_known_ = true;
      }
      expected_pc_ = event.target;
      break;
    default:
      break;
  }
  block->last_offset = -1;
  return "";
}

bool FetchModel::settled(unsigned ftq_idx, uint64_t min_sequence) const {
  const Block *block = youngest(ftq_idx, min_sequence);
  return block && (block->closed || block->ends);
}

Expected FetchModel::expected_after(unsigned ftq_idx, uint64_t min_sequence) const {
  Expected expected;
  const Block *block = youngest(ftq_idx, min_sequence);
  if (!block) return expected;
  expected.history = block->history_before;
  expected.count = block->count_before;
  expected.stack = block->stack_before;
  apply_block(*block, expected.history, expected.count, expected.stack);
  settle_known(expected.stack);
  if (block->clears_history) {
    expected.history = 0;
    expected.count = 0;
  }
  if (block->clears_stack) expected.stack.reset(config_.ras_entries);
  return expected;
}

}  // namespace gm
