// Unit testbench for gm_ghm. The reference model below keeps the history as a plain bit
// list and computes every fold from it directly, and keeps the training queue as a list of
// records with one pending flag per table.

#include <cctype>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <fstream>
#include <map>
#include <memory>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "Vgm_ghm.h"
#include "Vgm_ghm___024root.h"
#include "verilated.h"

namespace {

using Root = Vgm_ghm___024root;

#ifndef GM_FTQ_ENTRIES
#define GM_FTQ_ENTRIES 32
#endif

// shared definitions, evaluated from the include files at start-up
int kTrW = 0;
int kFoldIdxW = 0;
int kFoldTag1W = 0;
int kFoldTag2W = 0;
int kFoldW = 0;
int kPathW = 0;
int kFtqEntries = GM_FTQ_ENTRIES;
int kTrWords = 0;

// integer localparams of the include files: sums and products of numbers and earlier names
class Defs {
 public:
  bool load(const std::string& folder, const std::string& file) {
    std::ifstream in(folder + "/" + file);
    if (!in) {
      std::printf("cannot read %s/%s\n", folder.c_str(), file.c_str());
      return false;
    }
    std::string line;
    while (std::getline(in, line)) {
      size_t include = line.find("`include \"");
      if (include != std::string::npos) {
        size_t start = include + 10;
        std::string name = line.substr(start, line.find('"', start) - start);
        if (!load(folder, name)) {
          return false;
        }
        continue;
      }
      std::istringstream words(line);
      std::string keyword, type, name, equals;
      if (!(words >> keyword >> type >> name >> equals) || keyword != "localparam" ||
          type != "integer" || equals != "=") {
        continue;
      }
      std::string expr;
      std::getline(words, expr, ';');
      text_ = expr;
      pos_ = 0;
      values_[name] = sum();
    }
    return true;
  }

  long get(const std::string& name) const {
    auto it = values_.find(name);
    if (it == values_.end()) {
      std::printf("missing definition %s\n", name.c_str());
      std::exit(1);
    }
    return it->second;
  }

 private:
  void skip() {
    while (pos_ < text_.size() && std::isspace(static_cast<unsigned char>(text_[pos_]))) {
      ++pos_;
    }
  }

  long atom() {
    skip();
    size_t start = pos_;
    while (pos_ < text_.size() &&
           (std::isalnum(static_cast<unsigned char>(text_[pos_])) || text_[pos_] == '_')) {
      ++pos_;
    }
    std::string word = text_.substr(start, pos_ - start);
    if (!word.empty() && std::isdigit(static_cast<unsigned char>(word[0]))) {
      return std::stol(word);
    }
    return get(word);
  }

  long product() {
    long value = atom();
    skip();
    while (pos_ < text_.size() && text_[pos_] == '*') {
      ++pos_;
      value *= atom();
      skip();
    }
    return value;
  }

  long sum() {
    long value = product();
    skip();
    while (pos_ < text_.size() && text_[pos_] == '+') {
      ++pos_;
      value += product();
      skip();
    }
    return value;
  }

  std::map<std::string, long> values_;
  std::string text_;
  size_t pos_ = 0;
};

bool load_definitions(const std::string& folder) {
  Defs defs;
  if (!defs.load(folder, "gm_defs.vh")) {
    return false;
  }
  kTrW = static_cast<int>(defs.get("GM_TR_W"));
  kFoldIdxW = static_cast<int>(defs.get("GM_FOLD_IDX_W"));
  kFoldTag1W = static_cast<int>(defs.get("GM_FOLD_TAG1_W"));
  kFoldTag2W = static_cast<int>(defs.get("GM_FOLD_TAG2_W"));
  kFoldW = kFoldIdxW + kFoldTag1W + kFoldTag2W;
  kPathW = static_cast<int>(defs.get("GM_PATH_W"));
  kTrWords = (kTrW + 31) / 32;
  return true;
}
constexpr int kTables = 5;
constexpr int kQueueDepth = 16;
// cycles the oldest record may wait before the queue asks for a stolen cycle
constexpr int kWaitLimit = 31;
constexpr int kHistLength[4] = {4, 32, 128, 512};
// share of early restarts whose next block advances in the repair cycle
constexpr double kRepairAdvance = 0.6;

// redirect kinds and flush bits
constexpr int kRdrSerial = 0;
constexpr int kRdrMispred = 1;
constexpr int kRdrRefetch = 2;
constexpr int kRdrMisfetch = 3;
constexpr int kFlBim = 0;
constexpr int kFlTage = 1;
constexpr int kFlBtb = 2;
constexpr int kFlIjp = 3;
constexpr int kFlRas = 4;
constexpr int kFlDip = 5;
constexpr int kFlHist = 8;
constexpr int kFlLp = 9;

// slot-1 contents of a block
constexpr int kSlotNone = 0;
constexpr int kSlotCond = 1;
constexpr int kSlotOther = 2;

struct Rng {
  std::mt19937_64 gen;
  explicit Rng(uint64_t seed) : gen(seed) {}
  uint64_t bits() { return gen(); }
  uint64_t below(uint64_t n) { return n ? gen() % n : 0; }
  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(gen) < p; }
};

