#pragma once
#include <cstdint>
#include <cstddef>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "Vgm_ifu.h"
#include "gm_image.h"
#include "gm_ifu_regs.h"
#include "gm_refmodel.h"
#include "gm_rv.h"
#include "gm_tb_fulladdr.h"
#include "gm_tb_holds.h"
#include "gm_tb_loop.h"
#include "gm_tb_lp_rows.h"
#include "gm_tb_memory.h"
#include "gm_tb_signals.h"
#include "gm_tb_tpf.h"
#include "gm_trace.h"

namespace gm {

enum ResolveKind { kResolved = 0, kMispredict = 1, kRefetch = 2 };
enum SerCommand { kCommandNone = 0, kCommandFenceI = 1, kCommandSfence = 2 };
// redirect kinds on the internal observation point gm_iag_rdr_kind
enum RedirectKind { kRdrSerial = 0, kRdrMispredict = 1, kRdrRefetch = 2, kRdrMisfetch = 3 };

constexpr unsigned kRegCtrl = 0x000;
constexpr unsigned kRegContext = 0x004;
constexpr unsigned kRegFlush = 0x008;
constexpr unsigned kRegActiveCtrl = 0x00c;
constexpr unsigned kRegActiveMode = 0x010;
constexpr unsigned kRegStatus = 0x014;
constexpr unsigned kRegReconfigs = 0x01c;
constexpr unsigned kRegReconfCycles = 0x020;
constexpr unsigned kRegParams = 0x028;
constexpr unsigned kRegId = 0x02c;
constexpr uint32_t kIdValue = 0x474d4946;
constexpr uint32_t kCtrlReset = GM_IFU_CTRL_RESET;
constexpr uint32_t kFlushRas = 1u << 4;
constexpr uint32_t kFlushHistory = 1u << 8;
constexpr uint32_t kCtrlRasEnable = 1u << 4;
constexpr uint32_t kCtrlPolicy = 1u << 8;
constexpr uint32_t kCtrlCacheEnable = 1u << 6;
constexpr uint32_t kCtrlBtbEnable = 1u << 2;
constexpr uint32_t kCtrlIjpEnable = 1u << 3;
constexpr uint32_t kCtrlPartition = 1u << 9;
constexpr uint32_t kFlushBtb = 1u << 2;
constexpr uint32_t kFlushIjp = 1u << 3;
constexpr unsigned kLanes = 8;

inline unsigned log2_of(unsigned value) {
  unsigned bits = 0;
  while ((1u << bits) < value) bits++;
  return bits;
}

struct Options {
  std::string name = "top";
  std::string elf;
  std::string trace;
  uint64_t seed = 1;
  unsigned ftq_entries = 32;
  unsigned ras_entries = 32;
  unsigned btb_entries = 4096;
  unsigned cache_ways = 4;
  uint64_t max_cycles = 2000000;
  uint64_t watchdog = 4000;
  unsigned stall = 0;
  unsigned resolve_delay = 6;
  unsigned commit_delay = 4;
  unsigned refetch = 0;
  bool refetch_straddle = false;
  unsigned apb_changes = 0;
  bool policy_changes = false;
  bool stack_clears = false;
  bool partition = false;
  unsigned axi_errors = 0;
  unsigned walk_faults = 0;
  unsigned l2_min = 4;
  unsigned l2_max = 30;
  unsigned walk_min = 3;
  unsigned walk_max = 25;
  unsigned age_test = 0;
  std::vector<uint64_t> resets;
  std::string measure;
  double target = 0;
  uint64_t warmup = 0;
  unsigned warm_rounds = 0;
  std::map<std::string, uint64_t> bounds;
  unsigned commit_hold = 0;
  bool fresh_owner = false;
  bool owners = false;
  unsigned refetch_mispredicted = 0;
  unsigned refetch_fault = 0;
  bool prefetch_off = false;
  bool partial = false;
  bool keep_going = false;
  bool skip_history = false;
  bool zero_init = false;
  bool assertions_off = false;
  std::string coverage_file = "coverage.dat";
  bool verbose = false;
  std::vector<std::string> inject;
  unsigned inject_rate = 40;
  unsigned streaming = 0;
  bool younger_resolve = false;
  bool redirect_pair = false;
  bool full_ftq = false;
  bool full_ftq_head = false;
  bool entry_check = false;
  bool no_warm_misfetch = false;
  unsigned misfetch_race = 0;
  unsigned min_injections = 0;
  unsigned min_filled_returns = 0;
  unsigned min_empty_returns = 0;
  bool loop_check = false;
  int loop_exits = -1;
  bool lp_off = false;
  // CTRL is written with its reset value at the start, so a run lines up with an --lp-off run
  bool ctrl_rewrite = false;
  bool lp_changes = false;
  bool lp_partition = false;
  bool loop_no_reads = false;
  bool lp_no_bypass = false;
  unsigned loop_train_delay = 1;
  bool lp_flush_phase = false;
  unsigned flush_runs = 0;
  std::vector<std::string> loop_need;
  std::string window_check;
  unsigned order_test = 0;
  bool successor_gap = false;
  unsigned held_misfetch = 0;
  unsigned l2_lines = 16384;
  int l2_miss_min = -1;
  int l2_miss_max = -1;
  bool l2_interleave = false;
  bool l2_first_beats = false;
  unsigned beat_rate = 800;
  unsigned hint_ready = 900;
  std::vector<std::pair<uint64_t, uint64_t>> hint_holds;
  bool tpf_off = false;
  bool tpf_compare = false;
  bool tpf_check = false;
  bool tpf_no_drops = false;
  bool tpf_drop_count = false;
  std::string tpf_case;
  std::vector<std::string> tpf_need;
  unsigned misfetch_then_older = 0;
  unsigned min_hold_first = 0;
  unsigned x_redirect = 0;
  unsigned return_x = 0;
  unsigned trap_owner_flush = 0;
  unsigned trap_owner_disable = 0;
  unsigned misfetch_moved = 0;
  unsigned held_loop_hits = 0;
  unsigned return_mispredict_x = 0;
  unsigned min_both_ways = 0;
  unsigned lp_status = 0;
  unsigned lp_status_timed = 0;
  // every committed-path conditional branch with its loop lookup, one line each
  std::string loop_dump;
  // cleared, a misfetch corrects only the block's hit slots, as before misfetch lookups were specified
  bool loop_misfetch_lookup = true;
  std::vector<std::string> lp_gain;
  // program serializing commits held for MIN to MAX cycles from their arrival at the back end
  unsigned ser_hold_min = 0;
  unsigned ser_hold_max = 0;
  unsigned min_held_misfetches = 0;
  // FLUSH bits written so that the serializing commits from the Nth on apply them
  uint32_t run_flush = 0;
  unsigned run_flush_from = 1;
  // serializing inputs high in the last cycle of reset, or in every reset cycle
  std::string reset_ser;
  // CONTEXT written after reset and after every serializing commit, alternating between 0 and this value
  unsigned ser_context = 0;
  // LOOP_OVERRIDES and LOOP_WRONG against the model's overrides and the program's directions
  bool loop_wrong_check = false;
  // addresses the block cannot fetch
  bool refetch_traps = false;
  bool chain_check = false;
  unsigned younger_full = 0;
  bool top_code = false;
  // the block is committed in the cycle its own mispredict is presented, at least this many times
  unsigned commit_meet = 0;
};

struct Record {
  size_t step = 0;
  uint64_t pc = 0;
  unsigned ftq_idx = 0;
  unsigned offset = 0;
  bool slot_valid = false;
  unsigned slot = 0;
  bool straddle = false;
  uint64_t block = 0;
};

struct BackBlock {
  uint64_t id = 0;
  unsigned ftq_idx = 0;
  unsigned count = 0;
  bool complete = false;
  bool released = false;
  uint64_t due = 0;
  unsigned unresolved = 0;
};

struct Resolve {
  uint64_t due = 0;
  uint64_t block = 0;
  size_t step = 0;
  unsigned ftq_idx = 0;
  unsigned offset = 0;
  unsigned slot = 0;
  unsigned kind = kResolved;
  bool taken = false;
  uint64_t target = 0;
  bool pred_taken = false;
  std::string label;
  bool pair = false;
};

struct Serialize {
  bool active = false;
  bool presented = false;
  uint64_t block = 0;
  unsigned ftq_idx = 0;
  unsigned offset = 0;
  uint64_t pc = 0;
  uint64_t restart = 0;
  Mode mode;
  unsigned command = kCommandNone;
  bool addr_valid = false;
  bool asid_valid = false;
  uint64_t addr = 0;
  unsigned asid = 0;
  size_t resume_step = 0;
  uint64_t due = 0;
  bool synthetic = false;
  bool injected = false;
};

struct Request {
  bool active = false;
  unsigned kind = kMispredict;
  bool serialize = false;
  unsigned ftq_idx = 0;
  unsigned offset = 0;
  uint64_t pc = 0;
  bool taken = false;
  uint64_t target = 0;
  uint64_t presented = 0;
  size_t step = 0;
  std::string label;
  Serialize ser;
  bool injected = false;
  unsigned streak = 0;
};

// a directed refetch of a marked instruction once its page has left the ITLB
struct FaultTarget {
  enum State { idle, held, refetched, done };
  State state = idle;
  uint64_t physical = 0;
  uint64_t pc = 0;
  size_t step = 0;
  uint64_t block = 0;
  bool straddle = false;
  uint64_t armed_cycle = 0;
  unsigned blocks_after = 0;
  unsigned retries = 0;
};

struct RecentCommit {
  uint64_t target = 0;
  bool indirect = false;
  uint32_t owner = 0;
  uint64_t cycle = 0;
};

struct RestartKind {
  unsigned count = 0;
  unsigned met = 0;
  unsigned warm = 0;
  unsigned warm_met = 0;
  // windows whose five blocks start where committed blocks started, and those of them that kept the restart's own
  // timing, with the bubbles charged to the restart in them
  unsigned timed = 0;
  unsigned timed_met = 0;
  uint64_t restart_bubbles = 0;
  uint64_t delay = 0;
  uint64_t worst_delay = 0;
  uint64_t bubbles = 0;
  uint64_t worst_bubbles = 0;
  uint64_t causes[kCauses] = {};
};

// the five blocks after one back-end redirect; warm when each starts where a committed block started
struct RestartSample {
  std::string label;
  RestartWindow window;
  size_t step = 0;
  bool misfetch = false;
  bool warm = false;
  // a hold in the first cycle after the redirect, and whether the blocks left the architectural path
  bool hold_first = false;
  std::vector<uint64_t> pcs;
  bool eligible() const { return warm && !window.excused(); }
};

struct Observation {
  bool advance = false;
  bool redirect = false;
  uint64_t kind = 0;
  unsigned ftq_idx = 0;
  unsigned fetch_idx = 0;
  unsigned fetch_offset = 0;
  bool fire = false;
  unsigned fire_idx = 0;
  unsigned fire_offset = 0;
  uint64_t fire_epoch = 0;
  uint64_t fire_pc = 0;
  uint64_t history = 0;
  uint64_t count = 0;
  uint64_t pointer = 0;
  uint64_t top = 0;
  bool fetch_valid = false;
  bool fetch_ready = false;
  bool table_stall = false;
  bool room = false;
  bool block_valid = false;
  bool entry_wait = false;
  bool entry_free = false;
  // which tables stall final selection (conditional predictor, BTB, indirect predictor, decode tables) and the
  // training work in flight
  unsigned stall_tables = 0;
  unsigned training_used = 0;
  bool cbp_training = false;
  bool btb_training = false;
};

// table stalls in the five cycles after a back-end redirect, by table and by the training work seen with them
struct EarlyStalls {
  static constexpr unsigned kTables = 4;
  uint64_t cycles = 0;
  uint64_t by_table[kTables] = {};
  uint64_t by_offset[6] = {};
  uint64_t queue_half = 0;
  uint64_t cbp_record = 0;
  uint64_t btb_record = 0;
  uint64_t no_training = 0;
  std::string first;
};

struct Fire {
  uint64_t cycle = 0;
  unsigned idx = 0;
  uint64_t pc = 0;
  uint64_t epoch = 0;
};

// the first five blocks after an injected redirect, checked against the architectural blocks
struct DirectedSample {
  std::string kind;
  uint64_t presented = 0;
  bool qualified = false;
  unsigned first_idx = 0;
  std::vector<uint64_t> first_pcs;
  std::vector<uint64_t> expected;
  uint64_t old_epoch = 0;
  std::vector<Fire> fires;
  bool warm = false;
};

// a redirect that must meet a misfetch or follow one with decode held
struct OrderCase {
  enum Phase { idle, first, misfetch, second, settle };
  Phase phase = idle;
  uint64_t since = 0;
  uint64_t old_epoch = 0;
  unsigned ftq_idx = 0;
  size_t step = 0;
  uint64_t block = 0;
  uint64_t fire_cycle = 0;
  uint64_t due = 0;
  unsigned lead = 0;
  bool seen_misfetch = false;
};

struct ObservedState {
  uint64_t history = 0;
  uint64_t count = 0;
  uint64_t pointer = 0;
  uint64_t top = 0;
};

// the state is sampled in the two cycles after the redirect, because the specification does not fix the cycle in
// which the repair becomes visible
struct HistoryCheck {
  unsigned ftq_idx = 0;
  uint64_t min_sequence = 0;
  ObservedState samples[2];
  unsigned sampled = 0;
  uint64_t cycle = 0;
  std::string kind;
};

struct ApbAccess {
  enum Expect { fixed, active_ctrl, active_mode, flush_pending, reconf_cycles, change_pending };
  Expect expect_kind = fixed;
  bool expect_error = false;
  bool write = false;
  unsigned address = 0;
  uint32_t data = 0;
  uint32_t expect = 0;
  uint32_t expect_mask = 0;
  std::string what;
  bool capture_reconfigs = false;
  // an expectation taken when the read completes
  std::function<uint32_t()> expect_now;
  // a check of the read data that the fixed expectation cannot express
  std::function<std::string(uint32_t)> check;
};

class Testbench {
  friend class LoopCheck;
  friend class TpfCheck;
  friend class StatusCheck;
  friend class GainRun;
  friend class HoldRows;
  friend class FullAddressCheck;

