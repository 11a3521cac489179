#pragma once
#include <cstdint>
#include <deque>
#include <map>
#include <string>
#include <unordered_map>
#include <vector>

#include "gm_loop_model.h"
#include "gm_tb_signals.h"

namespace gm {

class Testbench;
struct Lane;

// internal net of any width read through VPI
class WideProbe {
 public:
  WideProbe() = default;
  explicit WideProbe(const std::string &path);
  bool found() const { return handle_ != nullptr; }
  const std::string &path() const { return path_; }
  unsigned width() const { return width_; }
  void read(std::vector<uint32_t> &words) const;

 private:
  std::string path_;
  vpiHandle handle_ = nullptr;
  unsigned width_ = 0;
};

uint64_t field_of(const std::vector<uint32_t> &words, unsigned low, unsigned width);

// integer localparams of the RTL include files, so that record fields follow the RTL layout
class Layout {
 public:
  bool load(std::string &error);
  unsigned operator()(const std::string &name);
  const std::string &missing() const { return missing_; }

 private:
  bool evaluate(const std::string &text, long &value);
  std::map<std::string, long> values_;
  std::string missing_;
};

// one sampled cycle at the ports of gm_lp
struct LoopPorts {
  bool enabled = false;
  bool partition = false;
  unsigned owner = 0;
  bool flush = false;
  uint64_t pc = 0;
  bool dinfo_valid = false;
  uint64_t dinfo = 0;
  unsigned hit = 0;
  unsigned override_bits = 0;
  unsigned direction = 0;
  uint64_t meta = 0;
  bool advance = false;
  unsigned reach = 0;
  unsigned taken = 0;
  bool record_valid = false;
  bool ready = false;
  std::vector<uint32_t> record;
  unsigned stat_override = 0;
  unsigned stat_wrong = 0;
  std::vector<uint32_t> snapshot;
  uint64_t valid = 0;
  bool load = false;
  bool fix = false;
  unsigned alloc_idx = 0;
  bool block_valid = false;
  // BTB ways whose partial tag matched the block in final selection, and the way its predecessor named
  unsigned way_hits = 0;
  unsigned predicted_way = 0;
  unsigned cbp_taken = 0;
};

// what a stood block looked up, kept per FTQ entry
struct LoopStand {
  bool stood = false;
  uint64_t sequence = 0;
  uint64_t cycle = 0;
  LoopLookup lookup;
  bool taken[2] = {false, false};
  // the conditional predictor's direction after the override, which a repair follows once
  // predecode supplies a target that final selection lacked
  bool direction[2] = {false, false};
  bool gone[2] = {false, false};
  std::vector<unsigned> counts;
  // the conditional predictor's directions at the lookup
  unsigned cbp = 0;
  // a misfetch rewrote the metadata, which the record must then carry
  bool rewritten = false;
  bool misfetched = false;
};

struct LoopRedirect {
  bool active = false;
  unsigned ftq_idx = 0;
  enum Kind { mispredict, misfetch, serialize, refetch } kind = mispredict;
  unsigned offset = 0;
  bool taken = false;
};

struct LoopBranch {
  uint64_t exits = 0;
  uint64_t exits_wrong = 0;
  uint64_t continues_wrong = 0;
  uint64_t late_exits_wrong = 0;
  uint64_t confident_wrong = 0;
  uint64_t overridden_exits = 0;
};

class LoopCheck {
 public:
  explicit LoopCheck(Testbench &bench);
  bool probes();
  void reset();
  void sample();
  void redirect(const LoopRedirect &redirect);
  void edge();
  void committed(unsigned ftq_idx);
  void branch(const Lane &lane, unsigned length, int64_t displacement, bool predicted_taken, bool taken, size_t step);
  bool finished();
  void report(std::string &text, bool &met);
  // the last restore at the entry loaded a count of a synced entry other than the live one
  uint64_t held_x_hits() const { return held_x_hits_; }
  bool restore_moved(unsigned ftq_idx) const {
    return ftq_idx < restore_moved_.size() && restore_moved_[ftq_idx];
  }

 private:
  void fail(const std::string &reason);
  LoopLookup lookup_now() const;
  void compare_lookup(const LoopLookup &lookup);
  void apply_redirect();
  bool misfetch_fix(const LoopStand &stand, LoopFix &fix, bool gone[2], LoopCorrected &corrected, bool known[2]);
  void check_metadata(const LoopRecord &record, const LoopLookup &expected);
  void train();
  void apply_training();
  bool counts_match(std::string &difference) const;
  void check_counts();
  std::string path_check(const char *name, uint32_t value, uint64_t expected) const;

  Testbench &bench_;
  Layout layout_;
  bool ready_ = false;
  LoopModel model_;
  LoopPorts now_;
  bool sampled_ = false;
  LoopPorts before_;
  bool have_before_ = false;
  uint64_t quiet_until_ = 0;
  uint64_t train_quiet_until_ = 0;
  uint64_t uncertain_ = 0;

  Probe enabled_, partition_, owner_, flush_, pc_, dinfo_valid_, dinfo_, hit_, override_, direction_, meta_;
  Probe advance_, reach_, taken_, record_valid_, ready_probe_, stat_override_, stat_wrong_, valid_, load_, fix_;
  WideProbe record_, snapshot_;
  Probe selection_idx_;
  // read only for the verbose log, never by the model
  Probe fix_reach_, fix_taken_;
  unsigned ftq_entries_ = 32;
  unsigned count_width_ = 12;

