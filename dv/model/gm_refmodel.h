#pragma once
#include <cstdint>
#include <deque>
#include <map>
#include <string>
#include <vector>

#include "gm_image.h"
#include "gm_rv.h"
#include "gm_trace.h"

namespace gm {

struct ModelConfig {
  unsigned ftq_entries = 32;
  unsigned ras_entries = 32;
  bool no_bypass = false;
  bool stack_enabled = true;
  bool check_returns = false;
};

struct Lane {
  uint64_t pc = 0;
  uint32_t bits = 0;
  bool rvc = false;
  unsigned ftq_idx = 0;
  unsigned offset = 0;
  bool slot_valid = false;
  unsigned slot = 0;
  bool pred_taken = false;
  uint64_t pred_target = 0;
  bool exc = false;
  unsigned cause = 0;
  uint64_t tval = 0;
};

struct StackState {
  std::vector<uint64_t> entries;
  std::vector<bool> known;
  std::vector<uint64_t> written;
  unsigned pointer = 0;
  unsigned count = 0;
  bool filled = false;
  bool may_fill = false;

  void reset(unsigned size);
  void push(uint64_t value, uint64_t generation = 0);
  void pop();
  bool top_known() const;
  uint64_t top() const;
};

struct Expected {
  uint64_t history = 0;
  uint64_t count = 0;
  StackState stack;
};

// line and size limit of a block that starts at the given address
inline uint64_t block_limit(uint64_t start) {
  uint64_t to_line_end = 64 - (start & 63);
  return start + (to_line_end < 32 ? to_line_end : 32);
}

// the limit of a block in the last line of the address space wraps to 0, so blocks are compared by their length
inline uint64_t block_length(uint64_t start) { return block_limit(start) - start; }

inline uint64_t block_start_of(const Lane &lane, unsigned length) { return lane.pc + length - 2 - 2 * lane.offset; }

// ideal partition of an architectural path into fetch blocks
struct ArchBlock {
  size_t first_step = 0;
  uint64_t start = 0;
  unsigned instructions = 0;
  bool taken_exit = false;
};

std::vector<ArchBlock> partition(const std::vector<Step> &steps, bool no_bypass, std::string &error);

// what the testbench sees in one cycle after a back-end redirect presented in cycle r
struct RestartCycle {
  // the cache accepted a block
  bool fire = false;
  // F0 offered a block that the cache did not accept
  bool cache_wait = false;
  // a table stalled final selection in the cycle before, which training may do by taking its port
  bool steal = false;
  // final selection was held for FTQ room in the cycle before, or the corrected block waited for its entry
  bool hold = false;
  // a misfetch corrected a block of the window, so the tables were not warm for it
  bool btb_miss = false;
};

enum RestartCause { kCauseCache, kCauseSteal, kCauseBtbMiss, kCauseHold, kCauseEarlySteal, kCauseRestart, kCauses };
extern const char *const kRestartCauseNames[kCauses];

// The corrected block is due at the cache in r+1 and each of the next four blocks in the cycle after the one
// before. A cycle without a block is charged to a stall (of the cache or of a table), a BTB miss or a hold seen
// in it, and otherwise to the restart itself. A table stall in the five cycles after the redirect is not
// excused, because the specification lets training take no prediction cycle there.
class RestartWindow {
 public:
  RestartWindow() = default;
  explicit RestartWindow(uint64_t presented) : presented_(presented) {}

  void step(uint64_t cycle, const RestartCycle &seen);
  bool complete() const { return fires_.size() >= kBlocks; }
  uint64_t presented() const { return presented_; }
  const std::vector<uint64_t> &fires() const { return fires_; }
  unsigned charged(RestartCause cause) const { return causes_[cause]; }
  RestartCause last_cause() const { return last_cause_; }
  unsigned restart_bubbles() const { return causes_[kCauseRestart] + causes_[kCauseEarlySteal]; }
  // outside the conditions of the target: the cache refused a block, a block waited for room or an entry, or
  // the tables missed
  bool excused() const { return cache_wait_ || hold_ || btb_miss_; }
  bool target_met() const;
  // the restart's own timing: X in r+1 and each later block in the cycle after the one before, every idle cycle
  // charged to a stall, a BTB miss or a hold
  bool timing_met() const { return complete() && restart_bubbles() == 0; }
  uint64_t delay() const { return fires_.empty() ? 0 : fires_[0] - presented_; }
  uint64_t bubbles() const { return complete() ? fires_[kBlocks - 1] - fires_[0] - (kBlocks - 1) : 0; }