 public:
  explicit Testbench(const Options &options);
  ~Testbench();
  int run();

 private:
  void fail(const std::string &reason) {
    if (errors_.size() < 20) errors_.push_back("cycle " + std::to_string(cycle_) + ": " + reason);
  }
  bool probes_ready();
  void hard_reset(unsigned cycles);
  void restart_program();
  void charge_drops();

  void drive();
  void sample_and_clock();
  void after_edge();

  void drive_resolve();
  void present_dropped_serialize(unsigned ftq_idx, unsigned offset, const char *what);
  void drive_commit();
  void commit_front(unsigned lane);
  bool meet_lane(const Resolve &resolve, unsigned &lane) const;
  std::string meet_report(bool &target_met);
  void drive_serialize();
  void drive_apb();
  void schedule_changes();

  void accept_lane(const Lane &lane);
  void on_path(const Lane &lane);
  void schedule_resolve(const Record &record, unsigned kind, bool taken, uint64_t target, const std::string &label,
                        bool pred_taken);
  void start_serialize(const Record &record, Serialize ser);
  void new_record(Record &record);
  void refetch_now();
  bool refetch_record(size_t index, const std::string &label);
  void directed_refetch();
  bool directed_fault(const Lane &lane, const Step &step);
  uint32_t owner() const { return (mode_.priv << 4) | context_active_; }
  void check_owner_prediction(const Lane &lane);
  void train_owner(const Record &record);
  void apply_owner_config(uint32_t ctrl_before, uint32_t flushes);
  Observation observe();
  void observe_redirect(const Observation &seen);
  void observe_fetch(const Observation &seen);
  void observe_restart(const Observation &seen);
  std::string restart_report(bool &target_met);
  std::string span_report(bool &target_met);
  void check_history();
  std::string compare_state(const HistoryCheck &check, const ObservedState &state, const Expected &expected);
  bool history_observable() const {
    return !options_.skip_history && history_.found() && history_count_.found() && ras_pointer_.found() && ras_top_.found();
  }
  void check_memory(const Lane &lane);
  void remember_store(const Step &step, const Store &store);
  bool seen_in_memory(uint64_t physical, uint16_t half) const;
  void report();
  void note(const char *format, ...) __attribute__((format(printf, 2, 3)));