bool get_bit(const uint32_t* words, int bit) { return (words[bit / 32] >> (bit % 32)) & 1u; }

void set_bit(uint32_t* words, int bit, bool value) {
  if (value) {
    words[bit / 32] |= 1u << (bit % 32);
  } else {
    words[bit / 32] &= ~(1u << (bit % 32));
  }
}

uint64_t get_field(const uint32_t* words, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; ++i) {
    value |= static_cast<uint64_t>(get_bit(words, lsb + i)) << i;
  }
  return value;
}

// history reference
struct History {
  std::vector<uint8_t> bits;  // oldest first
  uint32_t count = 0;
  uint32_t path = 0;

  void clear() {
    bits.clear();
    count = 0;
    path = 0;
  }

  void insert(int bit) {
    bits.push_back(static_cast<uint8_t>(bit & 1));
    if (bits.size() > 4096) {
      bits.erase(bits.begin(), bits.begin() + 2048);
    }
    if (count != 0xffffffffu) {
      ++count;
    }
  }

  int age(size_t i) const { return i < bits.size() ? bits[bits.size() - 1 - i] : 0; }

  uint64_t fold(int length, int width) const {
    uint64_t value = 0;
    for (int i = 0; i < length; ++i) {
      if (age(i)) {
        value ^= 1ull << (i % width);
      }
    }
    return value;
  }

  uint64_t newest() const {
    uint64_t value = 0;
    for (int i = 0; i < 64; ++i) {
      value |= static_cast<uint64_t>(age(i)) << i;
    }
    return value;
  }

  void shift_path(uint64_t pc) {
    uint32_t bits_in = static_cast<uint32_t>(((pc >> 1) ^ (pc >> 3) ^ (pc >> 5) ^ (pc >> 7) ^ (pc >> 9)) & 3u);
    path = ((path << 2) | bits_in) & ((1u << kPathW) - 1u);
  }
};

struct Block {
  bool slot0 = false;   // conditional branch in slot 0
  bool taken0 = false;  // its outcome on this path
  int slot1 = kSlotNone;
  bool taken1 = false;
  uint64_t pc = 0;
};

std::vector<int> block_bits(const Block& block) {
  std::vector<int> bits;
  if (block.slot0) {
    bits.push_back(block.taken0);
    if (block.taken0) {
      return bits;
    }
  }
  if (block.slot1 == kSlotCond) {
    bits.push_back(block.taken1);
  }
  return bits;
}

Block random_block(Rng& rng, uint64_t pc) {
  Block block;
  block.pc = pc;
  block.slot0 = rng.chance(0.5);
  block.taken0 = rng.chance(0.4);
  int pick = static_cast<int>(rng.below(3));
  block.slot1 = pick;
  block.taken1 = rng.chance(0.5);
  return block;
}

struct Entry {
  History before;
  uint32_t path_after = 0;
  Block block;
};

struct Record {
  uint64_t id;
  std::vector<uint32_t> data;
  unsigned pending;  // one bit per table
};

struct Knobs {
  const char* name;
  uint64_t cycles;
  double adv;
  double redirect;
  double back_to_back;
  double clear;
  double enqueue;
  double both_lanes;
  double ready[kTables];
  double flush;
  double policy;
  double reset;
  bool slow_phases;
  bool flush_full;  // flushes and a policy change against a full queue, every 200 cycles
};

