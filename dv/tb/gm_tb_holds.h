#pragma once
#include <cstdint>
#include <string>
#include <vector>

namespace gm {

class Testbench;
struct Observation;

// held serializing commits, flushes applied between loop runs, serializing inputs driven in
// reset, and an owner change at every serializing commit of the program
class HoldRows {
 public:
  explicit HoldRows(Testbench &bench);
  void reset_inputs(unsigned cycles);
  void drive_reset();
  void after_reset();
  bool hold_serialize();
  void redirect(const Observation &seen, bool mine);
  void sample();
  void report(std::string &text, bool &met);

 private:
  void drive_ser_inputs(unsigned cycles);
  void write_context();
  bool active() const;

  Testbench &bench_;

  // serializing inputs in reset
  uint64_t reset_ser_cycles_ = 0;
  uint64_t resets_ = 0;

  // held serializing commits
  uint64_t hold_block_ = 0;
  uint64_t hold_until_ = 0;
  bool holding_ = false;
  unsigned hold_idx_ = 0;
  bool hold_full_ = false;
  uint64_t holds_ = 0;
  uint64_t full_holds_ = 0;
  uint64_t held_misfetches_ = 0;
  uint64_t other_held_misfetches_ = 0;
  uint64_t longest_hold_ = 0;
  uint64_t shortest_hold_ = ~0ull;
  uint64_t hold_started_ = 0;

  // flushes written for the serializing commit that ends a run
  uint64_t seen_reconfigs_ = 0;
  uint64_t flushes_written_ = 0;
  uint64_t flushes_applied_ = 0;
  uint32_t flush_waiting_ = 0;
  uint64_t flush_cycle_ = 0;
  uint64_t misfetches_after_flush_ = 0;

  // owner changes at serializing commits, and the redirects that follow the first
  uint64_t owner_changes_ = 0;
  bool context_due_ = false;
  uint64_t owner_cycle_ = 0;
  unsigned owner_idx_ = 0;
  std::vector<std::string> after_owner_;
};

}  // namespace gm