  // directed restart stimulus
  bool directed() const;
  bool directed_probes();
  void directed_setup();
  void track_advance(const Observation &seen);
  void directed_drive_early();
  void directed_drive_late();
  void inject();
  bool inject_at(const std::string &kind, size_t first_step_limit, uint64_t only_block);
  void inject_mispredict(size_t index, bool taken);
  void inject_serialize(size_t index);
  void refetch_at(size_t index, const std::string &label);
  void squash_after(size_t index, bool keep_point);
  bool resolve_pending(size_t step) const;
  void full_ftq_step();
  bool inject_at_head();
  void present_younger();
  void on_presented();
  void directed_redirect(const Observation &seen, bool mine);
  void directed_fetch(const Observation &seen);
  void close_samples(const std::string &why, bool internal);
  void evaluate(DirectedSample &sample);
  void directed_report(std::string &text, bool &target_met);

  // warm redirects, restart windows, reconfiguration and redirect order
  void remember_block_start(uint64_t block);
  bool warm_start(uint64_t pc) const;
  uint64_t corrected_start() const;
  void observe_reconfig(const Observation &seen);
  void observe_reconfig_lane(const Lane &lane);
  std::string window_report(bool &target_met);
  std::string reconfig_report(bool &target_met);
  std::string successor_report(bool &target_met);

