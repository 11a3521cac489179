#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "Vgm_ifu.h"
#include "gm_image.h"
#include "gm_refmodel.h"
#include "gm_rv.h"
#include "gm_tb_memory.h"
#include "gm_tb_signals.h"
#include "gm_trace.h"
#include "verilated.h"
#include "verilated_vpi.h"

using namespace gm;

namespace {

enum ResolveKind { kResolved = 0, kMispredict = 1, kRefetch = 2 };
enum SerCommand { kCommandNone = 0, kCommandFenceI = 1, kCommandSfence = 2 };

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
constexpr uint32_t kCtrlReset = 0x7f;
constexpr uint32_t kFlushRas = 1u << 4;
constexpr uint32_t kFlushHistory = 1u << 8;
constexpr uint32_t kCtrlRasEnable = 1u << 4;
constexpr uint32_t kCtrlPolicy = 1u << 8;
constexpr unsigned kLanes = 8;

unsigned log2_of(unsigned value) {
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
  unsigned commit_hold = 0;
  bool fresh_owner = false;
  bool strict_reset = false;
  bool partial = false;
  bool keep_going = false;
  bool skip_history = false;
  std::string coverage_file = "coverage.dat";
  bool verbose = false;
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
  size_t first_step = 0;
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
  std::string label;
  bool bogus = false;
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
  bool expect_drop = false;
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
  std::string label;
  Serialize ser;
};

struct RestartSample {
  std::string label;
  uint64_t presented = 0;
  std::vector<uint64_t> fires;
};

struct Observation {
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
  enum Expect { fixed, active_ctrl, active_mode, flush_pending, reconf_cycles };
  Expect expect_kind = fixed;
  bool expect_error = false;
  bool write = false;
  unsigned address = 0;
  uint32_t data = 0;
  uint32_t expect = 0;
  uint32_t expect_mask = 0;
  std::string what;
  bool capture_reconfigs = false;
};

class Testbench {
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

  void drive();
  void sample_and_clock();
  void after_edge();

  void drive_resolve();
  void drive_commit();
  void drive_serialize();
  void drive_apb();
  void schedule_changes();