const Knobs kScenarios[] = {
    {"hist_basic", 20000, 0.8, 0.0, 0.0, 0.0, 0.3, 0.3, {0.9, 0.9, 0.9, 0.9, 0.9}, 0.0, 0.0, 0.0, false, false},
    {"hist_redirect", 30000, 0.75, 0.08, 0.3, 0.0, 0.4, 0.4, {0.8, 0.7, 0.9, 0.6, 0.85}, 0.0, 0.0, 0.0,
     false, false},
    {"hist_clear", 30000, 0.7, 0.06, 0.2, 0.004, 0.4, 0.4, {0.8, 0.7, 0.9, 0.6, 0.85}, 0.0, 0.0, 0.0,
     false, false},
    {"queue_flow", 30000, 0.6, 0.03, 0.1, 0.0, 0.4, 0.3, {0.95, 0.9, 0.95, 0.85, 0.9}, 0.0, 0.0, 0.0,
     false, false},
    {"queue_full", 30000, 0.6, 0.03, 0.1, 0.0, 0.9, 0.8, {0.2, 0.1, 0.3, 0.05, 0.15}, 0.0, 0.0, 0.0,
     true, false},
    {"queue_flush", 30000, 0.6, 0.03, 0.1, 0.001, 0.8, 0.6, {0.3, 0.2, 0.4, 0.1, 0.25}, 0.01, 0.005,
     0.0, true, false},
    {"queue_flush_full", 20000, 0.6, 0.03, 0.1, 0.0, 0.0, 0.0, {0.0, 0.0, 0.0, 0.0, 0.0}, 0.0, 0.0,
     0.0, false, true},
    {"mixed_reset", 40000, 0.7, 0.05, 0.2, 0.002, 0.7, 0.6, {0.4, 0.3, 0.5, 0.2, 0.35}, 0.005, 0.002,
     0.0004, true, false},
};

class Bench {
 public:
  Bench(const Knobs& knobs, uint64_t seed) : knobs_(knobs), rng_(seed) {
    context_ = std::make_unique<VerilatedContext>();
    context_->randReset(2);
    context_->randSeed(static_cast<int>(seed & 0x7fffffff));
    dut_ = std::make_unique<Vgm_ghm>(context_.get());
    entries_.resize(kFtqEntries);
  }

  int run();
  void write_coverage(const std::string& file);

 private:
  void drive_idle();
  void reset_model();
  void apply_reset(int cycles);
  void check_history(const History& shown);
  void check_queue(const bool discard[kTables]);
  void fail(const char* what, uint64_t expected, uint64_t seen);
  void tick();
  int pick_slot_for_mispredict(const Block& block);

  const Knobs& knobs_;
  Rng rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vgm_ghm> dut_;
  uint64_t cycle_ = 0;
  uint64_t errors_ = 0;

  // history side
  History hist_;
  std::vector<Entry> entries_;
  std::deque<int> live_;
  int alloc_ = 0;
  int hold_ = 0;

  // queue side
  std::deque<Record> queue_;
  uint64_t next_id_ = 1;
  uint64_t drops_ = 0;
  int wait_ = 0;
  uint64_t pulses_ = 0;
  int policy_ = 0;
  int policy_prev_ = 0;
  bool flushed_prev_[kTables] = {false, false, false, false, false};

  // statistics
  uint64_t stat_adv_ = 0;
  uint64_t stat_repair_ = 0;
  uint64_t stat_repair_adv_ = 0;
  uint64_t stat_slot1_ = 0;
  uint64_t stat_register_ = 0;
  uint64_t stat_register_fault_ = 0;
  uint64_t stat_clear_ = 0;
  uint64_t stat_taken_ = 0;
  uint64_t stat_discard_ = 0;
  uint64_t stat_resets_ = 0;
};

void Bench::fail(const char* what, uint64_t expected, uint64_t seen) {
  ++errors_;
  if (errors_ <= 10) {
    std::printf("  cycle %" PRIu64 ": %s expected 0x%" PRIx64 " seen 0x%" PRIx64 "\n", cycle_, what,
                expected, seen);
  }
}

void Bench::tick() {
  context_->timeInc(1);
  dut_->clk = 1;
  dut_->eval();
  context_->timeInc(1);
  dut_->clk = 0;
  dut_->eval();
  ++cycle_;
}

void Bench::drive_idle() {
  dut_->gm_iag_adv_p0 = 0;
  dut_->gm_iag_valid_p0 = 0;
  dut_->gm_iag_entry_p0 = 0;
  dut_->gm_iag_rdr_valid = 0;
  dut_->gm_ftq_trn_valid = 0;
  dut_->gm_cfg_flush = 0;
}

void Bench::reset_model() {
  hist_.clear();
  live_.clear();
  hold_ = 0;
  queue_.clear();
  drops_ = 0;
  wait_ = 0;
  pulses_ = 0;
  policy_prev_ = 0;
  for (bool& flushed : flushed_prev_) flushed = false;
}

void Bench::apply_reset(int cycles) {
  dut_->rst_n = 0;
  dut_->eval();
  for (int i = 0; i < cycles; ++i) {
    // random traffic on the inputs must be ignored in reset
    dut_->gm_iag_adv_p0 = rng_.below(2);
    dut_->gm_iag_valid_p0 = 1;
    dut_->gm_iag_entry_p0 = 1;
    dut_->gm_iag_hist_cnt_p0 = rng_.below(3);
    dut_->gm_iag_hist_bits_p0 = rng_.below(4);
    dut_->gm_ftq_trn_valid = rng_.below(4);
    dut_->gm_iag_rdr_valid = rng_.below(2);
    dut_->eval();
    if (dut_->gm_ghm_trn_cbp_valid || dut_->gm_ghm_trn_btb_valid ||
        dut_->gm_ghm_trn_ijp_valid || dut_->gm_ghm_trn_dip_valid ||
        dut_->gm_ghm_trn_lp_valid || dut_->gm_ghm_trn_urgent || dut_->gm_ghm_trn_drop) {
      fail("training port active in reset", 0, 1);
    }
    tick();
  }
  dut_->rst_n = 1;
  reset_model();
  ++stat_resets_;
}