  // directed cases of the restart without a structural bubble
  bool finding_rows() const {
    return options_.misfetch_then_older || options_.min_hold_first || options_.x_redirect || options_.return_x ||
           options_.trap_owner_flush || options_.min_both_ways || options_.return_mispredict_x ||
           options_.trap_owner_disable;
  }
  // program traps that change the owner under partitioning, with a BTB flush or a BTB disable at each
  bool trap_owner_rows() const { return options_.trap_owner_flush || options_.trap_owner_disable; }
  void finding_drive();
  void finding_redirect(const Observation &seen, bool mine);
  void finding_serialize(uint32_t owner_before, uint32_t owner_after, uint32_t flushes, uint32_t ctrl_before);
  std::string finding_report(bool &target_met);
  std::map<std::string, RestartKind> restart_kinds(bool injected) const;
  void print_restart_kinds(bool injected);
  void order_drive();
  void order_present_younger();
  void order_fetch(const Fire &fire);
  void order_redirect(const Observation &seen, bool mine);
  std::string order_report(bool &target_met);

  Options options_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vgm_ifu> dut_;
  Random random_;
  Image image_;
  Image original_;
  std::map<uint64_t, std::vector<uint16_t>> written_;
  std::vector<Step> steps_;
  std::unique_ptr<L2Model> l2_;
  std::unique_ptr<WalkerModel> walker_;
  std::unique_ptr<FetchModel> model_;
  unsigned idx_width_ = 5;

