#pragma once
#include <cstdint>
#include <map>
#include <string>
#include <vector>

#include "gm_image.h"
#include "gm_refmodel.h"
#include "gm_trace.h"

namespace gm {

class Testbench;
struct Request;

// directed cases of addresses that the block cannot fetch: refetches of fault lanes and of the exits before them,
// the chain of predicted targets across mispredicts, a younger mispredict to such an address ahead of an older
// one, and code at the top of the physical address space
class FullAddressCheck {
 public:
  explicit FullAddressCheck(Testbench &bench);
  std::string prepare();
  void place(Image &image) const;
  void reset();
  bool refetch_trap(const Lane &lane);
  void mispredicted(const Lane &lane, bool taken, uint64_t target);
  void lane(const Lane &lane);
  void redirected(const Request &applied);
  void drive_early();
  void drive_late();
  void report(std::string &text, bool &met);

 private:
  struct Hold {
    size_t step = 0;
    uint64_t delay = 1;
    uint64_t since = 0;
  };
  struct TrapRefetch {
    Lane lane;
    bool seen_again = false;
  };
  enum Phase { idle, wait_younger, present_younger, younger_applied, branch_applied, refetch_branch, refetched,
               check_branch };

  bool hold(size_t step, Hold &held);
  void release(size_t step, uint64_t delay);
  void release_branch();

  Testbench &bench_;
  std::vector<uint8_t> top_code_;
  uint64_t top_base_ = 0;

  std::map<size_t, TrapRefetch> trap_refetches_;
  uint64_t fault_lane_refetches_ = 0;
  uint64_t exit_refetches_ = 0;
  uint64_t faults_again_ = 0;

  std::vector<Hold> holds_;
  bool exit_pending_ = false;
  uint64_t chain_exits_ = 0;
  uint64_t chain_held_ = 0;
  uint64_t chain_timeouts_ = 0;

  Phase phase_ = idle;
  Hold branch_hold_;
  Lane branch_;
  size_t branch_step_ = 0;
  uint64_t branch_block_ = 0;
  bool branch_taken_ = false;
  uint64_t branch_target_ = 0;
  uint64_t branch_fallthrough_ = 0;
  Lane younger_;
  uint64_t younger_target_ = 0;
  uint64_t phase_since_ = 0;
  uint64_t younger_cases_ = 0;
  uint64_t younger_same_entry_ = 0;
  uint64_t younger_missing_ = 0;
  uint64_t younger_aborted_ = 0;
};

// the mode in which the instruction after a serializing instruction is fetched, when the trace gives a fault there
// and so no mode of its own
Mode mode_after(const Step &step);

}  // namespace gm
