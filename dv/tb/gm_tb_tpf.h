#pragma once
#include <cstdint>
#include <deque>
#include <map>
#include <string>
#include <vector>

#include "gm_tb_signals.h"
#include "gm_tpf_model.h"

namespace gm {

class Testbench;

class TpfCheck {
 public:
  explicit TpfCheck(Testbench &bench);
  bool probes();
  void reset();
  void after_reset();
  void drive();
  void sample();
  void edge();
  void serialized(uint32_t ctrl_before, uint32_t flushes, uint32_t owner_before, unsigned command);
  bool want_reset();
  bool another_phase();
  bool finished();
  void report(std::string &text, bool &met);

 private:
  struct Burst {
    bool active = false;
    uint64_t line = 0;
    bool cacheable = false;
    bool triggered = false;
    uint64_t trigger_cycle = 0;
    unsigned owner = 0;
    bool hinted = false;
    bool record_enable = true;
    bool poisoned = false;
    bool maybe_poisoned = false;
    bool bad = false;
    unsigned beats = 0;
  };
  struct Trigger {
    uint64_t cycle = 0;
    uint64_t line = 0;
    unsigned owner = 0;
    bool hinted = false;
    bool record_enable = true;
    bool poisoned = false;
    bool maybe_poisoned = false;
    bool matched = false;
  };
  struct Fill {
    uint64_t line = 0;
    unsigned owner = 0;
    bool hinted = false;
    bool record_enable = true;
    bool l2_miss = false;
    bool optional = false;
    bool record_known = true;
    uint64_t cycle = 0;
  };
  struct Sampled {
    bool hint_valid = false;
    bool hint_ready = false;
    uint64_t hint_addr = 0;
    bool ar_fire = false;
    unsigned ar_id = 0;
    uint64_t ar_addr = 0;
    unsigned ar_cache = 0;
    bool r_fire = false;
    unsigned r_id = 0;
    unsigned r_resp = 0;
    bool r_last = false;
    bool r_user = false;
    bool trigger = false;
    uint64_t trigger_line = 0;
    bool trigger_hit = false;
    bool fill = false;
    uint64_t fill_line = 0;
    bool fill_hinted = false;
    bool fill_record = false;
    bool fill_miss = false;
    bool restart = false;
    bool push = false;
    uint64_t push_line = 0;
    bool fetch_stall = false;
  };

  void fail(const std::string &reason);
  void apply_change(uint64_t cycle);
  void directed();
  void queue_write(unsigned address, uint32_t data);
  void queue_reads(bool final);
  bool presented_now() const { return now_.hint_valid && !now_.hint_ready; }
  void need(const std::string &event, uint64_t count, std::string &text, bool &met);

  Testbench &bench_;
  bool checking_ = false;
  TpfModel model_;
  // the status registers count from the last reset, the model's counts from the start of the run
  TpfModel::Counts counts_at_reset_;
  Sampled now_;
  bool sampled_ = false;

  Probe trigger_valid_, trigger_line_, trigger_hit_, fill_valid_, fill_line_, restart_, push_valid_, push_line_;
  Probe fill_hinted_, fill_record_, fill_miss_;

  Burst bursts_[4];
  std::deque<Trigger> triggers_;
  std::deque<Fill> fills_;

  // a change applied in this cycle
  bool change_pending_ = false;
  TpfModel::Change change_;
  unsigned change_before_owner_ = 0;
  bool fence_now_ = false;
  bool hint_ready_ = false;
  bool l2_user_ = false;
  uint64_t register_drops_ = 0;
  bool drops_read_at_end_ = false;
  unsigned final_state_ = 0;
  uint64_t last_trigger_ = 0;
  uint64_t final_since_ = 0;
  uint64_t last_change_ = 0;

  // hint port
  bool was_valid_ = false;
  uint64_t was_addr_ = 0;
  bool was_ready_ = false;
  unsigned idle_with_hints_ = 0;
  uint64_t last_send_cycle_ = 0;

  // figures
  uint64_t cycles_ = 0;
  uint64_t stall_cycles_ = 0;
  uint64_t fetch_misses_ = 0;
  uint64_t hints_sent_ = 0;
  uint64_t uncached_bursts_ = 0;
  uint64_t error_bursts_ = 0;
  uint64_t poisoned_bursts_ = 0;
  uint64_t flushed_misses_ = 0;
  uint64_t kept_after_[3] = {};
  uint64_t owner_checked_ = 0;
  uint64_t partition_changes_ = 0;
  uint64_t resets_mid_stream_ = 0;
  uint64_t register_reads_ = 0;
  uint64_t max_fill_run_ = 0;
  uint64_t fill_run_ = 0;
  uint64_t last_fill_ = 0;
  uint64_t last_fill_run_end_ = 0;
  uint64_t trigger_bursts_ = 0;
  std::deque<uint64_t> queued_cycles_;

  // pass boundaries of the compared kernel
  std::vector<size_t> pass_steps_;
  bool after_first_pass_ = false;
  uint64_t pass_cycles_ = 0, pass_stalls_ = 0, pass_misses_ = 0;
  unsigned phase_ = 0;
  struct Figures {
    uint64_t cycles = 0, stalls = 0, misses = 0;
    uint64_t late_cycles = 0, late_stalls = 0, late_misses = 0;
  } figures_[2];

  // directed stimulus
  unsigned step_ = 0;
  uint64_t step_since_ = 0;
  bool reset_wanted_ = false;
  unsigned resets_done_ = 0;
  unsigned next_context_ = 5;
};

}  // namespace gm