  Probe rdr_valid_, rdr_kind_, rdr_ftq_idx_, rdr_fetch_idx_, rdr_fetch_offset_;
  Probe fire_, fetch_idx_, fetch_epoch_probe_, fetch_offset_, fetch_pc_;
  Probe history_, history_count_, ras_pointer_, ras_top_;
  Probe alloc_idx_, training_queue_, training_drop_, cbp_training_valid_, cbp_training_ready_;
  Probe fetch_valid_, fetch_ready_, cbp_stall_, btb_stall_, ijp_stall_, dip_stall_, room_;
  Probe block_valid_, entry_wait_, entry_free_, way_matches_, predicted_way_;
  Observation previous_;
  EarlyStalls early_stalls_;
  Probe queue_drops_, queue_head_, queue_reads_;
  Probe cbp_record_valid_, cbp_need_, cbp_ready_, cbp_bim_need_, cbp_bim_ready_;
  Probe cbp_trained_slots_, cbp_outcomes_, cbp_directions_;
  Probe iag_advance_, iag_no_entry_, iag_dinfo_, iag_dinfo_valid_, iag_directions_, iag_taken_;
  Probe btb_accept_, btb_do_own_, btb_target_check_, btb_found_, btb_merge_, btb_in_predecessor_, btb_busy_;
  Probe btb_hit_;

  uint64_t cycle_ = 0;
  std::vector<std::string> errors_;
  bool in_reset_ = true;
  uint64_t reset_release_ = 0;
  size_t next_reset_ = 0;