// the folds and the path are shown as the tables use them, so a repair shows its result in its
// own cycle; the newest bits and the count are the registered state
void Bench::check_history(const History& shown) {
  Root* root = dut_->rootp;
  const uint32_t* fold = dut_->gm_ghm_fold.data();
  for (int t = 0; t < 4; ++t) {
    int lsb = t * kFoldW;
    static const char* names[3] = {"fold idx", "fold tag1", "fold tag2"};
    int widths[3] = {kFoldIdxW, kFoldTag1W, kFoldTag2W};
    int offset = 0;
    for (int f = 0; f < 3; ++f) {
      uint64_t expected = shown.fold(kHistLength[t], widths[f]);
      uint64_t seen = get_field(fold, lsb + offset, widths[f]);
      if (expected != seen) {
        char what[64];
        std::snprintf(what, sizeof what, "table %d %s", t, names[f]);
        fail(what, expected, seen);
      }
      offset += widths[f];
    }
  }
  if (dut_->gm_ghm_path != shown.path) {
    fail("path", shown.path, dut_->gm_ghm_path);
  }
  if (root->gm_ghm__DOT__gm_ghm_obs_hist != hist_.newest()) {
    fail("newest bits", hist_.newest(), root->gm_ghm__DOT__gm_ghm_obs_hist);
  }
  if (root->gm_ghm__DOT__gm_ghm_obs_count != hist_.count) {
    fail("bit count", hist_.count, root->gm_ghm__DOT__gm_ghm_obs_count);
  }
}

void Bench::check_queue(const bool discard[kTables]) {
  const uint8_t valid[kTables] = {dut_->gm_ghm_trn_cbp_valid, dut_->gm_ghm_trn_btb_valid,
                                  dut_->gm_ghm_trn_ijp_valid, dut_->gm_ghm_trn_dip_valid,
                                  dut_->gm_ghm_trn_lp_valid};
  const uint32_t* rec[kTables] = {dut_->gm_ghm_trn_cbp_rec.data(), dut_->gm_ghm_trn_btb_rec.data(),
                                  dut_->gm_ghm_trn_ijp_rec.data(), dut_->gm_ghm_trn_dip_rec.data(),
                                  dut_->gm_ghm_trn_lp_rec.data()};
  // the accuracy run charges a drop to every consumer whose read pointer is at the head, so the
  // pointer of consumer t must be there exactly when t still holds the oldest record
  Root* root = dut_->rootp;
  uint32_t reads = root->gm_ghm__DOT__u_trnq__DOT__gm_ghm_read_t_q;
  uint32_t head = root->gm_ghm__DOT__u_trnq__DOT__gm_ghm_head_t_q;
  for (int t = 0; t < kTables; ++t) {
    bool at_head = ((reads >> (5 * t)) & 0x1f) == head;
    bool holds = queue_.empty() || (queue_.front().pending & (1u << t));
    if (at_head != holds) {
      char what[64];
      std::snprintf(what, sizeof what, "consumer %d read pointer at the head", t);
      fail(what, holds, at_head);
    }
  }
  bool urgent = queue_.size() > kQueueDepth / 2 || wait_ == kWaitLimit;
  if (dut_->gm_ghm_trn_urgent != urgent) {
    fail("urgent", urgent, dut_->gm_ghm_trn_urgent);
  }
  for (int t = 0; t < kTables; ++t) {
    const Record* front = nullptr;
    for (const Record& record : queue_) {
      if (record.pending & (1u << t)) {
        front = &record;
        break;
      }
    }
    bool expected_valid = front && !discard[t];
    if (valid[t] != expected_valid) {
      char what[64];
      std::snprintf(what, sizeof what, "table %d valid (next record %" PRIu64 ")", t,
                    front ? front->id : 0);
      fail(what, expected_valid, valid[t]);
      continue;
    }
    if (expected_valid && std::memcmp(front->data.data(), rec[t], kTrWords * 4) != 0) {
      char what[64];
      std::snprintf(what, sizeof what, "table %d record id", t);
      fail(what, front->id, get_field(rec[t], 0, 32));
    }
  }
}

void Bench::write_coverage(const std::string& file) {
#if VM_COVERAGE
  context_->coveragep()->write(file.c_str());
#else
  (void)file;
#endif
}