  void accept_lane(const Lane &lane);
  void on_path(const Lane &lane);
  void schedule_resolve(const Record &record, unsigned kind, bool taken, uint64_t target, const std::string &label);
  void start_serialize(const Record &record, Serialize ser);
  void new_record(Record &record);
  void refetch_now();
  Observation observe();
  void observe_redirect(const Observation &seen);
  void observe_fetch(const Observation &seen);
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
  std::deque<Record> records_;
  std::deque<BackBlock> blocks_;
  std::vector<Resolve> resolves_;
  uint64_t next_block_id_ = 1;
  size_t next_commit_step_ = 0;
  uint64_t committed_ = 0;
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
  uint64_t fresh_checks_ = 0;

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
  std::map<uint64_t, std::string> rdr_kinds_;
};

Testbench::Testbench(const Options &options)
    : options_(options), context_(new VerilatedContext), random_(options.seed) {
  context_->randReset(2);
  context_->randSeed(int(options.seed));
  dut_.reset(new Vgm_ifu(context_.get(), "TOP"));
  idx_width_ = 0;
  while ((1u << idx_width_) < options.ftq_entries) idx_width_++;
}

Testbench::~Testbench() { dut_->final(); }

bool Testbench::probes_ready() {
  const std::string top = "TOP.gm_ifu.";
  rdr_valid_ = Probe(top + "gm_iag_rdr_valid");
  rdr_kind_ = Probe(top + "gm_iag_rdr_kind");
  rdr_ftq_idx_ = Probe(top + "gm_iag_rdr_ftq_idx");
  rdr_fetch_idx_ = Probe(top + "gm_iag_rdr_fetch_idx");
  rdr_fetch_offset_ = Probe(top + "gm_iag_rdr_fetch_offset");
  fire_ = Probe(top + "gm_icache_fetch_fire_f0");
  fetch_idx_ = Probe(top + "gm_ftq_fetch_idx_f0");
  fetch_epoch_probe_ = Probe(top + "gm_ftq_fetch_epoch_f0");
  fetch_offset_ = Probe(top + "gm_ftq_fetch_offset_f0");
  fetch_pc_ = Probe(top + "gm_icache_fetch_pc_f0");
  history_ = Probe(top + "u_ghm.gm_ghm_obs_hist");
  history_count_ = Probe(top + "u_ghm.gm_ghm_obs_count");
  ras_pointer_ = Probe(top + "u_ras.gm_ras_obs_ptr");
  ras_top_ = Probe(top + "u_ras.gm_ras_obs_top");
  bool ready = true;
  for (const Probe *probe : {&rdr_valid_, &rdr_kind_, &rdr_ftq_idx_, &rdr_fetch_idx_, &rdr_fetch_offset_, &fire_,
                             &fetch_idx_, &fetch_epoch_probe_, &fetch_offset_, &fetch_pc_, &history_, &history_count_,
                             &ras_pointer_, &ras_top_}) {
    if (!probe->found()) {
      fail("observation point " + probe->path() + " is missing");
      ready = false;
    }
  }
  return ready;
}

void Testbench::restart_program() {
  std::string error;
  image_ = Image();
  if (!image_.load_elf(options_.elf, error)) fail(error);
  arch_ = 0;
  mode_ = Mode();
  records_.clear();
  blocks_.clear();
  resolves_.clear();
  next_commit_step_ = 0;
  discarding_ = false;
  trace_done_ = false;
  ser_ = Serialize();
  request_ = Request();
  ctrl_pending_ = ctrl_active_ = kCtrlReset;
  context_pending_ = context_active_ = 0;
  flush_pending_ = 0;
  want_synthetic_ser_ = false;
  apb_queue_.clear();
  apb_busy_ = false;
  apb_access_phase_ = false;
  l2_->reset();
  walker_->reset();
  model_->reset(steps_.front().pc);
  model_->configure(false, true);
  written_.clear();
  fetch_epoch_known_ = false;
  expect_restart_fetch_ = false;
  first_fetch_ = true;
  reconfig_open_ = false;
  history_checks_.clear();
  history_sample_next_ = false;
  reconfigs_ = 0;
}

void Testbench::hard_reset(unsigned cycles) {
  in_reset_ = true;
  dut_->rst_n = 0;
  dut_->gm_ifu_psel = 0;
  dut_->gm_ifu_penable = 0;
  dut_->gm_ifu_res_valid = 0;
  dut_->gm_ifu_cmt_valid = 0;
  dut_->gm_ifu_ser_valid = 0;
  dut_->gm_ifu_r_valid = 0;
  dut_->gm_ifu_ptw_resp_valid = 0;
  dut_->gm_ifu_dec_ready = 1;
  dut_->gm_ifu_reset_pc = steps_.front().pc;
  for (unsigned i = 0; i < cycles; i++) {
    dut_->clk = 0;
    dut_->eval();
    std::string active;
    if (dut_->gm_ifu_dec_valid) active += " decode valid";
    if (dut_->gm_ifu_ar_valid) active += " ARVALID";
    if (dut_->gm_ifu_ptw_req_valid) active += " walk request";
    if (dut_->gm_ifu_pready) active += " PREADY";
    if (dut_->gm_ifu_r_ready) active += " RREADY";
    // the first cycle after power-on is exempt unless asked, because nothing has been clocked yet
    bool exempt = cycle_ == 0 && !options_.strict_reset;
    if (!active.empty() && !exempt) fail("port active during reset:" + active);
    dut_->clk = 1;
    dut_->eval();
    cycle_++;
  }
  dut_->rst_n = 1;
  restart_program();
  reset_release_ = cycle_ + 2;
  last_progress_ = cycle_;

  // the first access after reset reads the ID register
  ApbAccess read;
  read.address = kRegId;
  read.expect = kIdValue;
  read.expect_mask = ~0u;
  read.what = "ID in the first cycle after reset";
  apb_queue_.push_back(read);
  ApbAccess params;
  params.address = kRegParams;
  params.expect = log2_of(options_.btb_entries) | (log2_of(options_.ftq_entries) << 8) |
                  (log2_of(options_.ras_entries) << 16) | (options_.cache_ways << 24);
  params.expect_mask = 0x0f0f0f0f;
  params.what = "PARAMS";
  apb_queue_.push_back(params);
  ApbAccess unlisted;
  unlisted.address = 0x030;
  unlisted.expect = 0;
  unlisted.expect_mask = ~0u;
  unlisted.expect_error = true;
  unlisted.what = "unlisted offset 0x030";
  apb_queue_.push_back(unlisted);
  ApbAccess mode;
  mode.address = kRegActiveMode;
  mode.expect = 3 << 4;
  mode.expect_mask = 0xff;
  mode.what = "ACTIVE_MODE after reset";
  apb_queue_.push_back(mode);
  ApbAccess active;
  active.address = kRegActiveCtrl;
  active.expect = kCtrlReset;
  active.expect_mask = ~0u;
  active.what = "ACTIVE_CTRL after reset";
  apb_queue_.push_back(active);
}

void Testbench::drive() {
  dut_->gm_ifu_reset_pc = steps_.front().pc;
  dut_->gm_ifu_dec_ready = random_.chance(1000 - options_.stall) ? 1 : 0;
  dut_->gm_ifu_ar_ready = l2_->ar_ready();
  dut_->gm_ifu_ptw_req_ready = walker_->req_ready();

  const Beat &beat = l2_->drive(cycle_);
  dut_->gm_ifu_r_valid = beat.valid;
  dut_->gm_ifu_r_id = beat.id;
  dut_->gm_ifu_r_resp = beat.resp;
  dut_->gm_ifu_r_last = beat.last;
  for (unsigned byte = 0; byte < 32; byte++) set_bits(dut_->gm_ifu_r_data, 8 * byte, 8, beat.data[byte]);

  WalkResponse walk = walker_->respond(cycle_);
  dut_->gm_ifu_ptw_resp_valid = walk.valid;
  dut_->gm_ifu_ptw_resp_ppn = walk.ppn;
  dut_->gm_ifu_ptw_resp_level = walk.level;
  dut_->gm_ifu_ptw_resp_perm = walk.perm;
  dut_->gm_ifu_ptw_resp_page_fault = walk.page_fault;
  dut_->gm_ifu_ptw_resp_access_fault = walk.access_fault;

  dut_->gm_ifu_res_valid = 0;
  dut_->gm_ifu_cmt_valid = 0;
  dut_->gm_ifu_ser_valid = 0;
  if (request_.active && cycle_ > request_.presented + 12) {
    fail("redirect presented in cycle " + std::to_string(request_.presented) + " (" + request_.label + ", entry " +
         std::to_string(request_.ftq_idx) + ") was not applied");
    request_ = Request();
  }
  if (cycle_ >= reset_release_) {
    drive_commit();
    drive_serialize();
    drive_resolve();
    schedule_changes();
  }
  drive_apb();
}

void Testbench::schedule_changes() {
  if (trace_done_ || discarding_ || ser_.active || request_.active) return;

  if (options_.refetch && random_.chance(options_.refetch)) {
    refetch_now();
    return;
  }

  if (options_.apb_changes && !want_synthetic_ser_ && apb_queue_.empty() && random_.chance(options_.apb_changes)) {
    uint32_t ctrl = ctrl_pending_;
    unsigned choice = random_.range(0, 3);
    if (choice == 0) ctrl ^= 1u << random_.range(0, 6);
    if (choice == 1 && options_.policy_changes) ctrl ^= kCtrlPolicy;
    if (options_.partition || options_.fresh_owner) ctrl |= 1u << 9;
    if (options_.fresh_owner) {
      if (fresh_context_ >= 15) return;
      choice = 2;
      ctrl = ctrl_pending_ | (1u << 9);
    }
    ApbAccess write;
    write.write = true;
    write.address = kRegCtrl;
    write.data = ctrl;
    apb_queue_.push_back(write);
    ctrl_pending_ = ctrl;
    if (choice == 2) {
      write.address = kRegContext;
      write.data = options_.fresh_owner ? ++fresh_context_ : random_.range(0, 15);
      context_pending_ = write.data;
      apb_queue_.push_back(write);
    }
    if (choice == 3) {
      write.address = kRegFlush;
      write.data = random_.range(1, 0x1ff);
      flush_pending_ |= write.data;
      apb_queue_.push_back(write);
    }
    ApbAccess status;
    status.address = kRegStatus;
    status.expect = 1;
    status.expect_mask = (ctrl_pending_ != ctrl_active_ || context_pending_ != context_active_ || flush_pending_) ? 1 : 0;
    status.what = "STATUS.CHANGE_PENDING after a pending write";
    apb_queue_.push_back(status);
    want_synthetic_ser_ = true;
  }
}

void Testbench::drive_apb() {
  if (cycle_ < reset_release_) return;
  dut_->gm_ifu_pstrb = 0xf;
  dut_->gm_ifu_pprot = 0;
  if (!apb_busy_) {
    if (apb_queue_.empty()) {
      dut_->gm_ifu_psel = 0;
      dut_->gm_ifu_penable = 0;
      return;
    }
    apb_current_ = apb_queue_.front();
    apb_queue_.pop_front();
    apb_busy_ = true;
    apb_access_phase_ = false;
  }
  dut_->gm_ifu_psel = 1;
  dut_->gm_ifu_penable = apb_access_phase_;
  dut_->gm_ifu_pwrite = apb_current_.write;
  dut_->gm_ifu_paddr = apb_current_.address;
  dut_->gm_ifu_pwdata = apb_current_.data;
}

void Testbench::drive_commit() {
  unsigned lane = 0;
  if (options_.verbose && !blocks_.empty() && cycle_ % 500 == 0)
    note("oldest block entry %u: %u instructions, complete %d, released %d, unresolved %u", blocks_.front().ftq_idx,
         blocks_.front().count, blocks_.front().complete, blocks_.front().released, blocks_.front().unresolved);
  while (lane < 2 && !blocks_.empty()) {
    BackBlock &block = blocks_.front();
    if (block.released) break;
    if (!block.complete || block.unresolved || block.due > cycle_) break;
    if (options_.commit_hold && cycle_ % 1500 < options_.commit_hold) break;
    set_bits(dut_->gm_ifu_cmt_ftq_idx, lane * idx_width_, idx_width_, block.ftq_idx);
    set_bits(dut_->gm_ifu_cmt_count, lane * 5, 5, block.count);
    dut_->gm_ifu_cmt_valid |= 1u << lane;

    for (const Record &record : records_) {
      if (record.block != block.id) continue;
      if (record.step != next_commit_step_) {
        while (next_commit_step_ < steps_.size() && steps_[next_commit_step_].trap) next_commit_step_++;
        if (record.step != next_commit_step_)
          fail("committed step " + std::to_string(record.step) + " where the trace continues at step " +
               std::to_string(next_commit_step_));
      }
      next_commit_step_ = record.step + 1;
      committed_++;
    }
    while (!records_.empty() && records_.front().block == block.id) records_.pop_front();
    blocks_.pop_front();
    last_progress_ = cycle_;
    lane++;
  }
}

void Testbench::drive_serialize() {
  if (!ser_.active || ser_.presented || ser_.due > cycle_) return;
  for (const BackBlock &block : blocks_) {
    if (block.id == ser_.block) break;
    return;
  }
  for (const Resolve &resolve : resolves_)
    if (resolve.block == ser_.block) return;

  dut_->gm_ifu_ser_valid = 1;
  dut_->gm_ifu_ser_ftq_idx = ser_.ftq_idx;
  dut_->gm_ifu_ser_offset = ser_.offset;
  dut_->gm_ifu_ser_pc = ser_.restart;
  dut_->gm_ifu_ser_priv = ser_.mode.priv;
  dut_->gm_ifu_ser_satp_mode = ser_.mode.satp_mode();
  dut_->gm_ifu_ser_asid = ser_.mode.asid();
  dut_->gm_ifu_ser_cmd = ser_.command;
  dut_->gm_ifu_ser_sfence_addr_valid = ser_.addr_valid;
  dut_->gm_ifu_ser_sfence_asid_valid = ser_.asid_valid;
  dut_->gm_ifu_ser_sfence_addr = ser_.addr;
  dut_->gm_ifu_ser_sfence_asid = ser_.asid;
  ser_.presented = true;
  note("serializing commit presented for entry %u", ser_.ftq_idx);

  request_ = Request();
  request_.active = true;
  request_.serialize = true;
  request_.ftq_idx = ser_.ftq_idx;
  request_.offset = ser_.offset;
  request_.pc = ser_.pc;
  request_.target = ser_.restart;
  request_.presented = cycle_;
  request_.label = "serialize";
  request_.ser = ser_;

  // age rule, younger redirect in the same cycle: present a bogus mispredict that must be dropped
  if ((options_.age_test & 2) && ser_.offset < 15) {
    dut_->gm_ifu_res_valid = 1;
    set_bits(dut_->gm_ifu_res_ftq_idx, 0, idx_width_, ser_.ftq_idx);
    set_bits(dut_->gm_ifu_res_offset, 0, 4, std::min(15u, ser_.offset + 1));
    set_bits(dut_->gm_ifu_res_slot, 0, 1, 1);
    set_bits(dut_->gm_ifu_res_kind, 0, 2, kMispredict);
    set_bits(dut_->gm_ifu_res_taken, 0, 1, 1);
    set_bits(dut_->gm_ifu_res_target, 0, 64, 0x80000000ull);
  }
}

void Testbench::drive_resolve() {
  if (dut_->gm_ifu_ser_valid) return;
  std::sort(resolves_.begin(), resolves_.end(), [](const Resolve &a, const Resolve &b) { return a.step < b.step; });
  unsigned lane = 0;
  for (size_t i = 0; i < resolves_.size() && lane < 2;) {
    Resolve &resolve = resolves_[i];
    if (resolve.due > cycle_) {
      i++;
      continue;
    }
    if (resolve.kind != kResolved && request_.active) {
      i++;
      continue;
    }
    set_bits(dut_->gm_ifu_res_ftq_idx, lane * idx_width_, idx_width_, resolve.ftq_idx);
    set_bits(dut_->gm_ifu_res_offset, lane * 4, 4, resolve.offset);
    set_bits(dut_->gm_ifu_res_slot, lane, 1, resolve.slot);
    set_bits(dut_->gm_ifu_res_kind, lane * 2, 2, resolve.kind);
    set_bits(dut_->gm_ifu_res_taken, lane, 1, resolve.taken);
    set_bits(dut_->gm_ifu_res_target, lane * 64, 64, resolve.target);
    dut_->gm_ifu_res_valid |= 1u << lane;
    lane++;

    for (BackBlock &block : blocks_)
      if (block.id == resolve.block && block.unresolved) block.unresolved--;

    if (resolve.kind != kResolved) {
      note("%s presented for entry %u offset %u, target %llx", resolve.label.c_str(), resolve.ftq_idx, resolve.offset,
           (unsigned long long)resolve.target);
      request_ = Request();
      request_.active = true;
      request_.kind = resolve.kind;
      request_.ftq_idx = resolve.ftq_idx;
      request_.offset = resolve.offset;
      request_.pc = steps_[resolve.step].pc;
      request_.taken = resolve.taken;
      request_.target = resolve.target;
      request_.presented = cycle_;
      request_.label = resolve.label;

      // age rule, older redirect in the same cycle: a serializing commit later in the same entry must be dropped
      bool oldest = !blocks_.empty() && blocks_.front().id == resolve.block;
      if ((options_.age_test & 1) && oldest && resolve.offset < 15 && !dut_->gm_ifu_ser_valid) {
        dut_->gm_ifu_ser_valid = 1;
        dut_->gm_ifu_ser_ftq_idx = resolve.ftq_idx;
        dut_->gm_ifu_ser_offset = resolve.offset + 1;
        dut_->gm_ifu_ser_pc = steps_.front().pc;
        dut_->gm_ifu_ser_priv = 0;
        dut_->gm_ifu_ser_satp_mode = 0;
        dut_->gm_ifu_ser_asid = 0;
        dut_->gm_ifu_ser_cmd = kCommandFenceI;
        dut_->gm_ifu_ser_sfence_addr_valid = 0;
        dut_->gm_ifu_ser_sfence_asid_valid = 0;
            ApbAccess read;
        read.address = kRegReconfigs;
        read.capture_reconfigs = true;
        read.what = "RECONFIGS after a dropped serializing commit";
        apb_queue_.push_back(read);
      }

      // a refetch of the same instruction in the same cycle yields to the mispredict
      if ((options_.age_test & 4) && lane == 1 && resolve.kind == kMispredict) {
        set_bits(dut_->gm_ifu_res_ftq_idx, idx_width_, idx_width_, resolve.ftq_idx);
        set_bits(dut_->gm_ifu_res_offset, 4, 4, resolve.offset);
        set_bits(dut_->gm_ifu_res_slot, 1, 1, resolve.slot);
        set_bits(dut_->gm_ifu_res_kind, 2, 2, kRefetch);
        dut_->gm_ifu_res_valid |= 2;
        lane = 2;
      }
    }
    resolves_.erase(resolves_.begin() + i);
  }
}

void Testbench::refetch_now() {
  std::vector<size_t> candidates;
  for (size_t i = 0; i < records_.size(); i++) {
    const Record &record = records_[i];
    if (record.straddle && !options_.refetch_straddle) continue;
    if (options_.refetch_straddle && !record.straddle) continue;
    candidates.push_back(i);
  }
  if (candidates.empty()) return;
  size_t index = candidates[random_.range(0, candidates.size() - 1)];
  Record point = records_[index];
  for (const Resolve &resolve : resolves_)
    if (resolve.kind != kResolved) return;

  Resolve refetch;
  refetch.due = cycle_;
  refetch.block = point.block;
  refetch.step = point.step;
  refetch.ftq_idx = point.ftq_idx;
  refetch.offset = point.offset;
  refetch.slot = point.slot;
  refetch.kind = kRefetch;
  refetch.label = point.straddle ? "refetch-straddle" : "refetch";

  // drop what the refetch replays
  uint64_t block_id = point.block;
  std::vector<Resolve> kept;
  for (const Resolve &resolve : resolves_) {
    if (resolve.step >= point.step) continue;
    kept.push_back(resolve);
  }
  resolves_ = kept;
  while (records_.size() > index) records_.pop_back();
  while (!blocks_.empty() && blocks_.back().id != block_id) blocks_.pop_back();
  if (!blocks_.empty()) {
    BackBlock &block = blocks_.back();
    block.count = 0;
    block.unresolved = 0;
    block.complete = false;
    for (const Record &record : records_)
      if (record.block == block_id) block.count++;
    for (const Resolve &resolve : resolves_)
      if (resolve.block == block_id) block.unresolved++;
    if (block.count == 0) blocks_.pop_back();
  }
  arch_ = point.step;
  discarding_ = true;
  resolves_.push_back(refetch);
}

void Testbench::schedule_resolve(const Record &record, unsigned kind, bool taken, uint64_t target,
                                 const std::string &label) {
  Resolve resolve;
  resolve.due = cycle_ + random_.range(1, std::max(1u, options_.resolve_delay));
  resolve.block = record.block;
  resolve.step = record.step;
  resolve.ftq_idx = record.ftq_idx;
  resolve.offset = record.offset;
  resolve.slot = record.slot;
  resolve.kind = kind;
  resolve.taken = taken;
  resolve.target = target;
  resolve.label = label;
  resolves_.push_back(resolve);
  for (BackBlock &block : blocks_)
    if (block.id == record.block) block.unresolved++;
}

void Testbench::new_record(Record &record) {
  if (blocks_.empty() || blocks_.back().ftq_idx != record.ftq_idx || blocks_.back().complete ||
      blocks_.back().released) {
    if (!blocks_.empty()) {
      blocks_.back().complete = true;
      blocks_.back().due = cycle_ + random_.range(0, options_.commit_delay);
    }
    BackBlock block;
    block.id = next_block_id_++;
    block.ftq_idx = record.ftq_idx;
    block.first_step = record.step;
    blocks_.push_back(block);
  }
  record.block = blocks_.back().id;
  blocks_.back().count++;
  records_.push_back(record);
}

void Testbench::start_serialize(const Record &record, Serialize ser) {
  ser.active = true;
  ser.block = record.block;
  ser.ftq_idx = record.ftq_idx;
  ser.offset = record.offset;
  ser.pc = record.pc;
  ser.due = cycle_ + random_.range(1, 4);
  for (BackBlock &block : blocks_)
    if (block.id == record.block) block.released = true;
  ser_ = ser;
  discarding_ = true;
  note("serializing instruction at %llx (entry %u offset %u), restart %llx", (unsigned long long)ser.pc, ser.ftq_idx,
       ser.offset, (unsigned long long)ser.restart);
}

// a fetch may return any value a halfword held since the program started, because a store is not visible to
// fetch before the next fence.i
void Testbench::remember_store(const Step &step, const Store &store) {
  Translation where = translate(image_, step.mode, store.address & ~1ull);
  uint64_t physical = where.ok ? where.physical : store.address & ~1ull;
  for (uint64_t half = physical; half < physical + store.size + 1; half += 2) {
    std::vector<uint16_t> &values = written_[half];
    if (values.size() < 64) values.push_back(image_.read16(half));
  }
}

bool Testbench::seen_in_memory(uint64_t physical, uint16_t half) const {
  if (image_.read16(physical) == half || original_.read16(physical) == half) return true;
  auto found = written_.find(physical);
  return found != written_.end() && std::find(found->second.begin(), found->second.end(), half) != found->second.end();
}

void Testbench::check_memory(const Lane &lane) {
  if (lane.exc || ser_.active) return;
  Translation low = translate(image_, mode_, lane.pc);
  if (!low.ok) return;
  bool same = seen_in_memory(low.physical, uint16_t(lane.bits));
  uint32_t bits = image_.read16(low.physical);
  if (!lane.rvc) {
    Translation high = translate(image_, mode_, lane.pc + 2);
    if (!high.ok) return;
    same = same && seen_in_memory(high.physical, uint16_t(lane.bits >> 16));
    bits |= uint32_t(image_.read16(high.physical)) << 16;
  }
  if (!same) {
    char text[160];
    std::snprintf(text, sizeof text, "delivered bits %08x at pc %llx differ from memory %08x", lane.bits,
                  (unsigned long long)lane.pc, bits);
    fail(text);
  }
}

void Testbench::accept_lane(const Lane &lane) {
  if (fresh_block_check_) {
    if (fresh_block_started_ && lane.ftq_idx != fresh_block_idx_) {
      fresh_block_check_ = false;
      fresh_checks_++;
    } else {
      fresh_block_started_ = true;
      fresh_block_idx_ = lane.ftq_idx;
      // returns take the cleared stack and direct jumps the predecoded target, so only these kinds can show
      // an entry trained by another owner
      Cti kind = lane.exc ? Cti::none : decode(lane.bits).cti;
      bool table_steered = kind == Cti::cond || kind == Cti::ijmp || kind == Cti::icall;
      if (lane.pred_taken && table_steered)
        fail(std::string("first block after a switch to an unused context predicts a taken ") + cti_name(kind));
    }
  }
  note("lane pc %llx bits %08x entry %u offset %u slot %d/%u taken %d target %llx%s%s", (unsigned long long)lane.pc,
       lane.bits, lane.ftq_idx, lane.offset, lane.slot_valid, lane.slot, lane.pred_taken,
       (unsigned long long)lane.pred_target, lane.exc ? " fault" : "", discarding_ ? " (discarded)" : "");
  std::string error = model_->deliver(lane);
  if (!error.empty()) fail("reference model: " + error);
  check_memory(lane);

  if (discarding_ || trace_done_) {
    wrong_path_++;
    return;
  }
  on_path(lane);
}

void Testbench::on_path(const Lane &lane) {
  on_path_++;
  char text[200];
  if (arch_ >= steps_.size()) {
    trace_done_ = true;
    return;
  }
  const Step &step = steps_[arch_];
  Record record;
  record.step = arch_;
  record.pc = lane.pc;
  record.ftq_idx = lane.ftq_idx;
  record.offset = lane.offset;
  record.slot_valid = lane.slot_valid;
  record.slot = lane.slot;
  record.straddle = !lane.rvc && !lane.exc && lane.offset == 0;

  if (step.trap) {
    if (!lane.exc || lane.pc != step.pc) {
      std::snprintf(text, sizeof text, "expected a fetch fault at %llx, got %s at %llx", (unsigned long long)step.pc,
                    lane.exc ? "a fault" : "an instruction", (unsigned long long)lane.pc);
      fail(text);
      return;
    }
    unsigned cause = step.cause == 12 ? 12 : 1;
    if (lane.cause != cause || lane.tval != step.tval) {
      std::snprintf(text, sizeof text, "fault at %llx has cause %u tval %llx, expected cause %u tval %llx",
                    (unsigned long long)lane.pc, lane.cause, (unsigned long long)lane.tval, cause,
                    (unsigned long long)step.tval);
      fail(text);
    }
    new_record(record);
    if (arch_ + 1 >= steps_.size()) {
      fail("trace ends at a fault");
      return;
    }
    Serialize ser;
    ser.restart = steps_[arch_ + 1].pc;
    ser.mode = steps_[arch_ + 1].mode;
    ser.resume_step = arch_ + 1;
    start_serialize(record, ser);
    return;
  }

  if (lane.exc) {
    bool axi = false;
    bool walk = false;
    for (uint64_t address : {lane.pc, lane.pc + 2}) {
      Translation where = translate(image_, mode_, address);
      axi = axi || (where.ok && l2_->injected(where.physical & ~63ull));
      walk = walk || walker_->injected_pages.count((address >> 12) & ((1ull << 36) - 1)) != 0;
    }
    if (lane.pc == step.pc && (axi || walk)) {
      unsigned cause = axi ? 1 : 12;
      if (lane.cause != cause || (axi && lane.tval != lane.pc)) {
        std::snprintf(text, sizeof text, "injected %s fault at %llx delivered with cause %u tval %llx",
                      axi ? "AXI" : "walk", (unsigned long long)lane.pc, lane.cause, (unsigned long long)lane.tval);
        fail(text);
      }
      Resolve refetch;
      refetch.due = cycle_ + 1;
      refetch.step = arch_;
      refetch.ftq_idx = lane.ftq_idx;
      refetch.offset = lane.offset;
      refetch.kind = kRefetch;
      refetch.label = "refetch-after-fault";
      resolves_.push_back(refetch);
      discarding_ = true;
      return;
    }
    std::snprintf(text, sizeof text, "unexpected fetch fault (cause %u) at %llx, trace continues at %llx", lane.cause,
                  (unsigned long long)lane.pc, (unsigned long long)step.pc);
    fail(text);
    return;
  }

  if (lane.pc != step.pc || lane.bits != step.bits) {
    std::snprintf(text, sizeof text, "delivered %08x at %llx where the trace executes %08x at %llx", lane.bits,
                  (unsigned long long)lane.pc, step.bits, (unsigned long long)step.pc);
    fail(text);
    return;
  }

  new_record(record);
  Store store;
  bool traps_here = arch_ + 1 < steps_.size() && steps_[arch_ + 1].trap && steps_[arch_ + 1].pc == step.pc;
  if (store_of(step, store) && !traps_here) {
    remember_store(step, store);
    apply_store(image_, step, store);
  }

  Insn insn = decode(step.bits);
  if (traps_here) {
    if (arch_ + 2 >= steps_.size()) {
      trace_done_ = true;
      return;
    }
    Serialize ser;
    ser.restart = steps_[arch_ + 2].pc;
    ser.mode = steps_[arch_ + 2].mode;
    ser.resume_step = arch_ + 2;
    start_serialize(record, ser);
    return;
  }
  if (arch_ + 1 >= steps_.size()) {
    arch_++;
    trace_done_ = true;
    if (!blocks_.empty()) {
      blocks_.back().complete = true;
      blocks_.back().due = cycle_;
    }
    return;
  }
  const Step &next = steps_[arch_ + 1];
  if (insn.serializing || (want_synthetic_ser_ && !is_cti(insn.cti) && apb_queue_.empty() && !apb_busy_)) {
    Serialize ser;
    ser.restart = next.pc;
    ser.mode = next.mode;
    ser.resume_step = arch_ + 1;
    if (insn.fence_i) ser.command = kCommandFenceI;
    if (insn.sfence_vma) {
      ser.command = kCommandSfence;
      ser.addr_valid = insn.rs1 != 0;
      ser.asid_valid = insn.rs2 != 0;
      ser.addr = step.rs1_value;
      ser.asid = unsigned(step.rs2_value & 0xffff);
    }
    ser.synthetic = !insn.serializing;
    start_serialize(record, ser);
    return;
  }

  uint64_t fallthrough = lane.pc + insn.length;
  uint64_t predicted = lane.pred_taken ? lane.pred_target : fallthrough;
  uint64_t actual = next.pc;
  if (predicted != actual) {
    if (!is_cti(insn.cti)) {
      std::snprintf(text, sizeof text, "path leaves the trace at non-control instruction %llx (next %llx, predicted %llx)",
                    (unsigned long long)lane.pc, (unsigned long long)actual, (unsigned long long)predicted);
      fail(text);
      return;
    }
    bool taken = actual != fallthrough;
    std::string label = std::string("mispredict-") + cti_name(insn.cti) + "-slot" + std::to_string(lane.slot) +
                        (taken ? "-taken" : "-nottaken");
    schedule_resolve(record, kMispredict, taken, taken ? actual : 0, label);
    discarding_ = true;
    arch_++;
    return;
  }
  if (insn.cti == Cti::cond || insn.cti == Cti::ijmp || insn.cti == Cti::icall || insn.cti == Cti::ret)
    schedule_resolve(record, kResolved, lane.pred_taken, lane.pred_taken ? lane.pred_target : 0, "");
  arch_++;

  // the block is known to be whole when its exit or its limit has been delivered
  uint64_t start = block_start_of(lane, insn.length);
  bool last = lane.pred_taken || (lane.slot_valid && lane.slot == 1) || lane.pc + insn.length == block_limit(start);
  if (last && !blocks_.empty() && blocks_.back().id == record.block) {
    blocks_.back().complete = true;
    blocks_.back().due = cycle_ + random_.range(0, options_.commit_delay);
  }
}

Observation Testbench::observe() {
  Observation seen;
  seen.redirect = rdr_valid_.read();
  seen.kind = rdr_kind_.read();
  seen.ftq_idx = unsigned(rdr_ftq_idx_.read());
  seen.fetch_idx = unsigned(rdr_fetch_idx_.read());
  seen.fetch_offset = unsigned(rdr_fetch_offset_.read());
  seen.fire = fire_.read();
  seen.fire_idx = unsigned(fetch_idx_.read());
  seen.fire_offset = unsigned(fetch_offset_.read());
  seen.fire_epoch = fetch_epoch_probe_.read();
  seen.fire_pc = fetch_pc_.read();
  seen.history = history_.read();
  seen.count = history_count_.read();
  seen.pointer = ras_pointer_.read();
  seen.top = ras_top_.read();
  return seen;
}

void Testbench::observe_redirect(const Observation &seen) {
  if (options_.verbose && history_observable())
    note("history %llu bits %016llx, stack pointer %llu top %llx", (unsigned long long)seen.count,
         (unsigned long long)seen.history, (unsigned long long)seen.pointer,
         (unsigned long long)seen.top);
  if (history_sample_next_) {
    ObservedState &state = history_pending_.samples[history_pending_.sampled++];
    state.history = seen.history;
    state.count = seen.count;
    state.pointer = seen.pointer;
    state.top = seen.top;
    if (history_pending_.sampled == 2) {
      history_checks_.push_back(history_pending_);
      history_sample_next_ = false;
    }
  }
  if (!seen.redirect) return;
  if (history_sample_next_) {
    history_checks_.push_back(history_pending_);
    history_sample_next_ = false;
  }
  redirects_seen_++;
  unsigned ftq_idx = seen.ftq_idx;
  uint64_t kind_value = seen.kind;
  expect_restart_fetch_ = true;
  restart_fetch_idx_ = seen.fetch_idx;
  restart_fetch_offset_ = seen.fetch_offset;

  bool mine = request_.active && ftq_idx == request_.ftq_idx;
  note("redirect of entry %u, kind %llu, fetch resumes at entry %u offset %u%s", ftq_idx,
       (unsigned long long)kind_value, restart_fetch_idx_, restart_fetch_offset_, mine ? "" : " (internal)");
  FetchModel::Redirect event;
  event.ftq_idx = ftq_idx;
  HistoryCheck check;
  check.ftq_idx = ftq_idx;
  check.cycle = cycle_;

  if (!mine) {
    misfetches_seen_++;
    rdr_kinds_[kind_value] = "misfetch";
    event.kind = FetchModel::Kind::misfetch;
    std::string error = model_->redirect(event);
    if (!error.empty()) fail("reference model: " + error);
    check.kind = "misfetch";
    uint64_t sequence = model_->sequence();
    check.min_sequence = sequence + 2 > options_.ftq_entries ? sequence + 2 - options_.ftq_entries : 0;
    history_pending_ = check;
    history_sample_next_ = history_observable();
    return;
  }

  if (request_.serialize) {
    rdr_kinds_[kind_value] = "serialize";
    const Serialize &ser = request_.ser;
    uint32_t owner_before = (mode_.priv << 4) | context_active_;
    bool flush_history = flush_pending_ & kFlushHistory;
    bool flush_ras = flush_pending_ & kFlushRas;
    ctrl_active_ = ctrl_pending_;
    context_active_ = context_pending_;
    flush_pending_ = 0;
    uint32_t owner_after = (ser.mode.priv << 4) | context_active_;
    if (!(mode_ == ser.mode)) {
      previous_mode_ = mode_;
      mode_changed_ = cycle_;
    }
    mode_ = ser.mode;
    reconfigs_++;
    if (!blocks_.empty() && blocks_.front().id == ser.block) {
      for (const Record &record : records_) {
        if (record.block != ser.block) break;
        while (next_commit_step_ < record.step && steps_[next_commit_step_].trap) next_commit_step_++;
        if (record.step != next_commit_step_)
          fail("serializing commit retires step " + std::to_string(record.step) + " where the trace continues at step " +
               std::to_string(next_commit_step_));
        next_commit_step_ = record.step + 1;
        committed_++;
      }
      while (!records_.empty() && records_.front().block == ser.block) records_.pop_front();
      blocks_.pop_front();
      last_progress_ = cycle_;
    } else {
      fail("serializing commit applied while older blocks are uncommitted");
    }
    event.kind = FetchModel::Kind::serialize;
    event.pc = ser.pc;
    event.target = ser.restart;
    event.clear_history = flush_history || owner_before != owner_after;
    event.clear_stack = flush_ras || owner_before != owner_after;
    model_->configure(ctrl_active_ & kCtrlPolicy, ctrl_active_ & kCtrlRasEnable);
    if (options_.fresh_owner && owner_before != owner_after && (ctrl_active_ & (1u << 9)) && ser.synthetic) {
      fresh_block_check_ = true;
      fresh_block_started_ = false;
    }
    arch_ = ser.resume_step;
    if (ser.synthetic) want_synthetic_ser_ = false;
    if (options_.apb_changes) {
      ApbAccess read;
      read.expect_mask = ~0u;
      read.address = kRegActiveCtrl;
      read.expect_kind = ApbAccess::active_ctrl;
      read.what = "ACTIVE_CTRL after a serializing commit";
      apb_queue_.push_back(read);
      read.address = kRegActiveMode;
      read.expect_kind = ApbAccess::active_mode;
      read.expect_mask = 0xff;
      read.what = "ACTIVE_MODE after a serializing commit";
      apb_queue_.push_back(read);
      read.address = kRegFlush;
      read.expect_kind = ApbAccess::flush_pending;
      read.expect_mask = 0x1ff;
      read.what = "FLUSH after a serializing commit";
      apb_queue_.push_back(read);
    }
    ser_ = Serialize();
    reconfig_open_ = true;
    reconfig_presented_ = request_.presented;
    reconfig_restart_ = ser.restart & ((1ull << 56) - 1);
    check.kind = "serialize";
  } else {
    rdr_kinds_[kind_value] = request_.kind == kRefetch ? "refetch" : "mispredict";
    event.kind = request_.kind == kRefetch ? FetchModel::Kind::refetch : FetchModel::Kind::mispredict;
    event.pc = request_.pc;
    event.taken = request_.taken;
    event.target = request_.target;
    check.kind = request_.label;
    restarts_.erase(std::remove_if(restarts_.begin(), restarts_.end(),
                                   [](const RestartSample &old) { return old.fires.size() < 5; }),
                    restarts_.end());
    RestartSample sample;
    sample.label = request_.label;
    sample.presented = request_.presented;
    restarts_.push_back(sample);
  }
  std::string error = model_->redirect(event);
  if (!error.empty()) fail("reference model: " + error);
  if (event.kind != FetchModel::Kind::refetch && history_observable()) {
    history_pending_ = check;
    history_sample_next_ = true;
  }
  history_dropped_ += history_checks_.size();
  history_checks_.clear();
  request_ = Request();
  discarding_ = false;
}

std::string Testbench::compare_state(const HistoryCheck &check, const ObservedState &state, const Expected &expected) {
  char text[300];
  uint64_t bits = std::min<uint64_t>(64, std::min(expected.count, state.count));
  uint64_t mask = bits >= 64 ? ~0ull : (1ull << bits) - 1;
  bool counts_agree = std::min<uint64_t>(expected.count, 64) == std::min<uint64_t>(state.count, 64);
  if (!counts_agree || ((expected.history ^ state.history) & mask)) {
    std::snprintf(text, sizeof text,
                  "history after %s redirect of entry %u (cycle %llu): %llu bits %016llx, model %llu bits %016llx",
                  check.kind.c_str(), check.ftq_idx, (unsigned long long)check.cycle, (unsigned long long)state.count,
                  (unsigned long long)state.history, (unsigned long long)expected.count,
                  (unsigned long long)expected.history);
    return text;
  }
  unsigned size = options_.ras_entries;
  if (state.pointer % size != expected.stack.pointer % size) {
    std::snprintf(text, sizeof text, "stack pointer after %s redirect of entry %u (cycle %llu) is %llu, model %u",
                  check.kind.c_str(), check.ftq_idx, (unsigned long long)check.cycle, (unsigned long long)state.pointer,
                  expected.stack.pointer);
    return text;
  }
  uint64_t top_mask = (1ull << 56) - 1;
  if (expected.stack.top_known() && ((state.top ^ expected.stack.top()) & top_mask)) {
    std::snprintf(text, sizeof text, "stack top after %s redirect of entry %u (cycle %llu) is %llx, model %llx",
                  check.kind.c_str(), check.ftq_idx, (unsigned long long)check.cycle, (unsigned long long)state.top,
                  (unsigned long long)expected.stack.top());
    return text;
  }
  return "";
}

void Testbench::check_history() {
  for (size_t i = 0; i < history_checks_.size();) {
    const HistoryCheck &check = history_checks_[i];
    if (!model_->settled(check.ftq_idx, check.min_sequence)) {
      i++;
      continue;
    }
    Expected expected = model_->expected_after(check.ftq_idx, check.min_sequence);
    std::string mismatch;
    for (unsigned sample = 0; sample < check.sampled; sample++) {
      mismatch = compare_state(check, check.samples[sample], expected);
      if (mismatch.empty()) break;
    }
    if (!mismatch.empty()) fail(mismatch);
    history_checked_++;
    history_checks_.erase(history_checks_.begin() + i);
  }
}

void Testbench::observe_fetch(const Observation &seen) {
  if (!seen.fire) return;
  fires_++;
  unsigned idx = seen.fire_idx;
  unsigned offset = seen.fire_offset;
  uint64_t epoch = seen.fire_epoch;
  uint64_t pc = seen.fire_pc;
  char text[200];
  note("fetch entry %u offset %u epoch %llu pc %llx", idx, offset, (unsigned long long)epoch, (unsigned long long)pc);

  if (first_fetch_) {
    if (pc != (steps_.front().pc & ((1ull << 56) - 1))) {
      std::snprintf(text, sizeof text, "first fetch after reset at %llx, reset pc %llx", (unsigned long long)pc,
                    (unsigned long long)steps_.front().pc);
      fail(text);
    }
    first_fetch_ = false;
  } else if (fetch_epoch_known_ && epoch == fetch_epoch_) {
    if (idx != (last_fetch_idx_ + 1) % options_.ftq_entries) {
      std::snprintf(text, sizeof text, "FTQ entry %u fetched after entry %u in one epoch", idx, last_fetch_idx_);
      fail(text);
    }
  } else if (expect_restart_fetch_) {
    if (idx != restart_fetch_idx_ || offset != restart_fetch_offset_) {
      std::snprintf(text, sizeof text, "first fetch of a new epoch from entry %u offset %u, redirect named %u offset %u",
                    idx, offset, restart_fetch_idx_, restart_fetch_offset_);
      fail(text);
    }
    expect_restart_fetch_ = false;
  } else {
    std::snprintf(text, sizeof text, "fetch epoch changed without a redirect (entry %u)", idx);
    fail(text);
  }
  fetch_epoch_known_ = true;
  fetch_epoch_ = epoch;
  last_fetch_idx_ = idx;

  for (RestartSample &sample : restarts_)
    if (sample.fires.size() < 5 && sample.presented < cycle_) sample.fires.push_back(cycle_);

  if (reconfig_open_ && pc == reconfig_restart_) {
    uint64_t taken = cycle_ - reconfig_presented_;
    reconfig_max_ = std::max(reconfig_max_, taken);
    reconfig_count_++;
    reconfig_open_ = false;
    last_reconfig_ = taken;
    note("restart block of the serializing commit fetched after %llu cycles", (unsigned long long)taken);
    if (options_.measure == "reconfig") {
      ApbAccess read;
      read.address = kRegReconfCycles;
      read.expect_kind = ApbAccess::reconf_cycles;
      read.expect_mask = ~0u;
      read.what = "RECONF_CYCLES";
      apb_queue_.push_back(read);
    }
  }
}

void Testbench::sample_and_clock() {
  dut_->clk = 0;
  dut_->eval();

  bool out_of_reset = cycle_ >= reset_release_;
  if (in_reset_ && out_of_reset) in_reset_ = false;

  Lane lanes[kLanes];
  unsigned lane_count = 0;
  uint8_t valid = dut_->gm_ifu_dec_valid;
  if (!out_of_reset && (valid || dut_->gm_ifu_ar_valid || dut_->gm_ifu_ptw_req_valid || dut_->gm_ifu_pready))
    fail("port active before reset has been released");
  bool dec_fire = out_of_reset && valid && dut_->gm_ifu_dec_ready;
  if (dec_fire) {
    if (valid & (valid + 1)) fail("decode valid lanes are not filled from lane 0");
    for (unsigned lane = 0; lane < kLanes && ((valid >> lane) & 1); lane++) {
      Lane &out = lanes[lane_count++];
      out.pc = get_bits(dut_->gm_ifu_dec_pc, 64 * lane, 64);
      out.bits = uint32_t(get_bits(dut_->gm_ifu_dec_instr, 32 * lane, 32));
      out.rvc = (dut_->gm_ifu_dec_rvc >> lane) & 1;
      out.ftq_idx = unsigned(get_bits(dut_->gm_ifu_dec_ftq_idx, idx_width_ * lane, idx_width_));
      out.offset = unsigned(get_bits(dut_->gm_ifu_dec_offset, 4 * lane, 4));
      out.slot_valid = (dut_->gm_ifu_dec_slot_valid >> lane) & 1;
      out.slot = (dut_->gm_ifu_dec_slot >> lane) & 1;
      out.pred_taken = (dut_->gm_ifu_dec_pred_taken >> lane) & 1;
      out.pred_target = get_bits(dut_->gm_ifu_dec_pred_target, 64 * lane, 64);
      out.exc = (dut_->gm_ifu_dec_exc >> lane) & 1;
      if (out.exc) {
        out.cause = dut_->gm_ifu_dec_exc_cause;
        out.tval = dut_->gm_ifu_dec_exc_tval;
        if ((valid >> (lane + 1)) & 1) fail("fault lane is not the last valid lane");
      }
      if (out.rvc && (out.bits >> 16)) fail("compressed instruction with upper bits set");
    }
  }

  bool ar_fire = out_of_reset && dut_->gm_ifu_ar_valid && dut_->gm_ifu_ar_ready;
  uint64_t ar_addr = dut_->gm_ifu_ar_addr;
  unsigned ar_id = dut_->gm_ifu_ar_id, ar_len = dut_->gm_ifu_ar_len, ar_size = dut_->gm_ifu_ar_size;
  unsigned ar_burst = dut_->gm_ifu_ar_burst, ar_prot = dut_->gm_ifu_ar_prot;
  bool r_fire = dut_->gm_ifu_r_valid && dut_->gm_ifu_r_ready;
  if (out_of_reset && dut_->gm_ifu_r_valid && !dut_->gm_ifu_r_ready) fail("RREADY low outside reset");
  bool ptw_fire = out_of_reset && dut_->gm_ifu_ptw_req_valid && dut_->gm_ifu_ptw_req_ready;
  uint64_t vpn = dut_->gm_ifu_ptw_req_vpn;
  unsigned asid = dut_->gm_ifu_ptw_req_asid, walk_mode = dut_->gm_ifu_ptw_req_mode;

  bool apb_done = false;
  uint32_t prdata = dut_->gm_ifu_prdata;
  bool pslverr = dut_->gm_ifu_pslverr;
  if (out_of_reset && dut_->gm_ifu_psel && !dut_->gm_ifu_pready) fail("PREADY low outside reset");
  if (apb_busy_ && apb_access_phase_ && dut_->gm_ifu_pready) {
    apb_done = true;
  }

  Observation seen = observe();

  dut_->clk = 1;
  dut_->eval();

  // transfers at this edge
  if (ar_fire) l2_->accept(cycle_, ar_id, ar_addr, ar_len, ar_size, ar_burst, ar_prot);
  if (r_fire) l2_->taken();
  if (ptw_fire) walker_->accept(cycle_, vpn, asid, walk_mode, mode_, previous_mode_, cycle_ < mode_changed_ + 8);
  for (unsigned lane = 0; lane < lane_count; lane++) accept_lane(lanes[lane]);

  // lanes taken at this edge were presented before the redirect of this cycle took effect
  if (out_of_reset) {
    observe_redirect(seen);
    observe_fetch(seen);
  }
  if (apb_busy_) {
    if (apb_done) {
      apb_busy_ = false;
      if (pslverr != apb_current_.expect_error)
        fail(std::string(pslverr ? "PSLVERR" : "no PSLVERR") + " on register " + std::to_string(apb_current_.address));
      switch (apb_current_.expect_kind) {
        case ApbAccess::active_ctrl:
          apb_current_.expect = ctrl_active_;
          break;
        case ApbAccess::active_mode:
          apb_current_.expect = context_active_ | (mode_.priv << 4) |
                                ((mode_.satp_mode() == 9 ? 2 : mode_.satp_mode() == 8 ? 1 : 0) << 6);
          break;
        case ApbAccess::flush_pending:
          apb_current_.expect = flush_pending_;
          break;
        case ApbAccess::reconf_cycles:
          apb_current_.expect = uint32_t(last_reconfig_);
          break;
        default:
          break;
      }
      // in machine mode the mode field may name satp or Bare, because no translation is in effect
      if (apb_current_.expect_kind == ApbAccess::active_mode && mode_.priv == 3) apb_current_.expect_mask = 0x3f;
      if (!apb_current_.write && apb_current_.expect_mask && ((prdata ^ apb_current_.expect) & apb_current_.expect_mask)) {
        char text[160];
        std::snprintf(text, sizeof text, "%s reads %08x, expected %08x", apb_current_.what.c_str(), prdata,
                      apb_current_.expect);
        fail(text);
      }
      if (apb_current_.capture_reconfigs && prdata != reconfigs_)
        fail("RECONFIGS reads " + std::to_string(prdata) + " after a dropped serializing commit, expected " +
             std::to_string(reconfigs_));
    } else {
      apb_access_phase_ = true;
    }
  }
  check_history();

  if (!measure_start_cycle_ && arch_ > steps_.size() / 2) {
    measure_start_cycle_ = cycle_;
    measure_start_fires_ = fires_;
  }
  if (!measure_end_cycle_ && arch_ > steps_.size() * 9 / 10) {
    measure_end_cycle_ = cycle_;
    measure_end_fires_ = fires_;
  }
  cycle_++;
}

int Testbench::run() {
  std::string error;
  if (!read_trace(options_.trace, steps_, error)) {
    std::printf("FAIL %s: %s\n", options_.name.c_str(), error.c_str());
    return 1;
  }
  if (!image_.load_elf(options_.elf, error) || !original_.load_elf(options_.elf, error)) {
    std::printf("FAIL %s: %s\n", options_.name.c_str(), error.c_str());
    return 1;
  }
  l2_.reset(new L2Model(image_, random_));
  l2_->latency_min = options_.l2_min;
  l2_->latency_max = options_.l2_max;
  walker_.reset(new WalkerModel(image_, random_));
  walker_->latency_min = options_.walk_min;
  walker_->latency_max = options_.walk_max;
  walker_->faults_to_inject = options_.walk_faults;
  ModelConfig config;
  config.ftq_entries = options_.ftq_entries;
  config.ras_entries = options_.ras_entries;
  model_.reset(new FetchModel(config));

  // an edge on rst_n starts the asynchronous reset from the random initial state
  dut_->clk = 0;
  dut_->rst_n = 1;
  dut_->eval();
  probes_ready();
  hard_reset(5);

  // error lines are chosen among the lines the program executes
  for (unsigned i = 0; i < options_.axi_errors && !steps_.empty(); i++) {
    const Step &step = steps_[random_.range(0, steps_.size() - 1)];
    Translation where = translate(image_, step.mode, step.pc);
    if (where.ok) l2_->error_lines[where.physical & ~63ull] = 1;
  }

  uint64_t limit = options_.max_cycles;
  size_t setup_errors = errors_.size();
  while (cycle_ < limit && (errors_.size() <= setup_errors || (options_.keep_going && errors_.size() < 20))) {
    if (next_reset_ < options_.resets.size() && cycle_ >= options_.resets[next_reset_]) {
      next_reset_++;
      hard_reset(random_.range(1, 6));
      continue;
    }
    drive();
    sample_and_clock();
    if (trace_done_ && blocks_.empty() && !ser_.active) break;
    if (cycle_ - last_progress_ > options_.watchdog) {
      fail("watchdog: nothing committed for " + std::to_string(options_.watchdog) + " cycles (" +
           std::to_string(committed_) + " of " + std::to_string(steps_.size()) + " trace steps committed)");
      break;
    }
  }
  if (errors_.empty() && !(trace_done_ && blocks_.empty()) && !options_.partial)
    fail("run ended after " + std::to_string(cycle_) + " cycles before the trace was committed");
  for (const std::string &message : l2_->errors) fail("L2: " + message);
  for (const std::string &message : walker_->errors) fail("walker: " + message);
  report();
#if VM_COVERAGE
  context_->coveragep()->write(options_.coverage_file.c_str());
#endif
  return errors_.empty() ? 0 : 1;
}

void Testbench::report() {
  char figure[400] = "";
  bool target_met = true;

  if (options_.measure == "bandwidth") {
    uint64_t cycles = measure_end_cycle_ - measure_start_cycle_;
    double rate = cycles ? double(measure_end_fires_ - measure_start_fires_) / double(cycles) : 0;
    std::string error;
    std::vector<ArchBlock> blocks = partition(steps_, false, error);
    uint64_t instructions = 0;
    for (const Step &step : steps_) instructions += !step.trap;
    double per_block = blocks.empty() ? 0 : double(instructions) / double(blocks.size());
    std::snprintf(figure, sizeof figure,
                  "%.3f blocks per cycle at the cache (target %.2f) on a kernel of %.2f instructions per block", rate,
                  options_.target, per_block);
    target_met = rate >= options_.target;
  } else if (options_.measure == "restart") {
    std::map<std::string, std::pair<unsigned, unsigned>> kinds;
    unsigned total = 0;
    unsigned met = 0;
    for (const RestartSample &sample : restarts_) {
      if (sample.fires.size() < 5) continue;
      bool next_cycle = sample.fires[0] == sample.presented + 1;
      bool bubbles = sample.fires[4] - sample.fires[0] <= 5;
      auto &entry = kinds[sample.label];
      entry.first++;
      total++;
      if (next_cycle && bubbles) {
        entry.second++;
        met++;
      }
    }
    std::string text = std::to_string(met) + " of " + std::to_string(total) + " redirects met the restart target";
    for (const auto &entry : kinds)
      text += ", " + entry.first + " " + std::to_string(entry.second.second) + "/" + std::to_string(entry.second.first);
    std::snprintf(figure, sizeof figure, "%s", text.c_str());
    target_met = total > 0 && met == total;
  } else if (options_.measure == "reconfig") {
    std::snprintf(figure, sizeof figure, "longest reconfiguration %llu cycles over %llu serializing commits (target 24)",
                  (unsigned long long)reconfig_max_, (unsigned long long)reconfig_count_);
    target_met = reconfig_count_ > 0 && reconfig_max_ <= 24;
  }

  if (errors_.empty() && !target_met) {
    fail(std::string("target missed: ") + figure);
    figure[0] = 0;
  }

  std::string rdr_encoding;
  for (const auto &entry : rdr_kinds_) rdr_encoding += " " + std::to_string(entry.first) + "=" + entry.second;
  std::fprintf(stderr,
               "%s: %llu cycles, %llu committed, %llu on path, %llu wrong path, %llu fetches, %llu redirects "
               "(%llu internal), %llu history checks (%llu dropped), %llu L2 bursts, %llu walks, redirect kinds:%s\n",
               options_.name.c_str(), (unsigned long long)cycle_, (unsigned long long)committed_,
               (unsigned long long)on_path_, (unsigned long long)wrong_path_, (unsigned long long)fires_,
               (unsigned long long)redirects_seen_, (unsigned long long)misfetches_seen_,
               (unsigned long long)history_checked_, (unsigned long long)history_dropped_,
               (unsigned long long)l2_->requests, (unsigned long long)walker_->walks, rdr_encoding.c_str());
  for (size_t i = 1; i < errors_.size(); i++) std::fprintf(stderr, "  %s\n", errors_[i].c_str());
  std::fflush(stderr);

  if (errors_.empty())
    std::printf("PASS %s%s%s\n", options_.name.c_str(), figure[0] ? ": " : "", figure);
  else
    std::printf("FAIL %s: %s%s%s%s\n", options_.name.c_str(), errors_.front().c_str(),
                errors_.size() > 1 ? " (and more)" : "", figure[0] ? "; " : "", figure);
}

void Testbench::note(const char *format, ...) {
  if (!options_.verbose) return;
  std::fprintf(stderr, "%8llu ", (unsigned long long)cycle_);
  va_list arguments;
  va_start(arguments, format);
  std::vfprintf(stderr, format, arguments);
  va_end(arguments);
  std::fputc('\n', stderr);
}

bool parse(int argc, char **argv, Options &options) {
  for (int i = 1; i < argc; i++) {
    std::string key = argv[i];
    if (key.rfind("+", 0) == 0) continue;
    if (key == "--policy-changes") {
      options.policy_changes = true;
      continue;
    }
    if (key == "--partition") {
      options.partition = true;
      continue;
    }
    if (key == "--refetch-straddle") {
      options.refetch_straddle = true;
      continue;
    }
    if (key == "--verbose") {
      options.verbose = true;
      continue;
    }
    if (key == "--skip-history") {
      options.skip_history = true;
      continue;
    }
    if (key == "--keep-going") {
      options.keep_going = true;
      continue;
    }
    if (key == "--partial") {
      options.partial = true;
      continue;
    }
    if (key == "--strict-reset") {
      options.strict_reset = true;
      continue;
    }
    if (key == "--fresh-owner") {
      options.fresh_owner = true;
      continue;
    }
    if (i + 1 >= argc) return false;
    std::string value = argv[++i];
    if (key == "--name") options.name = value;
    else if (key == "--elf") options.elf = value;
    else if (key == "--trace") options.trace = value;
    else if (key == "--seed") options.seed = std::stoull(value);
    else if (key == "--ftq") options.ftq_entries = std::stoul(value);
    else if (key == "--ras") options.ras_entries = std::stoul(value);
    else if (key == "--btb") options.btb_entries = std::stoul(value);
    else if (key == "--ways") options.cache_ways = std::stoul(value);
    else if (key == "--max-cycles") options.max_cycles = std::stoull(value);
    else if (key == "--watchdog") options.watchdog = std::stoull(value);
    else if (key == "--stall") options.stall = std::stoul(value);
    else if (key == "--resolve-delay") options.resolve_delay = std::stoul(value);
    else if (key == "--commit-delay") options.commit_delay = std::stoul(value);
    else if (key == "--refetch") options.refetch = std::stoul(value);
    else if (key == "--apb-changes") options.apb_changes = std::stoul(value);
    else if (key == "--axi-errors") options.axi_errors = std::stoul(value);
    else if (key == "--walk-faults") options.walk_faults = std::stoul(value);
    else if (key == "--l2-latency") {
      size_t comma = value.find(',');
      options.l2_min = std::stoul(value.substr(0, comma));
      options.l2_max = std::stoul(value.substr(comma + 1));
    } else if (key == "--walk-latency") {
      size_t comma = value.find(',');
      options.walk_min = std::stoul(value.substr(0, comma));
      options.walk_max = std::stoul(value.substr(comma + 1));
    } else if (key == "--age-test") options.age_test = std::stoul(value);
    else if (key == "--commit-hold") options.commit_hold = std::stoul(value);
    else if (key == "--coverage-file") options.coverage_file = value;
    else if (key == "--reset-at") options.resets.push_back(std::stoull(value));
    else if (key == "--measure") options.measure = value;
    else if (key == "--target") options.target = std::stod(value);
    else return false;
  }
  return !options.elf.empty() && !options.trace.empty();
}

}  // namespace

int main(int argc, char **argv) {
  Options options;
  if (!parse(argc, argv, options)) {
    std::printf("FAIL %s: bad arguments\n", options.name.c_str());
    return 2;
  }
  Testbench testbench(options);
  return testbench.run();
}