  // architectural state of the back end
  size_t arch_ = 0;
  Mode mode_;
  Mode previous_mode_;
  uint64_t mode_changed_ = 0;
  bool stack_unspecified_ = false;
  uint64_t cache_enable_changed_ = 0;
  std::deque<Record> records_;
  std::deque<BackBlock> blocks_;
  std::vector<Resolve> resolves_;
  uint64_t next_block_id_ = 1;
  unsigned last_entry_ = 0;
  size_t next_commit_step_ = 0;
  uint64_t committed_ = 0;
  uint64_t committed_instructions_ = 0;
  uint64_t committed_conditionals_ = 0;
  uint64_t conditional_mispredicts_ = 0;
  uint64_t conditional_wrong_target_ = 0;
  std::map<std::string, uint64_t> late_mispredicts_;
  std::set<size_t> mispredicted_steps_;
  uint64_t occupancy_sum_ = 0;
  uint64_t occupancy_samples_ = 0;
  uint64_t queue_sum_ = 0;
  uint64_t training_drops_ = 0;
  // drops charged to each queue consumer holding the oldest record, and within the conditional
  // predictor to each table (bimodal last) whose engine held its record
  uint64_t consumer_drops_[5] = {};
  uint64_t cbp_table_drops_[5] = {};
  // trained slots whose direction from the conditional predictor was wrong, in the records it
  // took, whatever direction the front end followed
  uint64_t cbp_wrong_slots_ = 0;
  uint64_t cbp_trainings_ = 0;
  // BTB training: records taken, own-entry operations with their cause, predecessor operations
  // and cycles with a record held
  uint64_t btb_records_ = 0;
  uint64_t btb_own_ops_ = 0;
  uint64_t btb_target_checks_ = 0;
  uint64_t btb_misses_ = 0;
  uint64_t btb_predecessor_ops_ = 0;
  uint64_t btb_busy_cycles_ = 0;
  // blocks issued by the address generator without an entry or decode information, and conditional
  // slots whose taken direction was not followed
  uint64_t iag_blocks_ = 0;
  uint64_t iag_no_entry_blocks_ = 0;
  uint64_t iag_no_dinfo_blocks_ = 0;
  uint64_t iag_ignored_taken_ = 0;
  uint64_t last_progress_ = 0;
  bool discarding_ = false;
  bool trace_done_ = false;
  Serialize ser_;
  Request request_;
  uint64_t wrong_path_ = 0;
  uint64_t on_path_ = 0;

  // configuration seen by software
  uint32_t ctrl_pending_ = kCtrlReset;
  uint32_t ctrl_active_ = kCtrlReset;
  uint32_t context_pending_ = 0;
  uint32_t context_active_ = 0;
  uint32_t flush_pending_ = 0;
  bool want_synthetic_ser_ = false;
  std::deque<ApbAccess> apb_queue_;
  bool apb_busy_ = false;
  bool apb_access_phase_ = false;
  ApbAccess apb_current_;
  uint64_t reconfigs_ = 0;
  unsigned fresh_context_ = 0;
  bool fresh_block_check_ = false;
  bool fresh_block_started_ = false;
  unsigned fresh_block_idx_ = 0;

  // fetch observation
  bool fetch_epoch_known_ = false;
  uint64_t fetch_epoch_ = 0;
  unsigned last_fetch_idx_ = 0;
  bool expect_restart_fetch_ = false;
  unsigned restart_fetch_idx_ = 0;
  unsigned restart_fetch_offset_ = 0;
  bool first_fetch_ = true;
  uint64_t fires_ = 0;
  uint64_t measure_start_cycle_ = 0;
  uint64_t measure_start_fires_ = 0;
  uint64_t measure_end_cycle_ = 0;
  uint64_t measure_end_fires_ = 0;
  std::vector<RestartSample> restarts_;
  bool reconfig_open_ = false;
  uint64_t reconfig_presented_ = 0;
  uint64_t reconfig_restart_ = 0;
  uint64_t reconfig_max_ = 0;
  uint64_t reconfig_count_ = 0;
  uint64_t last_reconfig_ = 0;
  uint64_t redirects_seen_ = 0;
  uint64_t misfetches_seen_ = 0;
  std::vector<HistoryCheck> history_checks_;
  bool history_sample_next_ = false;
  HistoryCheck history_pending_;
  uint64_t history_checked_ = 0;
  uint64_t history_dropped_ = 0;
  uint64_t stack_tops_unknown_ = 0;
  std::map<uint64_t, std::string> rdr_kinds_;