int Bench::pick_slot_for_mispredict(const Block& block) {
  bool slot0 = block.slot0;
  bool slot1 = block.slot1 != kSlotNone && (!block.slot0 || !block.taken0);
  if (slot0 && slot1) {
    return static_cast<int>(rng_.below(2));
  }
  if (slot0) {
    return 0;
  }
  if (slot1) {
    return 1;
  }
  return -1;
}

int Bench::run() {
  // start with reset released so that asserting it is an edge, as at power-up
  dut_->clk = 0;
  dut_->rst_n = 1;
  drive_idle();
  dut_->gm_cfg_policy = 0;
  dut_->eval();
  context_->timeInc(1);
  apply_reset(3);

  double ready[kTables];
  for (int t = 0; t < kTables; ++t) {
    ready[t] = knobs_.ready[t];
  }
  double enqueue = knobs_.enqueue;
  uint64_t drain_from = knobs_.cycles > 400 ? knobs_.cycles - 400 : 0;

  // the run ends once the queue has drained and every drop has been pulsed
  uint64_t limit = knobs_.cycles + 70000;
  while (cycle_ < knobs_.cycles ||
         (cycle_ < limit && (!queue_.empty() || pulses_ != drops_))) {
    bool draining = cycle_ >= drain_from;

    // slow and fast phases for the tables
    if (knobs_.slow_phases && cycle_ % 1500 == 0) {
      int slow = static_cast<int>(rng_.below(kTables + 2));
      for (int t = 0; t < kTables; ++t) {
        ready[t] = t == slow ? 0.02 : knobs_.ready[t];
      }
      enqueue = rng_.chance(0.2) ? 1.0 : knobs_.enqueue;
    }
    if (draining) {
      for (int t = 0; t < kTables; ++t) {
        ready[t] = 1.0;
      }
      enqueue = 0.0;
    }

    if (!draining && rng_.chance(knobs_.reset)) {
      apply_reset(1 + static_cast<int>(rng_.below(3)));
      continue;
    }

    // prediction side inputs
    dut_->gm_iag_rdr_valid = 0;
    dut_->gm_iag_rdr_kind = rng_.below(4);
    dut_->gm_iag_rdr_ftq_idx = rng_.below(kFtqEntries);
    dut_->gm_iag_rdr_slot = rng_.below(2);
    dut_->gm_iag_rdr_offset = rng_.below(16);
    dut_->gm_iag_rdr_cold = rng_.below(2);
    dut_->gm_iag_rdr_hist_cnt = rng_.below(3);
    dut_->gm_iag_rdr_hist_bits = rng_.below(4);
    dut_->gm_iag_adv_p0 = 0;
    dut_->gm_iag_valid_p0 = rng_.below(2);
    dut_->gm_iag_entry_p0 = dut_->gm_iag_valid_p0 || rng_.below(2);
    dut_->gm_iag_pc_p0 = rng_.bits() & 0x00fffffffffffffeull;
    dut_->gm_iag_ftq_idx_p0 = alloc_;
    dut_->gm_iag_hist_cnt_p0 = rng_.below(4);
    dut_->gm_iag_hist_bits_p0 = rng_.below(4);
    uint32_t flush = 0;

    bool repair = false;
    bool clear = !draining && rng_.chance(knobs_.clear);
    bool redirect_ok = hold_ == 0 || (hold_ == 1 && rng_.chance(knobs_.back_to_back));
    bool redirect = !draining && !live_.empty() && redirect_ok && rng_.chance(knobs_.redirect);
    History repair_result;
    // the block in the register holds its entry, faulting or not, and has saved no checkpoint
    bool in_register = false;
    bool register_valid = false;
    Entry register_entry;
    bool advance = false;
    Block advance_block;
    int kind = kRdrRefetch;
    // the block after the corrected one can be selected in the repair cycle
    bool early = false;

    if (redirect) {
      int pick = static_cast<int>(rng_.below(live_.size()));
      int m = live_[pick];
      in_register = rng_.chance(0.1);
      if (in_register) {
        m = alloc_;
        register_valid = rng_.chance(0.5);
        register_entry.before = hist_;
        register_entry.block.pc = dut_->gm_iag_pc_p0;
        History shifted = hist_;
        shifted.shift_path(dut_->gm_iag_pc_p0);
        register_entry.path_after = shifted.path;
        dut_->gm_iag_valid_p0 = register_valid;
        dut_->gm_iag_entry_p0 = 1;
      }
      Entry& entry = in_register ? register_entry : entries_[m];
      int kind_roll = static_cast<int>(rng_.below(100));
      kind = kind_roll < 50   ? kRdrMispred
             : kind_roll < 65 ? kRdrMisfetch
             : kind_roll < 75 ? kRdrSerial
                              : kRdrRefetch;
      // a fault block is named only by a serializing commit or a refetch
      if (in_register && kind != kRdrRefetch) {
        kind = register_valid && kind_roll < 60 ? kRdrMisfetch : kRdrSerial;
      }
      int slot = 0;
      std::vector<int> bits;
      if (kind == kRdrMispred) {
        slot = pick_slot_for_mispredict(entry.block);
        if (slot < 0) {
          kind = kRdrMisfetch;
        }
      }
      Block corrected = entry.block;
      if (kind == kRdrMispred && slot == 0) {
        corrected.taken0 = !entry.block.taken0;
        if (!corrected.taken0 && corrected.slot1 == kSlotCond) {
          corrected.taken1 = rng_.chance(0.5);
        }
        bits = block_bits(corrected);
      } else if (kind == kRdrMispred) {
        if (corrected.slot1 == kSlotCond) {
          corrected.taken1 = !entry.block.taken1;
          bits.push_back(corrected.taken1);
        }
      } else if (kind == kRdrMisfetch || kind == kRdrSerial) {
        corrected = random_block(rng_, entry.block.pc);
        bits = block_bits(corrected);
      }

      // a redirect of the block in the register never restarts early, nor does a misfetch or
      // a not-taken slot 0 with more of the block after it (a block with slot 1 empty ends at
      // slot 0)
      if (!in_register && kind == kRdrMispred) {
        early = slot == 1 || corrected.taken0 || corrected.slot1 == kSlotNone;
      } else if (!in_register && kind == kRdrSerial) {
        early = true;
      }

      dut_->gm_iag_rdr_valid = 1;
      dut_->gm_iag_rdr_kind = kind;
      dut_->gm_iag_rdr_ftq_idx = m;
      if (kind != kRdrSerial && kind != kRdrRefetch) {
        dut_->gm_iag_rdr_slot = slot;
      }
      if (kind != kRdrRefetch) {
        unsigned packed = 0;
        for (size_t i = 0; i < bits.size(); ++i) {
          packed |= static_cast<unsigned>(bits[i]) << i;
        }
        dut_->gm_iag_rdr_hist_cnt = static_cast<uint8_t>(bits.size());
        dut_->gm_iag_rdr_hist_bits = packed;

        // a serializing redirect may carry the history flush of an owner change
        if (kind == kRdrSerial && rng_.chance(0.3)) {
          clear = true;
        }
        repair = !clear;
        if (repair) {
          repair_result = entry.before;
          repair_result.path = entry.path_after;
          if (kind == kRdrMispred && slot == 1 && entry.block.slot0) {
            repair_result.insert(entry.block.taken0);
            ++stat_slot1_;
          }
          for (int bit : bits) {
            repair_result.insert(bit);
          }
          entry.block = corrected;
          while (!in_register && !live_.empty() && live_.back() != m) {
            live_.pop_back();
          }
          if (in_register) {
            entries_[m] = entry;
            live_.push_back(m);
            while (static_cast<int>(live_.size()) > kFtqEntries - 2) {
              live_.pop_front();
            }
            ++(register_valid ? stat_register_ : stat_register_fault_);
          }
          alloc_ = (m + 1) % kFtqEntries;
          ++stat_repair_;
        }
      }
    }

    if (clear) {
      flush |= 1u << kFlHist;
      live_.clear();
    }

    // training side inputs
    bool discard[kTables] = {false, false, false, false, false};
    if (!draining && rng_.chance(knobs_.flush)) {
      static const int structures[6] = {kFlBim, kFlTage, kFlBtb, kFlIjp, kFlDip, kFlLp};
      flush |= 1u << structures[rng_.below(6)];
      if (rng_.chance(0.3)) {
        flush |= 1u << structures[rng_.below(6)];
      }
    }
    if (!draining && rng_.chance(0.01)) {
      flush |= 1u << kFlRas;
    }
    if (!draining && rng_.chance(knobs_.policy)) {
      policy_ ^= 1;
    }
    int phase = static_cast<int>(cycle_ % 200);
    if (knobs_.flush_full && !draining) {
      if (phase == 40) {
        flush |= (1u << kFlBtb) | (1u << kFlDip);
      } else if (phase == 51) {
        policy_ ^= 1;
      } else if (phase == 61) {
        flush |= 1u << kFlIjp;
      } else if (phase == 45) {
        flush |= 1u << kFlTage;
      } else if (phase == 100) {
        flush |= 1u << kFlBtb;
      } else if (phase == 70) {
        flush |= 1u << kFlLp;
      } else if (phase == 125) {
        flush |= 1u << kFlLp;
      }
    }
    dut_->gm_cfg_policy = policy_;
    dut_->gm_cfg_flush = flush;
    bool policy_change = policy_ != policy_prev_;
    discard[0] = (flush >> kFlBim & 1) || (flush >> kFlTage & 1) || policy_change;
    discard[1] = (flush >> kFlBtb & 1) || policy_change;
    discard[2] = flush >> kFlIjp & 1;
    discard[3] = (flush >> kFlDip & 1) || policy_change;
    discard[4] = (flush >> kFlLp & 1) || policy_change;
    // records reaching the queue in the cycle after a flush were committed with its
    // serializing commit, so they are discarded too
    bool flushed_now[kTables];
    for (int t = 0; t < kTables; ++t) {
      flushed_now[t] = discard[t];
      discard[t] = discard[t] || flushed_prev_[t];
    }

    // the next block of an early restart advances in the repair cycle, its bits going in on
    // top of the repaired history
    if (repair) {
      advance = early && (kind != kRdrSerial || (flush == 0 && !policy_change)) &&
                rng_.chance(kRepairAdvance);
    } else if (!clear) {
      advance = rng_.chance(knobs_.adv);
    }
    if (advance) {
      advance_block = random_block(rng_, rng_.bits() & 0x00fffffffffffffeull);
      std::vector<int> bits = block_bits(advance_block);
      unsigned packed = 0;
      for (size_t i = 0; i < bits.size(); ++i) {
        packed |= static_cast<unsigned>(bits[i]) << i;
      }
      dut_->gm_iag_adv_p0 = 1;
      dut_->gm_iag_valid_p0 = 1;
      dut_->gm_iag_entry_p0 = 1;
      dut_->gm_iag_pc_p0 = advance_block.pc;
      dut_->gm_iag_ftq_idx_p0 = alloc_;
      dut_->gm_iag_hist_cnt_p0 = static_cast<uint8_t>(bits.size());
      dut_->gm_iag_hist_bits_p0 = packed;
    }

    unsigned lanes = 0;
    if (rng_.chance(enqueue)) {
      lanes = rng_.chance(knobs_.both_lanes) ? 3u : (rng_.chance(0.8) ? 1u : 2u);
    }
    if (knobs_.flush_full && !draining && phase < 90) {
      lanes = 3u;
    }
    std::vector<uint32_t> lane_data[2];
    auto& port = dut_->gm_ftq_trn_rec;
    for (int w = 0; w < (2 * kTrW + 31) / 32; ++w) {
      port[w] = static_cast<uint32_t>(rng_.bits());
    }
    uint64_t lane_id[2] = {0, 0};
    for (int lane = 0; lane < 2; ++lane) {
      lane_data[lane].assign(kTrWords, 0);
      if (!(lanes >> lane & 1)) {
        continue;
      }
      lane_id[lane] = next_id_++;
      for (int b = 0; b < kTrW; ++b) {
        bool value = b < 32 ? ((lane_id[lane] >> b) & 1) : (rng_.bits() & 1);
        set_bit(lane_data[lane].data(), b, value);
        set_bit(port.data(), lane * kTrW + b, value);
      }
    }
    dut_->gm_ftq_trn_valid = lanes;

    bool ready_now[kTables];
    for (int t = 0; t < kTables; ++t) {
      ready_now[t] = rng_.chance(ready[t]);
      if (knobs_.flush_full && !draining) {
        ready_now[t] = phase >= 95 + 10 * t;
      }
    }
    dut_->gm_cbp_trn_ready = ready_now[0];
    dut_->gm_btb_trn_ready = ready_now[1];
    dut_->gm_ijp_trn_ready = ready_now[2];
    dut_->gm_dip_trn_ready = ready_now[3];
    dut_->gm_lp_trn_ready = ready_now[4];

    dut_->eval();
    if (repair && in_register && register_valid) {
      check_history(hist_);
    } else {
      check_history(repair ? repair_result : hist_);
    }
    check_queue(discard);
    uint8_t valid_seen[kTables] = {dut_->gm_ghm_trn_cbp_valid, dut_->gm_ghm_trn_btb_valid,
                                   dut_->gm_ghm_trn_ijp_valid, dut_->gm_ghm_trn_dip_valid,
                                   dut_->gm_ghm_trn_lp_valid};
    if (dut_->gm_ghm_trn_drop) {
      ++pulses_;
      if (pulses_ > drops_) {
        fail("drop pulses ahead of drops", drops_, pulses_);
      }
    }

    tick();

    // history model at the edge
    if (clear) {
      hist_.clear();
      ++stat_clear_;
    } else {
      if (repair) {
        hist_ = repair_result;
      }
      if (advance) {
        Entry& entry = entries_[alloc_];
        entry.before = hist_;
        entry.block = advance_block;
        hist_.shift_path(advance_block.pc);
        entry.path_after = hist_.path;
        for (int bit : block_bits(advance_block)) {
          hist_.insert(bit);
        }
        live_.push_back(alloc_);
        alloc_ = (alloc_ + 1) % kFtqEntries;
        while (static_cast<int>(live_.size()) > kFtqEntries - 2) {
          live_.pop_front();
        }
        ++stat_adv_;
        if (repair) {
          ++stat_repair_adv_;
        }
      }
    }
    if (repair) {
      hold_ = 1;
    } else if (hold_ > 0) {
      --hold_;
    }

    // queue model at the edge
    size_t size_at_start = queue_.size();
    for (int t = 0; t < kTables; ++t) {
      if (valid_seen[t] && ready_now[t] && !discard[t]) {
        for (Record& record : queue_) {
          if (record.pending & (1u << t)) {
            record.pending &= ~(1u << t);
            break;
          }
        }
        ++stat_taken_;
      }
    }
    size_t room = kQueueDepth - queue_.size();
    for (int lane = 0; lane < 2; ++lane) {
      if (!(lanes >> lane & 1)) {
        continue;
      }
      if (room > 0) {
        queue_.push_back(Record{lane_id[lane], lane_data[lane], (1u << kTables) - 1});
        --room;
      } else {
        ++drops_;
      }
    }
    for (int t = 0; t < kTables; ++t) {
      if (discard[t]) {
        for (Record& record : queue_) {
          record.pending &= ~(1u << t);
        }
        ++stat_discard_;
      }
    }
    size_t popped = 0;
    while (!queue_.empty() && queue_.front().pending == 0) {
      queue_.pop_front();
      ++popped;
    }
    if (size_at_start == 0 || popped > 0) {
      wait_ = 0;
    } else if (wait_ != kWaitLimit) {
      ++wait_;
    }
    policy_prev_ = policy_;
    for (int t = 0; t < kTables; ++t) flushed_prev_[t] = flushed_now[t];

    if (errors_ > 50) {
      break;
    }
  }

  // drop pulses are paid out after the drops, so all of them are in once the queue drains
  if (pulses_ != drops_) {
    fail("drop pulses after drain", drops_, pulses_);
  }
  if (!queue_.empty()) {
    fail("records left after drain", 0, queue_.size());
  }

  std::printf("  cycles %" PRIu64 " advances %" PRIu64 " repairs %" PRIu64 " slot1 %" PRIu64
              " in register %" PRIu64 " (faulting %" PRIu64 ") clears %" PRIu64 " handed %" PRIu64
              " discards %" PRIu64 " drops %" PRIu64 " resets %" PRIu64 "\n",
              cycle_, stat_adv_, stat_repair_, stat_slot1_, stat_register_ + stat_register_fault_,
              stat_register_fault_,
              stat_clear_, stat_taken_, stat_discard_, drops_, stat_resets_);
  std::printf("  repairs with an advance %" PRIu64 "\n", stat_repair_adv_);
  dut_->final();
  return errors_ == 0 ? 0 : 1;
}

}  // namespace