  static constexpr unsigned kBlocks = 5;
  static constexpr unsigned kQuietCycles = 5;

 private:
  uint64_t presented_ = 0;
  std::vector<uint64_t> fires_;
  unsigned causes_[kCauses] = {};
  RestartCause last_cause_ = kCauseRestart;
  bool cache_wait_ = false;
  bool hold_ = false;
  bool btb_miss_ = false;
};

class FetchModel {
 public:
  explicit FetchModel(const ModelConfig &config);

  void reset(uint64_t reset_pc);
  void configure(bool no_bypass, bool stack_enabled) {
    config_.no_bypass = no_bypass;
    config_.stack_enabled = stack_enabled;
    if (!stack_enabled) stack_known_ = false;
  }
  std::string deliver(const Lane &lane);

  enum class Kind { mispredict, refetch, serialize, misfetch };
  struct Redirect {
    Kind kind = Kind::mispredict;
    unsigned ftq_idx = 0;
    uint64_t pc = 0;
    bool taken = false;
    uint64_t target = 0;
    bool clear_history = false;
    bool clear_stack = false;
  };
  std::string redirect(const Redirect &event);

  bool settled(unsigned ftq_idx, uint64_t min_sequence = 0) const;
  Expected expected_after(unsigned ftq_idx, uint64_t min_sequence = 0) const;
  uint64_t sequence() const { return sequence_; }
  void set_cycle(uint64_t cycle) {
    cycle_ = cycle;
    cycle_known_ = true;
  }

  uint64_t delivered() const { return delivered_; }

  struct ReturnChecks {
    uint64_t with_entries = 0;
    uint64_t filled_empty = 0;
    uint64_t empty = 0;
    uint64_t unknown = 0;
    uint64_t targets = 0;
  };
  const ReturnChecks &return_checks() const { return return_checks_; }

 private:
  struct Entry {
    uint64_t pc = 0;
    unsigned length = 0;
    Cti cti = Cti::none;
    bool taken = false;
  };

  struct Block {
    uint64_t sequence = 0;
    unsigned ftq_idx = 0;
    uint64_t start = 0;
    int last_offset = -1;
    unsigned ctis = 0;
    bool ends = false;
    bool corrected = false;
    bool closed = false;
    bool clears_history = false;
    bool clears_stack = false;
    bool resolved = false;
    uint64_t resolved_pc = 0;
    std::vector<Entry> entries;
    uint64_t history_before = 0;
    uint64_t count_before = 0;
    StackState stack_before;
    uint64_t generation = 0;
  };

  void close_current();
  void apply_block(const Block &block, uint64_t &history, uint64_t &count, StackState &stack) const;
  Block *youngest(unsigned ftq_idx);
  const Block *youngest(unsigned ftq_idx, uint64_t min_sequence = 0) const;
  void reopen(Block &block);
  void repair_stack(StackState &stack);
  void settle_known(StackState &stack) const;
  StackState latest_stack() const;
  bool may_reach_depth(const StackState &latest) const;
  void keep_filled(StackState &stack, const StackState &latest, bool squashed) const;
  std::string check_return(const Block &block, const Lane &lane);
  Block &open_block(unsigned ftq_idx, uint64_t start);
  std::string add_entry(Block &block, const Lane &lane, const Insn &insn);

  ModelConfig config_;
  std::deque<Block> blocks_;
  uint64_t history_ = 0;
  uint64_t count_ = 0;
  StackState stack_;
  uint64_t expected_pc_ = 0;
  // the lane whose prediction gave expected_pc_, when no redirect came after it
  bool expected_from_lane_ = false;
  uint64_t expected_from_ = 0;
  bool chain_known_ = false;
  bool fault_pending_ = false;
  bool stack_repair_pending_ = false;
  bool squash_may_fill_ = false;
  uint64_t repairs_ = 0;
  std::vector<uint64_t> clobbered_;
  std::map<unsigned, uint64_t> replayed_;
  bool stack_known_ = true;
  uint64_t cycle_ = 0;
  bool cycle_known_ = false;
  uint64_t cleared_at_ = 0;
  ReturnChecks return_checks_;
  uint64_t delivered_ = 0;
  uint64_t sequence_ = 0;
};

}  // namespace gm