  // directed restart stimulus
  Probe advance_;
  unsigned streak_ = 0;
  unsigned low_streak_ = 0;
  uint64_t last_lane_cycle_ = 0;
  Lane last_lane_;
  bool hold_commits_ = false;
  // blocks that may still commit, or no limit when negative
  int commit_limit_ = -1;
  bool hold_resolves_ = false;
  Request queued_;
  std::vector<ArchBlock> arch_blocks_;
  std::vector<size_t> arch_block_of_;
  std::set<uint64_t> executed_;
  std::map<uint64_t, unsigned> committed_pcs_;
  std::deque<Fire> recent_fires_;
  std::vector<DirectedSample> samples_;
  uint64_t injected_ = 0;
  uint64_t presented_injections_ = 0;
  std::map<std::string, uint64_t> injected_kinds_;
  uint64_t younger_due_ = 0;
  unsigned younger_idx_ = 0;
  unsigned younger_offset_ = 0;
  unsigned younger_slot_ = 0;
  uint64_t younger_presented_ = 0;
  uint64_t younger_serializing_ = 0;
  // mispredicts presented with the commit of their block, on lane 1, at entry 0 and at the last entry
  uint64_t meetings_ = 0;
  uint64_t meet_lane1_ = 0;
  uint64_t meet_first_ = 0;
  uint64_t meet_last_ = 0;
  uint64_t meet_deferred_ = 0;
  uint64_t pair_due_ = 0;
  size_t pair_step_ = 0;
  uint64_t pairs_ = 0;
  unsigned full_phase_ = 0;
  uint64_t full_since_ = 0;
  uint64_t full_next_ = 0;
  size_t full_step_ = 0;
  uint64_t full_done_ = 0;
  uint64_t full_aborted_ = 0;
  std::set<unsigned> misfetch_latency_;
  std::set<uint64_t> misfetch_pcs_;
  std::vector<std::pair<uint64_t, uint64_t>> race_candidates_;
  uint64_t warm_misfetches_ = 0;
  uint64_t warm_misfetch_corrected_ = 0;
  uint64_t warm_misfetch_following_ = 0;
  bool mark_epoch_ = false;
  std::deque<uint64_t> backend_epochs_;
  std::string first_warm_misfetch_;
  uint64_t held_restarts_ = 0;
  uint64_t held_watch_ = 0;
  std::map<std::string, std::pair<unsigned, unsigned>> directed_met_;
  uint64_t directed_delay_ = 0;
  uint64_t directed_bubbles_ = 0;
  uint64_t directed_evaluated_ = 0;
  std::set<uint64_t> committed_starts_;
  std::set<size_t> restart_steps_;
  std::string first_warm_miss_;


  // reconfiguration: the restart block presented at F0 and accepted
  uint64_t reconfig_epoch_ = 0;
  uint64_t reconfig_shown_ = 0;
  unsigned reconfig_kind_ = 0;
  uint64_t reconfig_shown_max_[4] = {};
  uint64_t reconfig_accept_max_[4] = {};
  uint64_t reconfig_kind_count_[4] = {};
  uint64_t reconfig_deliver_max_[4] = {};
  bool reconfig_lane_open_ = false;
  uint64_t fetch_pc_last_ = 0;

  // order of redirects
  OrderCase order_;
  std::set<uint64_t> order_used_;
  uint64_t order_done_ = 0;
  uint64_t order_missed_ = 0;
  uint64_t order_same_cycle_ = 0;
  uint64_t order_dropped_ = 0;
  bool order_hold_decode_ = false;
  uint64_t held_misfetches_ = 0;
  std::map<unsigned, uint64_t> held_distance_;
  uint64_t misfetches_counted_ = 0;
  std::map<int64_t, uint64_t> order_meets_;
  std::map<uint64_t, uint64_t> order_no_misfetch_;
  // directed refetches
  bool refetch_mispredicted_pending_ = false;
  size_t refetch_mispredicted_step_ = 0;
  uint64_t refetches_after_mispredict_ = 0;
  std::vector<FaultTarget> fault_targets_;
  uint64_t hold_block_ = 0;

