#pragma once
#include <cstdint>
#include <map>
#include <string>
#include <vector>

namespace gm {

constexpr unsigned kLoopSets = 8;
constexpr unsigned kLoopWays = 4;
constexpr unsigned kLoopEntries = kLoopSets * kLoopWays;
constexpr unsigned kLoopCountMax = 4095;
constexpr unsigned kLoopConfidenceMax = 3;
constexpr unsigned kLoopAgeMax = 3;

struct LoopEntry {
  bool valid = false;
  unsigned owner = 0;
  unsigned tag = 0;
  bool continue_taken = false;
  unsigned trip = 0;
  unsigned confidence = 0;
  unsigned age = 0;
  bool synced = false;
  unsigned count = 0;
  unsigned allocation = 0;
  // why the entry last left sync, for the gain study: 0 never synced, 1 a misfetched block, 2 any other block
  unsigned desync_cause = 0;
};

// one slot of a lookup, as the model saw it
struct LoopSlot {
  bool conditional = false;
  unsigned offset = 0;
  unsigned set = 0;
  unsigned tag = 0;
  bool hit = false;
  unsigned way = 0;
  unsigned allocation = 0;
  unsigned count = 0;
  bool override_used = false;
  bool direction = false;
  bool continue_taken = false;
  // entry state behind the override decision
  bool synced = false;
  unsigned confidence = 0;
  unsigned trip = 0;
  unsigned desync_cause = 0;
};

struct LoopLookup {
  uint64_t pc = 0;
  unsigned owner = 0;
  bool straddle = false;
  LoopSlot slot[2];
};

// the corrected path of a redirected block, per slot
struct LoopFix {
  bool reach[2] = {false, false};
  bool taken[2] = {false, false};
};

// the slots of a misfetched block's corrected decode information, with the corrected path through them
struct LoopCorrected {
  bool conditional[2] = {false, false};
  unsigned offset[2] = {0, 0};
  bool reach[2] = {false, false};
  bool taken[2] = {false, false};
};

// what training needs from one record
struct LoopRecord {
  uint64_t pc = 0;
  unsigned owner = 0;
  bool misfetched = false;
  bool conditional[2] = {false, false};
  unsigned offset[2] = {0, 0};
  bool resolved[2] = {false, false};
  bool taken[2] = {false, false};
  bool predicted[2] = {false, false};
  bool cbp_taken[2] = {false, false};
  bool hit[2] = {false, false};
  bool override_used[2] = {false, false};
  unsigned way[2] = {0, 0};
  unsigned lookup_offset[2] = {0, 0};
  unsigned allocation[2] = {0, 0};
  unsigned count[2] = {0, 0};
};

struct LoopTraining {
  bool trained[2] = {false, false};
  bool stale_entry[2] = {false, false};
  bool override_used[2] = {false, false};
  bool override_wrong[2] = {false, false};
  bool allocated = false;
  bool aged = false;
  bool turned = false;
  bool desynced = false;
  unsigned entry = 0;
  bool confident = false;
};

// slot field {valid, type, last halfword offset}; decode information {straddle, end, slot1, slot0}
inline bool dinfo_conditional(uint64_t dinfo, unsigned slot) {
  uint64_t field = (dinfo >> (8 * slot)) & 0xff;
  return (field >> 7) && ((field >> 4) & 7) == 0;
}
inline bool dinfo_valid_slot(uint64_t dinfo, unsigned slot) { return (dinfo >> (8 * slot + 7)) & 1; }
inline unsigned dinfo_offset(uint64_t dinfo, unsigned slot) { return unsigned((dinfo >> (8 * slot)) & 15); }
inline bool dinfo_straddle(uint64_t dinfo) { return (dinfo >> 20) & 1; }

class LoopModel {
 public:
  void reset();
  void flush();

  // address of the branch's last halfword, without a carry into the line address
  static uint64_t branch_address(uint64_t start, unsigned offset) {
    uint64_t low = ((start >> 1) + offset) & 31;
    return (start & ~63ull) | (low << 1);
  }
  static unsigned set_of(uint64_t address) { return unsigned(((address >> 1) ^ (address >> 6)) & 7); }
  static unsigned tag_of(uint64_t address) { return unsigned(((address >> 4) ^ (address >> 16)) & 0xfff); }

  LoopLookup lookup(uint64_t pc, bool dinfo_valid, uint64_t dinfo, bool enabled, bool partition,
                    unsigned owner) const;
  void advance(const LoopLookup &lookup, const bool reach[2], const bool taken[2], bool partition = false);
  // returns the entries whose count the correction wrote
  unsigned correct(const LoopLookup &lookup, const LoopFix &fix, bool partition);
  // A misfetch looks up each corrected conditional slot whose offset no hit slot used, corrects the
  // entries found from their present counts, and gives the block's rewritten metadata. Found entries
  // whose slot direction is not known are returned in unsure and left as they are.
  LoopLookup misfetch(const LoopLookup &lookup, const LoopCorrected &corrected, const bool known[2], bool enabled,
                      bool partition, uint64_t &unsure);
  // the misfetch lookup of one corrected slot, with the override it gives the corrected block
  LoopSlot find(const LoopLookup &lookup, unsigned offset, bool enabled, bool partition) const;
  LoopTraining train(const LoopRecord &record, bool enabled, bool partition);

  // the corrected path of a block through a mispredicted instruction at the offset, or up to a
  // serializing instruction there; slots that a misfetch removed are gone, and a slot after a
  // not-taken point keeps its predicted direction
  static LoopFix redirect_fix(const LoopLookup &lookup, const bool predicted[2], const bool gone[2], bool serialize,
                              unsigned offset, bool taken);

  std::vector<unsigned> counts() const;
  void load(const std::vector<unsigned> &counts);
  const LoopEntry &entry(unsigned index) const { return entries_[index]; }
  LoopEntry &entry(unsigned index) { return entries_[index]; }
  unsigned next_allocation() const { return next_allocation_; }
  uint64_t saturations() const { return saturations_; }

 private:
  LoopEntry entries_[kLoopEntries];
  unsigned next_allocation_ = 0;
  uint64_t saturations_ = 0;
};

// a standalone run of the model over a trace: every block is predicted from the model alone
// (the conditional predictor is taken to predict the continuing direction), stands, and trains
// in order a few blocks later
struct LoopTraceResult {
  std::map<uint64_t, uint64_t> exits;
  std::map<uint64_t, uint64_t> late_wrong;
  uint64_t overrides = 0;
  uint64_t allocations = 0;
  uint64_t stale = 0;
  uint64_t aged = 0;
  uint64_t blocks = 0;
  uint64_t repairs = 0;
  uint64_t repair_differences = 0;
  std::string error;
};

struct Step;

// with partitioning each privilege level is its own owner
LoopTraceResult run_loop_trace(const std::vector<Step> &steps, bool no_bypass, bool partitioned, unsigned delay,
                               unsigned warmup);

}  // namespace gm
