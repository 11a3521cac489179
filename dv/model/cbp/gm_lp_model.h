#ifndef GM_LP_MODEL_H
#define GM_LP_MODEL_H

#include <array>
#include <cstdint>
#include <deque>

namespace gm {

// layout constants shared with rtl/include/gm_lp_defs.vh
constexpr int kLpWays = 4;
constexpr int kLpSets = 8;
constexpr unsigned kLpTagMask = 0xfff;
constexpr unsigned kLpCountMax = 4095;
constexpr unsigned kLpConfMax = 3;
constexpr unsigned kLpAgeMax = 3;
constexpr unsigned kLpAllocMask = 0xff;

struct LpEntry {
  bool valid = false;
  unsigned owner = 0;
  unsigned tag = 0;
  unsigned dir = 0;  // direction that continues the loop
  unsigned trip = 0;
  unsigned conf = 0;
  unsigned age = 0;
  bool synced = false;
  unsigned count = 0;  // speculative count
  unsigned alloc = 0;
  bool useful = false;  // confident, and its override has corrected the conditional predictor since
};

struct LpConfig {
  bool enable = true;
  bool part_en = false;
  unsigned owner = 0;
  // a synced entry whose branch leaves twice in a row takes the direction it left in as its
  // continuing one and syncs again; clear only to study the rule without the turn
  bool turn = true;
  // which ways of the set a refused allocation ages: every valid way, only ways that are not
  // confident, or every way on one refusal in age_period of the set (a design study)
  enum AgeRule { age_all, age_unconfident, age_period_all } age_rule = age_unconfident;
  unsigned age_period = 4;
};

// lookup of one slot, carried with the block to its training
struct LpSlotMeta {
  bool hit = false;
  bool over = false;  // the override was used
  unsigned way = 0;
  unsigned offset = 0;
  unsigned alloc = 0;
  unsigned count = 0;  // speculative count seen
};

// one slot of a block as it resolved
struct LpSlot {
  bool cond = false;
  uint64_t address = 0;  // address of the branch's last halfword
  unsigned offset = 0;
  unsigned taken = 0;
};

struct LpRecord {
  unsigned owner = 0;
  std::array<LpSlot, 2> slot{};
  std::array<LpSlotMeta, 2> meta{};
  unsigned predicted = 0;  // slot directions after any override
  unsigned cbp_taken = 0;  // slot directions of the conditional predictor
};

class LpModel {
 public:
  LpModel() { reset(); }
  void reset();

  static unsigned set_of(uint64_t address);
  static unsigned tag_of(uint64_t address);

  // lookup of the conditional slots of one block, and the directions after the override
  std::array<LpSlotMeta, 2> lookup(const std::array<LpSlot, 2>& slot, const LpConfig& cfg) const;
  unsigned predict(const std::array<LpSlot, 2>& slot, const std::array<LpSlotMeta, 2>& meta,
                   unsigned cbp_taken) const;

  // the count each hit slot reaches on the path followed, as a repair leaves it
  void update(const LpRecord& rec, const LpConfig& cfg);
  void train(const LpRecord& rec, const LpConfig& cfg);
  void flush();

  const LpEntry& entry(unsigned set, unsigned way) const { return sets_[set][way]; }

  struct Counts {
    uint64_t overrides = 0;  // resolved slots that the override predicted
    uint64_t wrong = 0;      // of those, resolved in the other direction
    uint64_t allocations = 0;
    uint64_t refused = 0;    // allocations that found no way and aged the set
    uint64_t trained = 0;
    uint64_t stale = 0;      // hit slots whose entry was reallocated before training
    uint64_t turned = 0;
    uint64_t desynced = 0;   // resolved slots whose branch had an entry that their lookup missed
    uint64_t evicted_useful = 0;  // allocations that replaced a confident entry whose override corrected
  };
  const Counts& counts() const { return counts_; }

 private:
  std::array<std::array<LpEntry, kLpWays>, kLpSets> sets_{};
  std::array<unsigned, kLpSets> refusals_{};
  unsigned next_alloc_ = 0;
  Counts counts_;
};

// the loop predictor beside the conditional predictor of the accuracy model: the reference trains at
// the branch itself, the ahead mode at commit, a number of blocks later
class LpRunner {
 public:
  LpRunner(bool delayed, unsigned delay) : delayed_(delayed), delay_(delay) {}

  // predicts one block, updates its counts and queues its training; gives the slot directions
  unsigned block(const std::array<LpSlot, 2>& slot, unsigned cbp_taken, const LpConfig& cfg);

  const LpModel& model() const { return model_; }
  const LpRecord& last() const { return last_; }

 private:
  LpRecord last_;
  bool delayed_;
  unsigned delay_;
  LpModel model_;
  std::deque<LpRecord> pending_;
};

}  // namespace gm

#endif