  // owners and table enables
  static constexpr unsigned kOwners = 4;
  unsigned owner_priv_ = 3;
  uint64_t config_changed_ = 0;
  std::map<uint32_t, std::set<uint64_t>> btb_targets_;
  std::map<uint32_t, std::set<uint64_t>> ijp_targets_;
  std::deque<RecentCommit> recent_commits_;
  std::set<unsigned> misfetched_;
  std::set<uint32_t> owners_seen_;
  std::set<unsigned> owners_picked_ = {0};
  uint64_t owner_switches_ = 0;
  uint64_t owner_checked_ = 0;
  uint64_t btb_off_transfers_ = 0;
  uint64_t btb_off_taken_ = 0;
  uint64_t ijp_off_indirect_ = 0;
  uint64_t ijp_off_taken_ = 0;
  uint64_t btb_off_cycles_ = 0;
  uint64_t btb_on_hits_ = 0;
  uint64_t ras_off_returns_ = 0;
  uint64_t ras_off_taken_ = 0;
  uint64_t table_flushes_ = 0;
  uint64_t enable_changes_ = 0;

  // prefetch measurement
  uint64_t first_fire_cycle_ = 0;
  uint64_t last_fire_cycle_ = 0;
  uint64_t measured_fires_ = 0;
  bool prefetch_checked_ = false;

  // directed cases of the restart without a structural bubble
  struct OlderAfterMisfetch {
    bool armed = false;
    unsigned ftq_idx = 0;
    uint64_t since = 0;
    uint64_t old_epoch = 0;
  } older_after_misfetch_;
  uint64_t older_after_misfetch_done_ = 0;
  uint64_t older_after_misfetch_seen_ = 0;
  // of those, misfetches whose wrong path had moved a synced loop count that row m must not take
  uint64_t older_after_misfetch_moved_ = 0;
  uint64_t hold_first_windows_ = 0;
  struct XWatch {
    bool armed = false;
    size_t first_step = 0;
    uint64_t since = 0;
    size_t injected_step = SIZE_MAX;
  } x_watch_;
  uint64_t x_injections_ = 0;
  struct ReturnX {
    bool armed = false;
    unsigned ftq_idx = 0;
    uint64_t since = 0;
    uint64_t target = 0;
    bool warm = false;
    // X is the resolved target of a mispredicted return
    bool mispredicted = false;
  } return_x_;
  uint64_t return_mispredict_cases_ = 0;
  uint64_t return_mispredict_warm_ = 0;
  uint64_t return_mispredict_misfetches_ = 0;
  std::string first_return_mispredict_misfetch_;
  uint64_t trap_owner_disables_ = 0;
  uint64_t return_x_cases_ = 0;
  uint64_t return_x_warm_ = 0;
  uint64_t return_x_misfetches_ = 0;
  std::string first_return_x_misfetch_;
  std::map<uint64_t, unsigned> committed_block_starts_;
  uint64_t trap_owner_flushes_ = 0;
  uint64_t trap_commits_ = 0;
  bool strict_owner_check_ = false;
  uint64_t strict_owner_lanes_ = 0;
  uint64_t both_way_blocks_ = 0;
  // FTQ entries last selected with both BTB ways matching, by cycle, and their misfetches after the warm-up
  std::map<unsigned, uint64_t> both_way_selected_;
  Probe selection_entry_;
  uint64_t both_way_misfetches_ = 0;
  std::string first_both_way_misfetch_;

  std::unique_ptr<LoopCheck> loop_;
  std::unique_ptr<HintPort> hint_port_;
  std::unique_ptr<TpfCheck> tpf_;
  std::unique_ptr<StatusCheck> status_;
  std::unique_ptr<GainRun> gain_;
  std::unique_ptr<HoldRows> holds_;
  std::unique_ptr<FullAddressCheck> full_;
};

bool parse(int argc, char **argv, Options &options);

}  // namespace gm
