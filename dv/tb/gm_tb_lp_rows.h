#pragma once
#include <cstdint>
#include <string>
#include <vector>

#include "gm_tb_signals.h"

namespace gm {

class Testbench;

// LOOP_OVERRIDES and LOOP_WRONG read and cleared at random phases, compared with the status
// pulses of gm_lp since each register's last clear
class StatusCheck {
 public:
  explicit StatusCheck(Testbench &bench);
  bool probes();
  void sample();
  bool finished();
  void report(std::string &text, bool &met);

 private:
  struct Access {
    uint64_t cycle = 0;
    unsigned reg = 0;
    bool clear = false;
    uint32_t value = 0;
  };
  uint64_t pulses(unsigned reg, int64_t cycle) const;
  uint64_t expected(const Access &read, uint64_t cleared, unsigned read_delay, unsigned clear_delay) const;
  unsigned mismatches(unsigned read_delay, unsigned clear_delay, std::string &first) const;
  void queue(unsigned reg, bool clear);
  void timed();
  void timed_report(std::string &text);

  Testbench &bench_;
  bool ready_ = false;
  Probe pulse_[2];
  Probe take_valid_, take_ready_;
  // pulses of each register up to and including a cycle
  std::vector<uint64_t> totals_[2];
  std::vector<Access> accesses_;
  uint64_t next_access_ = 0;
  unsigned final_state_ = 0;
  uint64_t quiet_since_ = 0;
  uint64_t other_accesses_ = 0;
  // cycles with a pulse for both slots
  uint64_t doubles_[2] = {0, 0};
  // pulses in a cycle in which gm_lp takes no record
  uint64_t untaken_ = 0;

  // timed accesses: one block is committed alone and the access is placed on the cycle its record is taken
  enum Kind { read_overrides, clear_overrides, read_wrong, clear_wrong, kinds };
  enum Phase { free, hold, take };
  Probe advance_, override_, reach_, index_;
  // per FTQ entry, slots whose override the exit reaches, and of those the slots resolved as mispredicts
  std::vector<unsigned> stand_override_, stand_wrong_;
  Phase phase_ = free;
  unsigned kind_ = read_overrides;
  uint64_t block_ = 0;
  uint64_t hold_since_ = 0;
  uint64_t commit_cycle_ = 0;
  uint64_t access_sample_ = 0;
  bool access_planned_ = false;
  bool access_queued_ = false;
  bool access_done_ = false;
  uint64_t access_cycle_ = 0;
  uint64_t take_cycle_ = 0;
  uint64_t last_take_ = 0;
  uint64_t next_trial_ = 0;
  int latency_ = -1;
  uint64_t latency_misses_ = 0;
  uint64_t trials_[kinds] = {};
  uint64_t met_[kinds] = {};
  uint64_t abandoned_ = 0;
};

// the program set's loop programs run with LP_EN set and cleared, each from a reset, and the
// conditional mispredicts of both settings compared
class GainRun {
 public:
  GainRun(Testbench &bench, const std::vector<std::string> &programs);
  bool next();
  void report(std::string &text, bool &met);

 private:
  struct Phase {
    std::string program;
    std::string elf;
    std::string trace;
    bool lp_off = false;
    uint64_t mispredicts = 0;
    uint64_t conditionals = 0;
    uint64_t instructions = 0;
    uint64_t cycles = 0;
  };
  void mark();

  Testbench &bench_;
  std::vector<Phase> phases_;
  size_t current_ = 0;
  uint64_t start_mispredicts_ = 0;
  uint64_t start_conditionals_ = 0;
  uint64_t start_instructions_ = 0;
  uint64_t start_cycle_ = 0;
};

}  // namespace gm