  // the first lookup of the block waiting in final selection
  struct Held {
    bool valid = false;
    unsigned idx = 0;
    uint64_t pc = 0;
    bool dinfo_valid = false;
    uint64_t dinfo = 0;
    unsigned owner = 0;
    bool enabled = false;
    bool partition = false;
    LoopLookup lookup;
    unsigned cbp = 0;
    bool same(const LoopPorts &p) const {
      return valid && idx == p.alloc_idx && pc == p.pc && dinfo_valid == p.dinfo_valid && dinfo == p.dinfo &&
             owner == p.owner && enabled == p.enabled && partition == p.partition;
    }
  } held_;
  uint64_t held_lookups_ = 0;

  std::vector<LoopStand> stands_;
  std::vector<unsigned> released_;
  std::deque<std::pair<uint64_t, LoopRecord>> pending_;
  // entries committed while their block was still in final selection
  std::vector<bool> committed_early_;
  uint64_t commits_before_stand_ = 0;
  uint64_t sequence_ = 0;
  LoopRedirect redirect_;
  unsigned count_checks_pending_ = 0;
  std::string first_difference_;
  std::string redirect_name_;

  // commit order of blocks, to tell records from before a flush
  struct Committed {
    uint64_t pc = 0;
    uint64_t generation = 0;
    bool rewritten = false;
    bool misfetched = false;
    uint64_t cycle = 0;
    LoopLookup lookup;
  };
  std::deque<Committed> committed_;
  uint64_t generation_ = 0;

  // figures
  uint64_t lookups_compared_ = 0;
  uint64_t lookups_skipped_ = 0;
  uint64_t lookup_mismatches_ = 0;
  uint64_t count_checks_ = 0;
  uint64_t count_mismatches_ = 0;
  uint64_t count_checks_skipped_ = 0;
  uint64_t records_ = 0;
  uint64_t records_stale_ = 0;
  uint64_t records_unmatched_ = 0;
  uint64_t records_disabled_ = 0;
  uint64_t stat_mismatches_ = 0;
  uint64_t overrides_used_ = 0;
  uint64_t overrides_wrong_ = 0;
  uint64_t stat_overrides_ = 0;
  uint64_t stat_wrong_total_ = 0;
  uint64_t allocations_ = 0;
  uint64_t allocations_in_flight_ = 0;
  uint64_t failed_allocations_ = 0;
  uint64_t replaced_records_ = 0;
  uint64_t restores_ = 0;
  uint64_t corrections_ = 0;
  uint64_t both_slots_ = 0;
  uint64_t selection_redirects_ = 0;
  uint64_t young_redirects_ = 0;
  uint64_t redirect_ages_[8] = {};
  uint64_t both_way_overrides_ = 0;
  uint64_t other_way_overrides_ = 0;
  // entries whose count a restore changed, and corrected blocks that hit one of them
  uint64_t restored_changed_ = 0;
  bool x_pending_ = false;
  std::vector<bool> x_changed_;
  std::vector<bool> restore_moved_;
  uint64_t held_x_hits_ = 0;
  bool held_x_pending_ = false;
  uint64_t load_cycle_lookups_ = 0;
  uint64_t x_redirects_ = 0;
  uint64_t flushes_ = 0;
  uint64_t loads_seen_ = 0;
  uint64_t confident_ = 0;
  uint64_t uncertain_events_ = 0;
  uint64_t stand_checks_ = 0;
  uint64_t port_overrides_ = 0;
  uint64_t port_wrong_ = 0;
  std::deque<std::pair<uint64_t, uint64_t>> override_history_;
  uint64_t last_record_cycle_ = 0;
  uint64_t register_reads_ = 0;
  uint64_t discarded_before_ = 0;
  uint64_t stand_mismatches_ = 0;
  uint64_t misfetch_found_ = 0;
  uint64_t misfetch_directions_ = 0;
  uint64_t misfetch_moved_ = 0;
  uint64_t metadata_checks_ = 0;
  uint64_t metadata_mismatches_ = 0;
  // a training drop that names no block leaves a committed block without a record, so a later record of the
  // same start may be matched to it; the metadata check then waits until no committed block is pending
  bool metadata_unsure_ = false;
  uint64_t metadata_skipped_ = 0;
  uint64_t drops_placed_ = 0;
  uint64_t last_drop_cycle_ = 0;
  uint64_t metadata_near_drops_ = 0;
  // the shortest delay from a commit to the take of its record, which is the delay to the queue
  uint64_t record_delay_ = ~0ull;
  // instruction lengths on the program's path, and misfetched blocks whose straddle they decided
  std::unordered_map<uint64_t, unsigned> lengths_;
  uint64_t straddle_fixes_ = 0;
  std::map<uint64_t, LoopBranch> branches_;
  // overridden branches on the program's path, those resolved against the override, and branches whose
  // block's lookup is not known
  uint64_t path_overrides_ = 0;
  uint64_t path_wrong_ = 0;
  uint64_t path_unknown_ = 0;
  FILE *dump_ = nullptr;

  // end of run register reads
  unsigned final_state_ = 0;
  uint64_t phase_pc_ = 0;
  bool phase_flushed_ = false;
  uint64_t run_pc_ = 0;
  size_t run_step_ = SIZE_MAX;
  uint64_t runs_ = 0;
  uint64_t run_flushes_ = 0;
  uint64_t final_quiet_ = 0;
};

}  // namespace gm