int main(int argc, char** argv) {
  std::string scenario = "hist_basic";
  std::string defs = "rtl/include";
  std::string coverage;
  uint64_t seed = 1;
  for (int i = 1; i < argc; ++i) {
    if (!std::strcmp(argv[i], "--scenario") && i + 1 < argc) {
      scenario = argv[++i];
    } else if (!std::strcmp(argv[i], "--coverage") && i + 1 < argc) {
      coverage = argv[++i];
    } else if (!std::strcmp(argv[i], "--defs") && i + 1 < argc) {
      defs = argv[++i];
    } else if (!std::strcmp(argv[i], "--seed") && i + 1 < argc) {
      seed = std::strtoull(argv[++i], nullptr, 0);
    } else if (!std::strcmp(argv[i], "--list")) {
      for (const Knobs& knobs : kScenarios) {
        std::printf("%s\n", knobs.name);
      }
      return 0;
    }
  }
  if (!load_definitions(defs)) {
    std::printf("FAIL %s: no shared definitions\n", scenario.c_str());
    return 1;
  }
  for (const Knobs& knobs : kScenarios) {
    if (scenario == knobs.name) {
      Bench bench(knobs, seed);
      std::printf("%s seed %" PRIu64 " ftq %d\n", knobs.name, seed, kFtqEntries);
      int result = bench.run();
      if (!coverage.empty()) {
        bench.write_coverage(coverage);
      }
      std::printf("%s %s\n", result == 0 ? "PASS" : "FAIL", knobs.name);
      return result;
    }
  }
  std::printf("FAIL unknown scenario %s\n", scenario.c_str());
  return 1;
}
