#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "Vgm_ifu.h"
#include "cbp/gm_cbp_model.h"
#include "gm_image.h"
#include "gm_refmodel.h"
#include "gm_rv.h"
#include "gm_tb_loop.h"
#include "gm_tb_ports.h"
#include "gm_tb_signals.h"
#include "verilated.h"

namespace gm {

int run_directed(int argc, char **argv);

namespace {

constexpr unsigned kLanes = 8;
constexpr uint32_t kNop = 0x00000013;
constexpr uint16_t kCompressedNop = 0x0001;
constexpr uint32_t kMret = 0x30200073;
constexpr unsigned kCauseAccess = 1;
constexpr unsigned kCausePage = 12;
constexpr unsigned kSatpBare = 0;
constexpr unsigned kSatpSv39 = 8;
constexpr unsigned kSatpSv48 = 9;
constexpr uint64_t kVpnMask = (1ull << 36) - 1;

// c.j, and c.beqz x8, whose register the directed cases take as zero
uint16_t encode_compressed_jump(int64_t offset) {
  uint64_t imm = uint64_t(offset);
  return uint16_t(0x5u << 13 | ((imm >> 11) & 1) << 12 | ((imm >> 4) & 1) << 11 | ((imm >> 8) & 3) << 9 |
                  ((imm >> 10) & 1) << 8 | ((imm >> 6) & 1) << 7 | ((imm >> 7) & 1) << 6 | ((imm >> 1) & 7) << 3 |
                  ((imm >> 5) & 1) << 2 | 0x1);
}

uint16_t encode_compressed_branch(int64_t offset) {
  uint64_t imm = uint64_t(offset);
  return uint16_t(0x6u << 13 | ((imm >> 8) & 1) << 12 | ((imm >> 3) & 3) << 10 | ((imm >> 6) & 3) << 5 |
                  ((imm >> 1) & 3) << 3 | ((imm >> 5) & 1) << 2 | 0x1);
}

// beq x0, x0 and c.beqz are taken, bne x0, x0 and c.bnez are not
bool branch_taken(uint32_t bits) {
  if (insn_length(bits) == 2) return ((bits >> 13) & 7) == 6;
  return ((bits >> 12) & 7) == 0;
}

// jalr x0, 0(x6): an indirect jump whose target the case gives
constexpr uint32_t kIndirectJump = (6u << 15) | 0x67;

struct Leaf {
  uint64_t ppn = 0;
  bool user = false;
};

struct FetchMode {
  unsigned priv = 3;
  unsigned satp = kSatpBare;
  unsigned asid = 0;
  bool translated() const { return priv != 3 && satp != kSatpBare; }
};

struct Fault {
  bool fault = false;
  unsigned cause = 0;
  uint64_t tval = 0;
};

struct Block {
  unsigned ftq_idx = 0;
  std::vector<unsigned> offsets;
  bool complete = false;
  uint64_t complete_cycle = 0;
  unsigned unresolved = 0;
  uint64_t start = 0;
  // conditional directions on the path, oldest first
  std::vector<uint8_t> outcomes;
  // only a fault lane
  bool fault = false;
  // entry skipped under a straddling instruction, start unknown
  bool skipped = false;
};

// conditional predictor lookups of committed blocks against the model
// A fault block never advances, so the tables skip it. It takes no position in the block sequence
// and adds no history.
class LookupCheck {
 public:
  bool setup(std::string &error);
  void committed(const Block &block, bool record);
  void fault_restart() {
    restarts_++;
    since_fault_ = 0;
  }
  void sample();
  std::string failure() const { return failure_; }
  std::string summary() const;
  unsigned restarts() const { return restarts_; }
  unsigned compared_after(unsigned position) const { return after_fault_[position]; }
  void fail(const std::string &reason, uint64_t cycle) {
    if (failure_.empty()) failure_ = "cycle " + std::to_string(cycle) + ": " + reason;
  }
  void set_cycle(uint64_t cycle) { cycle_ = cycle; }

 private:
  struct Pending {
    uint64_t start = 0;
    uint64_t position = 0;
    int since_fault = -1;
    bool known = false;
    CbpMeta meta;
  };

  Layout layout_;
  Probe valid_, ready_;
  WideProbe record_;
  CbpModel model_;
  CbpConfig config_;
  std::vector<uint64_t> starts_;
  std::vector<std::array<CbpFold, kTables>> folds_;
  std::deque<uint8_t> history_;
  std::deque<Pending> pending_;
  std::string failure_;
  uint64_t cycle_ = 0;
  int since_fault_ = -1;
  unsigned restarts_ = 0;
  uint64_t compared_ = 0;
  uint64_t invalid_ = 0;
  uint64_t dropped_ = 0;
  unsigned after_fault_[4] = {};
};

bool LookupCheck::setup(std::string &error) {
  if (!layout_.load(error)) return false;
  valid_ = Probe("TOP.gm_ifu.gm_ghm_trn_cbp_valid");
  ready_ = Probe("TOP.gm_ifu.gm_cbp_trn_ready");
  record_ = WideProbe("TOP.gm_ifu.gm_ghm_trn_cbp_rec");
  if (!valid_.found() || !ready_.found() || !record_.found()) {
    error = "the training record of the conditional predictor cannot be read";
    return false;
  }
  layout_("GM_TR_PC_LSB");
  layout_("GM_TR_CBPM_LSB");
  unsigned meta_width = layout_("GM_CBP_META_W");
  unsigned width = layout_("GM_TR_W");
  if (!layout_.missing().empty()) {
    error = "the include files give no value for" + layout_.missing();
    return false;
  }
  if (meta_width != unsigned(kMetaW) || record_.width() != width) {
    error = "the record layout differs from the model of the conditional predictor";
    return false;
  }
  return true;
}

void LookupCheck::committed(const Block &block, bool record) {
  if (block.skipped) {
    fail("an entry skipped under a straddling instruction leaves the block sequence unknown", cycle_);
    return;
  }
  Pending entry;
  entry.start = block.start;
  entry.position = starts_.size();
  entry.since_fault = since_fault_;
  starts_.push_back(block.start);
  folds_.push_back(cbp_fold_history(history_, true));
  size_t k = starts_.size() - 1;
  if (k >= 4) {
    const uint64_t flying[4] = {starts_[k - 3], starts_[k - 2], starts_[k - 1], starts_[k]};
    entry.meta = model_.predict(starts_[k - 4], folds_[k - 4], flying, config_);
    entry.known = true;
  }
  for (uint8_t taken : block.outcomes) history_.push_front(taken);
  while (history_.size() > 600) history_.pop_back();
  if (since_fault_ >= 0) since_fault_++;
  if (record) pending_.push_back(entry);
}

void LookupCheck::sample() {
  if (!valid_.read() || !ready_.read()) return;
  std::vector<uint32_t> words;
  record_.read(words);
  uint64_t pc = field_of(words, layout_("GM_TR_PC_LSB"), 56);
  while (!pending_.empty() && pending_.front().start != pc) {
    pending_.pop_front();
    dropped_++;
  }
  char text[400];
  if (pending_.empty()) {
    std::snprintf(text, sizeof text, "training record of block %llx matches no committed block",
                  (unsigned long long)pc);
    fail(text, cycle_);
    return;
  }
  Pending entry = pending_.front();
  pending_.pop_front();
  std::vector<uint32_t> meta_words(kMetaWords, 0);
  unsigned low = layout_("GM_TR_CBPM_LSB");
  for (int bit = 0; bit < kMetaW; bit++)
    if (field_of(words, low + unsigned(bit), 1)) meta_words[bit / 32] |= 1u << (bit % 32);
  CbpMeta seen = CbpMeta::unpack(meta_words.data());
  if (!seen.valid || !entry.known) {
    invalid_++;
    return;
  }
  const CbpMeta &want = entry.meta;
  std::string where;
  for (int t = 0; t < kTables; t++) {
    if (seen.t[t].row != want.t[t].row || seen.t[t].col != want.t[t].col || seen.t[t].tag != want.t[t].tag) {
      std::snprintf(text, sizeof text, "table %d row %u column %u tag %03x, model row %u column %u tag %03x", t,
                    seen.t[t].row, seen.t[t].col, seen.t[t].tag, want.t[t].row, want.t[t].col, want.t[t].tag);
      where = text;
      break;
    }
  }
  if (where.empty() && (seen.brow != want.brow || seen.bcol != want.bcol)) {
    std::snprintf(text, sizeof text, "bimodal row %u column %u, model row %u column %u", seen.brow, seen.bcol,
                  want.brow, want.bcol);
    where = text;
  }
  if (!where.empty()) {
    std::string after = entry.since_fault < 0 ? "before any fault block"
                                              : std::to_string(entry.since_fault) + " blocks after fault block " +
                                                    std::to_string(restarts_);
    std::snprintf(text, sizeof text, "lookup of block %llx (block %llu, %s): %s", (unsigned long long)pc,
                  (unsigned long long)entry.position, after.c_str(), where.c_str());
    fail(text, cycle_);
    return;
  }
  compared_++;
  if (entry.since_fault >= 0 && entry.since_fault < 4) after_fault_[entry.since_fault]++;
}

std::string LookupCheck::summary() const {
  char text[300];
  std::snprintf(text, sizeof text,
                "%llu lookups equal to the model, %llu records without a lookup, %llu records dropped, %u fault "
                "blocks, lookups compared at the first four blocks after them %u %u %u %u",
                (unsigned long long)compared_, (unsigned long long)invalid_, (unsigned long long)dropped_, restarts_,
                after_fault_[0], after_fault_[1], after_fault_[2], after_fault_[3]);
  return text;
}

struct Resolve {
  uint64_t due = 0;
  unsigned ftq_idx = 0;
  unsigned offset = 0;
  unsigned slot = 0;
  unsigned kind = 0;
  bool taken = false;
  uint64_t target = 0;
  // position of the stream that the redirect restarts, and whether it is the program's own
  uint64_t resume_pc = 0;
  bool resume_on_path = true;
  bool counted = true;
};

struct Trap {
  bool active = false;
  bool presented = false;
  uint64_t due = 0;
  unsigned ftq_idx = 0;
  unsigned offset = 0;
  uint64_t restart = 0;
  FetchMode mode;
};

class Harness;

// one directed case: memory, the start, and what the back end does at chosen lanes
class Case {
 public:
  virtual ~Case() = default;
  virtual void setup(Harness &h) = 0;
  // an on-path instruction lane, before the default handling; true when the case handled it
  virtual bool instruction(Harness &h, const Lane &lane) {
    (void)h;
    (void)lane;
    return false;
  }
  // an on-path fault lane that matched the program's own fault
  virtual void fault(Harness &h, const Lane &lane) = 0;
  // a lane of a stream the case redirected to off the program's path
  virtual void off_path(Harness &h, const Lane &lane) {
    (void)h;
    (void)lane;
  }
  virtual void cycle(Harness &h) { (void)h; }
  // after the run, before the verdict
  virtual void finish(Harness &h) { (void)h; }
};

class Harness {
 public:
  Harness(const std::string &name, unsigned ftq_entries, const std::string &coverage)
      : name_(name), ftq_entries_(ftq_entries), coverage_(coverage), context_(new VerilatedContext) {
    context_->randReset(2);
    context_->fatalOnError(false);
    context_->randSeed(1);
    dut_.reset(new Vgm_ifu(context_.get(), "TOP"));
    while ((1u << idx_width_) < ftq_entries) idx_width_++;
  }
  ~Harness() { dut_->final(); }

  // program and translation
  Image memory;
  std::map<uint64_t, Leaf> pages;
  FetchMode mode;
  uint64_t reset_pc = 0x80000000ull;
  std::map<uint64_t, uint64_t> indirect_targets;
  uint64_t max_cycles = 6000;
  bool done = false;
  // no block commits until the next refetch is presented, so the refetch may name any of them
  bool hold_commits = false;
  bool check_lookups = false;
  std::unique_ptr<LookupCheck> lookups;
  // appended to the verdict of a passing case
  std::string report;

  void put32(uint64_t address, uint32_t bits) {
    memory.write16(address, uint16_t(bits));
    memory.write16(address + 2, uint16_t(bits >> 16));
  }
  void put16(uint64_t address, uint16_t bits) { memory.write16(address, bits); }
  void map(uint64_t virtual_address, uint64_t physical, bool user) {
    Leaf leaf;
    leaf.ppn = physical >> 12;
    leaf.user = user;
    pages[(virtual_address >> 12) & kVpnMask] = leaf;
  }

  void fail(const std::string &reason) {
    if (errors_.size() < 12) errors_.push_back("cycle " + std::to_string(cycle_) + ": " + reason);
  }
  void note(const char *format, ...) __attribute__((format(printf, 2, 3))) {
    char text[400];
    va_list args;
    va_start(args, format);
    std::vsnprintf(text, sizeof text, format, args);
    va_end(args);
    std::printf("%8llu %s\n", (unsigned long long)cycle_, text);
  }
  uint64_t cycle() const { return cycle_; }
  uint64_t arch_pc() const { return arch_pc_; }

  // back-end requests, presented after delay cycles
  // A mispredict of an on-path lane counts as its resolve, and the lanes after it leave the path
  // until the redirect is presented.
  // A held lane already counts its resolve.
  void mispredict(const Lane &lane, bool taken, uint64_t target, unsigned delay, bool on_path, uint64_t resume,
                  bool held = false) {
    Resolve request;
    request.due = cycle_ + delay;
    request.ftq_idx = lane.ftq_idx;
    request.offset = lane.offset;
    request.slot = lane.slot;
    request.kind = 1;
    request.taken = taken;
    request.target = target;
    request.resume_pc = resume;
    request.resume_on_path = on_path;
    request.counted = held || !wrong_path_;
    if (!held && !wrong_path_ && !blocks_.empty()) blocks_.back().unresolved++;
    resolves_.push_back(request);
    wrong_path_ = true;
  }
  void refetch(const Lane &lane, unsigned delay) {
    Resolve request;
    request.due = cycle_ + delay;
    request.ftq_idx = lane.ftq_idx;
    request.offset = lane.offset;
    request.slot = lane.slot;
    request.kind = 2;
    request.resume_pc = lane.pc;
    request.counted = false;
    resolves_.push_back(request);
    wrong_path_ = true;
  }
  void trap(const Lane &lane, uint64_t restart, const FetchMode &next, unsigned delay) {
    trap_ = Trap();
    trap_.active = true;
    trap_.due = cycle_ + delay;
    trap_.ftq_idx = lane.ftq_idx;
    trap_.offset = lane.offset;
    trap_.restart = restart;
    trap_.mode = next;
    wrong_path_ = true;
  }
  // the lanes after this one are off the program's path until a redirect the case presents
  void leave_path() {
    if (!blocks_.empty()) blocks_.back().unresolved++;
    wrong_path_ = true;
  }

  // the fault that the program's fetch at pc takes, from the specification's rules
  Fault fetch_fault(uint64_t pc) const {
    Fault first = translate_fault(pc);
    if (first.fault) return first;
    uint64_t physical = 0;
    translate_ok(pc, physical);
    if (insn_length(memory.read16(physical)) == 4 && ((pc + 2) >> 12) != (pc >> 12)) {
      Fault second = translate_fault(pc + 2);
      if (second.fault) {
        second.tval = (pc + 2) & ~0xfffull;
        return second;
      }
    }
    return Fault();
  }

  int run(Case &which);

 private:
  Fault translate_fault(uint64_t address) const {
    Fault result;
    result.tval = address;
    if (!mode.translated()) {
      if (address >> 56) {
        result.fault = true;
        result.cause = kCauseAccess;
      }
      return result;
    }
    unsigned bits = mode.satp == kSatpSv48 ? 48 : 39;
    int64_t shifted = int64_t(address << (64 - bits)) >> (64 - bits);
    auto found = pages.find((address >> 12) & kVpnMask);
    bool permitted = found != pages.end() && found->second.user == (mode.priv == 0);
    if (uint64_t(shifted) != address || !permitted) {
      result.fault = true;
      result.cause = kCausePage;
    }
    return result;
  }
  bool translate_ok(uint64_t address, uint64_t &physical) const {
    if (!mode.translated()) {
      physical = address;
      return true;
    }
    auto found = pages.find((address >> 12) & kVpnMask);
    if (found == pages.end()) return false;
    physical = (found->second.ppn << 12) | (address & 0xfff);
    return true;
  }
  uint32_t program_bits(uint64_t pc, unsigned &length) const {
    uint64_t low = 0;
    uint64_t high = 0;
    translate_ok(pc, low);
    uint32_t bits = memory.read16(low);
    length = insn_length(bits);
    if (length == 4) {
      translate_ok(pc + 2, high);
      bits |= uint32_t(memory.read16(high)) << 16;
    }
    return bits;
  }

  void reset();
  void drive();
  void clock();
  void accept(const Lane &lane);
  void show(const Lane &lane, const char *how);
  void on_path(Case &which, const Lane &lane);
  void start_block(const Lane &lane);
  void drive_requests();
  void drive_commits();
  void drive_trap();

  std::string name_;
  unsigned ftq_entries_;
  std::string coverage_;
  unsigned idx_width_ = 0;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vgm_ifu> dut_;
  std::vector<std::string> errors_;
  uint64_t cycle_ = 0;
  uint64_t release_ = 0;
  Case *case_ = nullptr;

  // architectural stream and the chain of predictions on the decode port
  uint64_t arch_pc_ = 0;
  bool wrong_path_ = false;
  bool discarding_ = false;
  uint64_t resume_pc_ = 0;
  bool resume_on_path_ = true;
  bool resume_position_ = false;
  unsigned resume_idx_ = 0;
  unsigned resume_offset_ = 0;
  bool chain_valid_ = false;
  uint64_t chain_pc_ = 0;
  bool faulted_ = false;
  std::deque<Block> blocks_;
  bool have_last_ = false;
  unsigned last_idx_ = 0;
  std::vector<Resolve> resolves_;
  Trap trap_;

  // memory side
  struct Burst {
    unsigned id = 0;
    uint64_t address = 0;
    uint64_t due = 0;
    unsigned beats = 0;
  };
  std::deque<Burst> bursts_;
  bool walk_pending_ = false;
  uint64_t walk_vpn_ = 0;
  uint64_t walk_due_ = 0;
};

void Harness::reset() {
  reset_block(*dut_, *context_, reset_pc, cycle_);
  release_ = cycle_ + 2;
  arch_pc_ = reset_pc;
}

void Harness::drive() {
  bool live = cycle_ >= release_;
  dut_->gm_ifu_dec_ready = live;
  dut_->gm_ifu_ar_ready = live;
  dut_->gm_ifu_ptw_req_ready = live && !walk_pending_;

  // read data: two beats per burst in request order, the critical half first
  dut_->gm_ifu_r_valid = 0;
  if (!bursts_.empty() && bursts_.front().due <= cycle_) {
    const Burst &burst = bursts_.front();
    uint64_t address = burst.beats == 0 ? burst.address : burst.address ^ 32;
    dut_->gm_ifu_r_valid = 1;
    dut_->gm_ifu_r_id = burst.id;
    dut_->gm_ifu_r_resp = 0;
    dut_->gm_ifu_r_last = burst.beats == 1;
    dut_->gm_ifu_r_user = 0;
    for (unsigned byte = 0; byte < 32; byte++) set_bits(dut_->gm_ifu_r_data, 8 * byte, 8, memory.read8(address + byte));
  }

  // walks
  dut_->gm_ifu_ptw_resp_valid = 0;
  if (walk_pending_ && walk_due_ <= cycle_) {
    walk_pending_ = false;
    auto found = pages.find(walk_vpn_);
    dut_->gm_ifu_ptw_resp_valid = 1;
    dut_->gm_ifu_ptw_resp_page_fault = found == pages.end();
    dut_->gm_ifu_ptw_resp_access_fault = 0;
    dut_->gm_ifu_ptw_resp_level = 0;
    dut_->gm_ifu_ptw_resp_ppn = found == pages.end() ? 0 : found->second.ppn;
    // {G, U, X, A}
    dut_->gm_ifu_ptw_resp_perm = (found != pages.end() && found->second.user ? 4 : 0) | 2 | 1;
  }

  dut_->gm_ifu_res_valid = 0;
  dut_->gm_ifu_cmt_valid = 0;
  dut_->gm_ifu_ser_valid = 0;
  if (!live) return;
  // a block commits in a cycle after its last resolve
  drive_commits();
  drive_trap();
  if (!dut_->gm_ifu_ser_valid) drive_requests();
}

void Harness::drive_requests() {
  unsigned lane = 0;
  for (size_t i = 0; i < resolves_.size() && lane < 2;) {
    Resolve &request = resolves_[i];
    if (request.due > cycle_) {
      i++;
      continue;
    }
    set_bits(dut_->gm_ifu_res_ftq_idx, lane * idx_width_, idx_width_, request.ftq_idx);
    set_bits(dut_->gm_ifu_res_offset, lane * 4, 4, request.offset);
    set_bits(dut_->gm_ifu_res_slot, lane, 1, request.slot);
    set_bits(dut_->gm_ifu_res_kind, lane * 2, 2, request.kind);
    set_bits(dut_->gm_ifu_res_taken, lane, 1, request.taken);
    set_bits(dut_->gm_ifu_res_target, lane * 64, 64, request.target);
    dut_->gm_ifu_res_valid |= 1u << lane;
    lane++;
    if (request.counted) {
      for (Block &block : blocks_)
        if (block.ftq_idx == request.ftq_idx && block.unresolved) {
          block.unresolved--;
          break;
        }
    }
    if (request.kind == 2) hold_commits = false;
    if (request.kind != 0) {
      const char *kind = request.kind == 1 ? "mispredict" : "refetch";
      note("%s of entry %u offset %u presented, taken %d target %llx", kind, request.ftq_idx, request.offset,
           request.taken, (unsigned long long)request.target);
      discarding_ = true;
      chain_valid_ = false;
      faulted_ = false;
      resume_pc_ = request.resume_pc;
      resume_on_path_ = request.resume_on_path;
      resume_position_ = request.kind == 2;
      resume_idx_ = request.ftq_idx;
      resume_offset_ = request.offset;
      // the redirected stream replaces every block from the redirect point on
      if (request.kind == 2) {
        for (size_t b = 0; b < blocks_.size(); b++) {
          if (blocks_[b].ftq_idx != request.ftq_idx) continue;
          std::vector<unsigned> kept;
          for (unsigned offset : blocks_[b].offsets)
            if (offset < request.offset) kept.push_back(offset);
          blocks_[b].offsets = kept;
          blocks_[b].complete = false;
          blocks_.resize(b + 1);
          if (kept.empty()) blocks_.pop_back();
          break;
        }
        last_idx_ = blocks_.empty() ? (request.ftq_idx + ftq_entries_ - 1) % ftq_entries_ : blocks_.back().ftq_idx;
        have_last_ = true;
      }
    }
    resolves_.erase(resolves_.begin() + i);
  }
}

void Harness::drive_commits() {
  unsigned lane = 0;
  while (lane < 2 && !blocks_.empty() && !hold_commits) {
    Block &block = blocks_.front();
    if (!block.complete || block.unresolved || cycle_ < block.complete_cycle + 2) break;
    if (trap_.active && block.ftq_idx == trap_.ftq_idx) break;
    set_bits(dut_->gm_ifu_cmt_ftq_idx, lane * idx_width_, idx_width_, block.ftq_idx);
    set_bits(dut_->gm_ifu_cmt_count, lane * 5, 5, block.offsets.size());
    dut_->gm_ifu_cmt_valid |= 1u << lane;
    if (lookups) lookups->committed(block, true);
    blocks_.pop_front();
    lane++;
  }
}

void Harness::drive_trap() {
  if (!trap_.active || trap_.presented || trap_.due > cycle_) return;
  if (blocks_.empty() || blocks_.front().ftq_idx != trap_.ftq_idx || blocks_.front().unresolved) return;
  dut_->gm_ifu_ser_valid = 1;
  dut_->gm_ifu_ser_ftq_idx = trap_.ftq_idx;
  dut_->gm_ifu_ser_offset = trap_.offset;
  dut_->gm_ifu_ser_pc = trap_.restart;
  dut_->gm_ifu_ser_priv = trap_.mode.priv;
  dut_->gm_ifu_ser_satp_mode = trap_.mode.satp;
  dut_->gm_ifu_ser_asid = trap_.mode.asid;
  dut_->gm_ifu_ser_cmd = 0;
  dut_->gm_ifu_ser_sfence_addr_valid = 0;
  dut_->gm_ifu_ser_sfence_asid_valid = 0;
  dut_->gm_ifu_ser_sfence_addr = 0;
  dut_->gm_ifu_ser_sfence_asid = 0;
  note("serializing commit of entry %u offset %u presented, restart %llx", trap_.ftq_idx, trap_.offset,
       (unsigned long long)trap_.restart);
  trap_.presented = true;
  trap_.active = false;
  if (lookups && blocks_.front().fault) lookups->fault_restart();
  else if (lookups) lookups->committed(blocks_.front(), false);
  blocks_.pop_front();
  have_last_ = true;
  last_idx_ = trap_.ftq_idx;
  mode = trap_.mode;
  discarding_ = true;
  chain_valid_ = false;
  faulted_ = false;
  resume_pc_ = trap_.restart;
  resume_on_path_ = true;
  resume_position_ = false;
}

void Harness::start_block(const Lane &lane) {
  if (!blocks_.empty() && blocks_.back().ftq_idx == lane.ftq_idx && !blocks_.back().complete) {
    blocks_.back().offsets.push_back(lane.offset);
    return;
  }
  if (!blocks_.empty() && !blocks_.back().complete) {
    blocks_.back().complete = true;
    blocks_.back().complete_cycle = cycle_;
  }
  // an entry skipped between two blocks held only the first half of a straddling instruction
  if (have_last_ && ((lane.ftq_idx + ftq_entries_ - last_idx_) % ftq_entries_) == 2) {
    Block empty;
    empty.ftq_idx = (last_idx_ + 1) % ftq_entries_;
    empty.skipped = true;
    empty.complete = true;
    empty.complete_cycle = cycle_;
    blocks_.push_back(empty);
  }
  Block block;
  block.ftq_idx = lane.ftq_idx;
  block.offsets.push_back(lane.offset);
  block.start = block_start_of(lane, lane.rvc ? 2 : 4);
  blocks_.push_back(block);
  have_last_ = true;
  last_idx_ = lane.ftq_idx;
}

void Harness::show(const Lane &lane, const char *how) {
  note("lane pc %llx bits %08x entry %u offset %u slot %d/%u taken %d target %llx%s%s", (unsigned long long)lane.pc,
       lane.bits, lane.ftq_idx, lane.offset, lane.slot_valid, lane.slot, lane.pred_taken,
       (unsigned long long)lane.pred_target, lane.exc ? " fault" : "", how);
  if (lane.exc) note("  cause %u tval %llx", lane.cause, (unsigned long long)lane.tval);
}

void Harness::accept(const Lane &lane) {
  if (done) return;
  char text[300];
  if (discarding_) {
    // a refetch restarts at the instruction it names, which is known by its position
    bool named = resume_position_ && lane.ftq_idx == resume_idx_ && lane.offset == resume_offset_;
    if (named && lane.pc != resume_pc_) {
      std::snprintf(text, sizeof text, "refetched entry %u offset %u delivered at %llx, expected %llx", lane.ftq_idx,
                    lane.offset, (unsigned long long)lane.pc, (unsigned long long)resume_pc_);
      fail(text);
    }
    if (lane.pc != resume_pc_ && !named) {
      show(lane, " (discarded)");
      return;
    }
    discarding_ = false;
    wrong_path_ = !resume_on_path_;
    if (resume_on_path_) arch_pc_ = resume_pc_;
  }
  show(lane, wrong_path_ ? " (off the path)" : "");
  if (faulted_) {
    std::snprintf(text, sizeof text, "lane at %llx delivered after a fault lane of the same epoch",
                  (unsigned long long)lane.pc);
    fail(text);
  }
  if (chain_valid_ && lane.pc != chain_pc_) {
    std::snprintf(text, sizeof text,
                  "lane at %llx follows a lane whose predicted next instruction is %llx in the same epoch",
                  (unsigned long long)lane.pc, (unsigned long long)chain_pc_);
    fail(text);
  }
  if (lane.exc) {
    faulted_ = true;
    chain_valid_ = false;
  } else {
    unsigned length = lane.rvc ? 2 : 4;
    if (!lane.pred_taken && lane.pred_target != lane.pc + length) {
      std::snprintf(text, sizeof text, "lane at %llx predicts fall-through to %llx, expected %llx",
                    (unsigned long long)lane.pc, (unsigned long long)lane.pred_target,
                    (unsigned long long)(lane.pc + length));
      fail(text);
    }
    chain_valid_ = true;
    chain_pc_ = lane.pred_target;
  }
  if (wrong_path_) {
    case_->off_path(*this, lane);
    return;
  }
  on_path(*case_, lane);
}

void Harness::on_path(Case &which, const Lane &lane) {
  char text[300];
  Fault expected = fetch_fault(arch_pc_);
  if (expected.fault) {
    if (!lane.exc || lane.pc != arch_pc_ || lane.cause != expected.cause || lane.tval != expected.tval) {
      std::snprintf(text, sizeof text,
                    "expected a fault lane at %llx cause %u tval %llx, got %s at %llx cause %u tval %llx",
                    (unsigned long long)arch_pc_, expected.cause, (unsigned long long)expected.tval,
                    lane.exc ? "a fault lane" : "an instruction", (unsigned long long)lane.pc, lane.cause,
                    (unsigned long long)lane.tval);
      fail(text);
      done = true;
      return;
    }
    start_block(lane);
    if (blocks_.back().offsets.size() == 1) blocks_.back().fault = true;
    which.fault(*this, lane);
    return;
  }
  unsigned length = 0;
  uint32_t bits = program_bits(arch_pc_, length);
  if (lane.exc || lane.pc != arch_pc_ || lane.bits != bits) {
    std::snprintf(text, sizeof text, "expected %08x at %llx, got %s %08x at %llx", bits, (unsigned long long)arch_pc_,
                  lane.exc ? "a fault lane" : "instruction", lane.bits, (unsigned long long)lane.pc);
    fail(text);
    done = true;
    return;
  }
  start_block(lane);
  if (which.instruction(*this, lane)) return;

  // next instruction in program order
  Insn insn = decode(bits);
  uint64_t after = lane.pc + length;
  uint64_t next = after;
  if (insn.cti == Cti::jump || insn.cti == Cti::call) next = lane.pc + uint64_t(insn.offset);
  if (insn.cti == Cti::cond && branch_taken(bits)) next = lane.pc + uint64_t(insn.offset);
  if (insn.cti == Cti::ijmp || insn.cti == Cti::icall) {
    auto found = indirect_targets.find(lane.pc);
    if (found == indirect_targets.end()) {
      fail("indirect jump without a target in the case");
      done = true;
      return;
    }
    next = found->second;
  }
  if (insn.cti == Cti::cond) blocks_.back().outcomes.push_back(next != after);
  uint64_t predicted = lane.pred_taken ? lane.pred_target : after;
  bool resolved = insn.cti == Cti::cond || insn.cti == Cti::ijmp || insn.cti == Cti::icall || insn.cti == Cti::ret;
  if (predicted != next) {
    note("mispredicted at %llx: predicted %llx, next %llx", (unsigned long long)lane.pc,
         (unsigned long long)predicted, (unsigned long long)next);
    mispredict(lane, next != after, next, 3, true, next);
    blocks_.back().complete = true;
    blocks_.back().complete_cycle = cycle_;
    return;
  }
  if (resolved) {
    Resolve request;
    request.due = cycle_ + 2;
    request.ftq_idx = lane.ftq_idx;
    request.offset = lane.offset;
    request.slot = lane.slot;
    request.taken = lane.pred_taken;
    request.target = lane.pred_taken ? lane.pred_target : 0;
    resolves_.push_back(request);
    blocks_.back().unresolved++;
  }
  arch_pc_ = next;
}

void Harness::clock() {
  dut_->clk = 0;
  dut_->eval();
  context_->timeInc(1);

  bool live = cycle_ >= release_;
  std::vector<Lane> lanes;
  uint8_t valid = dut_->gm_ifu_dec_valid;
  if (live && valid && dut_->gm_ifu_dec_ready) {
    for (unsigned lane = 0; lane < kLanes && ((valid >> lane) & 1); lane++) {
      lanes.push_back(decode_lane(*dut_, lane, idx_width_));
    }
  }
  bool ar_fire = live && dut_->gm_ifu_ar_valid && dut_->gm_ifu_ar_ready;
  unsigned ar_id = dut_->gm_ifu_ar_id;
  uint64_t ar_addr = dut_->gm_ifu_ar_addr;
  bool r_fire = dut_->gm_ifu_r_valid && dut_->gm_ifu_r_ready;
  bool walk_fire = live && dut_->gm_ifu_ptw_req_valid && dut_->gm_ifu_ptw_req_ready;
  uint64_t walk_vpn = dut_->gm_ifu_ptw_req_vpn;
  if (lookups && live) {
    lookups->set_cycle(cycle_);
    lookups->sample();
  }

  dut_->clk = 1;
  dut_->eval();
  context_->timeInc(1);

  if (ar_fire) {
    Burst burst;
    burst.id = ar_id;
    burst.address = ar_addr;
    burst.due = cycle_ + 3;
    bursts_.push_back(burst);
  }
  if (r_fire && !bursts_.empty() && ++bursts_.front().beats == 2) bursts_.pop_front();
  if (walk_fire) {
    walk_pending_ = true;
    walk_vpn_ = walk_vpn & kVpnMask;
    walk_due_ = cycle_ + 3;
  }
  for (const Lane &lane : lanes) accept(lane);
  case_->cycle(*this);
  cycle_++;
}

int Harness::run(Case &which) {
  case_ = &which;
  which.setup(*this);
  reset();
  if (check_lookups) {
    lookups.reset(new LookupCheck);
    std::string error;
    if (!lookups->setup(error)) {
      fail(error);
      lookups.reset();
    }
  }
  while (cycle_ < max_cycles && !done && errors_.empty()) {
    drive();
    clock();
    if (context_->gotError() || context_->gotFinish()) {
      fail("an assertion failed or the simulation stopped (message above)");
      break;
    }
    if (lookups && !lookups->failure().empty()) {
      errors_.push_back(lookups->failure());
      break;
    }
  }
  if (!done && errors_.empty()) fail("the case did not finish within " + std::to_string(max_cycles) + " cycles");
  if (errors_.empty()) which.finish(*this);
#if VM_COVERAGE
  context_->coveragep()->write(coverage_.c_str());
#endif
  if (errors_.empty()) {
    std::printf("PASS %s: directed case at full addresses%s\n", name_.c_str(),
                report.empty() ? "" : ("; " + report).c_str());
    return 0;
  }
  std::string reason;
  for (const std::string &error : errors_) reason += (reason.empty() ? "" : "; ") + error;
  std::printf("FAIL %s: %s\n", name_.c_str(), reason.c_str());
  return 1;
}

// nops from start up to end, 32-bit ones and a compressed one where two bytes are left
void fill(Harness &h, uint64_t start, uint64_t end) {
  uint64_t address = start;
  for (; end - address >= 4; address += 4) h.put32(address, kNop);
  if (end - address == 2) h.put16(address, kCompressedNop);
}

// an mret at reset, whose serializing commit enters the case's own mode
class ModeEntry : public Case {
 public:
  bool enter(Harness &h, const Lane &lane, uint64_t restart, unsigned priv, unsigned satp) {
    if (entered_ || lane.pc != h.reset_pc) return false;
    entered_ = true;
    FetchMode next;
    next.priv = priv;
    next.satp = satp;
    next.asid = 1;
    h.trap(lane, restart, next, 2);
    return true;
  }

 private:
  bool entered_ = false;
};

// a mispredicted indirect jump to a full address whose fault lane is refetched
class RefetchFault : public ModeEntry {
 public:
  // the refetch names the fault lane, or the jump whose corrected exit leads to it
  RefetchFault(unsigned satp, uint64_t target, bool at_jump) : satp_(satp), target_(target), at_jump_(at_jump) {}
  void setup(Harness &h) override {
    h.hold_commits = at_jump_ && satp_ == kSatpBare;
    h.put32(0x80000000ull, satp_ == kSatpBare ? kIndirectJump : kMret);
    fill(h, 0x80000004ull, 0x80000400ull);
    h.indirect_targets[0x80000000ull] = target_;
    h.map(kCode, 0x80001000ull, false);
    h.put32(0x80001000ull, kIndirectJump);
    fill(h, 0x80001004ull, 0x80002000ull);
    h.indirect_targets[kCode] = target_;
  }
  bool instruction(Harness &h, const Lane &lane) override {
    if (satp_ != kSatpBare && enter(h, lane, kCode, 1, satp_)) {
      h.hold_commits = at_jump_;
      return true;
    }
    if (h.indirect_targets.count(lane.pc)) {
      if (refetched_ && (!lane.pred_taken || lane.pred_target != target_)) {
        char text[200];
        std::snprintf(text, sizeof text, "refetched jump predicts taken %d target %llx, expected taken to %llx",
                      lane.pred_taken, (unsigned long long)lane.pred_target, (unsigned long long)target_);
        h.fail(text);
      }
      jump_ = lane;
    }
    return false;
  }
  void fault(Harness &h, const Lane &lane) override {
    if (!refetched_) {
      refetched_ = true;
      h.refetch(at_jump_ ? jump_ : lane, 3);
      return;
    }
    if (!trapped_) {
      trapped_ = true;
      FetchMode handler;
      h.trap(lane, kHandler, handler, 2);
    }
  }
  void cycle(Harness &h) override {
    if (trapped_ && h.arch_pc() >= kHandler + 0x40 && h.arch_pc() < 0x80000400ull) h.done = true;
  }

 private:
  static constexpr uint64_t kCode = 0x40400000ull;
  static constexpr uint64_t kHandler = 0x80000200ull;
  unsigned satp_;
  uint64_t target_;
  bool at_jump_;
  Lane jump_;
  bool refetched_ = false;
  bool trapped_ = false;
};

// a younger wrong-path jump resolved to a full address, then the older branch resolved taken to a
// fetchable address, then a refetch of the branch
class StaleRefetch : public Case {
 public:
  void setup(Harness &h) override {
    h.hold_commits = true;
    h.put32(0x80000000ull, kNop);
    h.put32(kBranch, encode_branch(kTarget - kBranch, true));
    h.put32(kBranch + 4, kIndirectJump);
    fill(h, kBranch + 8, kTarget);
    fill(h, kTarget, 0x80000400ull);
  }
  bool instruction(Harness &h, const Lane &lane) override {
    if (lane.pc == kBranch && !held_) {
      held_ = true;
      branch_ = lane;
      h.leave_path();
      return true;
    }
    if (lane.pc == kBranch && refetched_) {
      seen_ = true;
      if (!lane.pred_taken || lane.pred_target != kTarget) {
        char text[200];
        std::snprintf(text, sizeof text, "refetched branch predicts taken %d target %llx, expected taken to %llx",
                      lane.pred_taken, (unsigned long long)lane.pred_target, (unsigned long long)kTarget);
        h.fail(text);
      }
    }
    if (seen_ && lane.pc >= kTarget + 0x40) h.done = true;
    return false;
  }
  void off_path(Harness &h, const Lane &lane) override {
    if (lane.pc == kBranch + 4 && !jumped_) {
      jumped_ = true;
      jump_cycle_ = h.cycle();
      h.mispredict(lane, true, kFull, 1, false, kFull);
    }
  }
  void fault(Harness &h, const Lane &lane) override {
    (void)h;
    (void)lane;
  }
  void cycle(Harness &h) override {
    if (jumped_ && !older_ && h.cycle() == jump_cycle_ + 5) {
      older_ = true;
      h.mispredict(branch_, true, kTarget, 1, true, kTarget, true);
    }
    if (older_ && !refetched_ && h.cycle() == jump_cycle_ + 7) {
      refetched_ = true;
      h.refetch(branch_, 1);
    }
  }

 private:
  static constexpr uint64_t kBranch = 0x80000004ull;
  static constexpr uint64_t kTarget = 0x80000044ull;
  static constexpr uint64_t kFull = 0x02000000801a57fcull;
  bool held_ = false;
  bool jumped_ = false;
  bool older_ = false;
  bool refetched_ = false;
  bool seen_ = false;
  Lane branch_;
  uint64_t jump_cycle_ = 0;
};

// a warm loop, a serializing restart at a full address, and the trap that restarts the loop
class StaleLoop : public Case {
 public:
  void setup(Harness &h) override {
    h.put32(kLoop, kNop);
    h.put32(kLoop + 4, kNop);
    h.put32(kLoop + 8, encode_jal(-8));
    h.max_cycles = 4000;
  }
  bool instruction(Harness &h, const Lane &lane) override {
    if (!restarted_ && h.cycle() > 600 && lane.pc == kLoop) {
      restarted_ = true;
      FetchMode same;
      h.trap(lane, kFull, same, 2);
      return true;
    }
    if (trapped_ && h.cycle() > trap_cycle_ + 800) h.done = true;
    return false;
  }
  void fault(Harness &h, const Lane &lane) override {
    if (trapped_) return;
    trapped_ = true;
    trap_cycle_ = h.cycle();
    FetchMode same;
    h.trap(lane, kLoop, same, 2);
  }

 private:
  static constexpr uint64_t kLoop = 0x80000000ull;
  static constexpr uint64_t kFull = 0x01000000800000c4ull;
  bool restarted_ = false;
  bool trapped_ = false;
  uint64_t trap_cycle_ = 0;
};

// straight code that runs off the end of the address space or of the lower half
struct EndSpec {
  unsigned satp = kSatpBare;
  uint64_t start = 0;
  uint64_t end = 0;
  // the last instruction is compressed, or a 32-bit one starts at end - 2
  bool compressed_last = false;
  bool straddle = false;
  // the back end reports the last instruction as a mispredict resolved not taken
  bool not_taken = false;
  // the next page is fetchable and is run into
  bool wraps = false;
  // the fault lane is refetched once
  bool refetch = false;
};

class RunOffEnd : public ModeEntry {
 public:
  explicit RunOffEnd(const EndSpec &spec) : spec_(spec) {}
  void setup(Harness &h) override {
    uint64_t physical = spec_.satp == kSatpBare ? spec_.start : 0x80005000ull | (spec_.start & 0xfff);
    uint64_t last = spec_.end - (spec_.compressed_last ? 2 : 4);
    if (spec_.straddle) last = spec_.end - 2;
    fill(h, physical, physical + (last - spec_.start));
    if (spec_.compressed_last) {
      h.put16(physical + (last - spec_.start), kCompressedNop);
    } else if (spec_.straddle) {
      h.put16(physical + (last - spec_.start), uint16_t(kNop));
    } else {
      h.put32(physical + (last - spec_.start), kNop);
    }
    last_ = last;
    // bits that a wrapped fetch would read at physical address 0
    h.put32(0, 0x8848d473u);
    if (spec_.satp == kSatpBare) {
      h.reset_pc = spec_.start;
      return;
    }
    h.put32(0x80000000ull, kMret);
    fill(h, 0x80000004ull, 0x80000400ull);
    h.map(spec_.start, 0x80005000ull, true);
    if (spec_.wraps) {
      h.map(spec_.end, 0x80007000ull, true);
      fill(h, 0x80007000ull, 0x80007100ull);
    }
  }
  bool instruction(Harness &h, const Lane &lane) override {
    if (spec_.satp != kSatpBare && enter(h, lane, spec_.start, 0, spec_.satp)) return true;
    if (spec_.wraps && h.arch_pc() == spec_.end + 0x40) h.done = true;
    if (spec_.not_taken && lane.pc == last_) {
      h.mispredict(lane, false, 0, 3, true, lane.pc + 4);
      return true;
    }
    return false;
  }
  void fault(Harness &h, const Lane &lane) override {
    if (spec_.refetch && !refetched_) {
      refetched_ = true;
      h.refetch(lane, 3);
      return;
    }
    h.done = true;
  }

 private:
  bool refetched_ = false;
  EndSpec spec_;
  uint64_t last_ = 0;
};

// a direct jump or branch in Bare mode whose target, computed over 64 bits, lies above the 56-bit space or below
// zero, run again after each trap so that later passes take it from the BTB
enum class Direct { jal, beq, compressed_jump, compressed_branch };

struct TargetSpec {
  Direct kind = Direct::jal;
  uint64_t at = 0;
  int64_t offset = 0;
};

class DirectTargetEnd : public Case {
 public:
  explicit DirectTargetEnd(const TargetSpec &spec) : spec_(spec) {}
  void setup(Harness &h) override {
    // two lines of other code run ahead of the transfer's block, because the restart block itself takes no
    // prediction after a cold restart
    start_ = (spec_.at & ~0x1full) - 0x80;
    fill(h, start_, spec_.at);
    bool compressed = spec_.kind == Direct::compressed_jump || spec_.kind == Direct::compressed_branch;
    if (spec_.kind == Direct::jal) h.put32(spec_.at, encode_jal(spec_.offset));
    if (spec_.kind == Direct::beq) h.put32(spec_.at, encode_branch(spec_.offset, true));
    if (spec_.kind == Direct::compressed_jump) h.put16(spec_.at, encode_compressed_jump(spec_.offset));
    if (spec_.kind == Direct::compressed_branch) h.put16(spec_.at, encode_compressed_branch(spec_.offset));
    uint64_t after = spec_.at + (compressed ? 2 : 4);
    uint64_t end = after < kTop ? std::min(kTop, after + 0x40) : after;
    fill(h, after, end);
    h.reset_pc = start_;
    h.max_cycles = 12000;
    redirect_valid_ = Probe("TOP.gm_ifu.gm_iag_rdr_valid");
    redirect_kind_ = Probe("TOP.gm_ifu.gm_iag_rdr_kind");
    if (!redirect_valid_.found() || !redirect_kind_.found()) h.fail("the redirect nets cannot be read");
  }
  bool instruction(Harness &h, const Lane &lane) override {
    if (lane.pc != spec_.at) return false;
    uint64_t target = spec_.at + uint64_t(spec_.offset);
    bool conditional = spec_.kind == Direct::beq || spec_.kind == Direct::compressed_branch;
    char text[240];
    if (lane.pred_taken && lane.pred_target != target) {
      std::snprintf(text, sizeof text, "pass %u: transfer at %llx predicts %llx, expected the whole target %llx",
                    passes_, (unsigned long long)lane.pc, (unsigned long long)lane.pred_target,
                    (unsigned long long)target);
      h.fail(text);
    } else if (!lane.pred_taken && !conditional) {
      std::snprintf(text, sizeof text, "pass %u: jump at %llx delivered without its predecoded target %llx",
                    passes_, (unsigned long long)lane.pc, (unsigned long long)target);
      h.fail(text);
    }
    taken_ = lane.pred_taken;
    return false;
  }
  void fault(Harness &h, const Lane &lane) override {
    if (taken_ && !misfetched_) predicted_++;
    passes_++;
    taken_ = false;
    misfetched_ = false;
    // The trap alternates between machine mode and supervisor mode under Bare, so the owner changes and every
    // restart is cold. A warm trap on the fault block's own entry restores checkpoints that the block never
    // wrote, which is a known failure of its own.
    if (passes_ < kPasses) {
      FetchMode next;
      next.priv = passes_ % 2 ? 1 : 3;
      h.trap(lane, start_, next, 2);
      return;
    }
    h.note("%u passes, %u with the target from a prediction without a misfetch", passes_, predicted_);
    if (!predicted_) h.fail("no pass took the target from a prediction without a misfetch");
    h.done = true;
  }
  void cycle(Harness &h) override {
    (void)h;
    if (redirect_valid_.read() && redirect_kind_.read() == kMisfetchKind) misfetched_ = true;
  }

 private:
  static constexpr uint64_t kTop = 1ull << 56;
  static constexpr unsigned kPasses = 8;
  // GM_RDR_MISFETCH on the block's internal redirect
  static constexpr uint64_t kMisfetchKind = 3;
  TargetSpec spec_;
  uint64_t start_ = 0;
  Probe redirect_valid_;
  Probe redirect_kind_;
  unsigned passes_ = 0;
  unsigned predicted_ = 0;
  bool taken_ = false;
  bool misfetched_ = false;
};

// A loop meets a fault block in every pass, and its trap restarts warm in the same mode at a chain
// of handler blocks that leads back into the loop. The fault block is the target of an indirect
// jump outside the 56-bit space, or the fall-through past the top of the space.
enum class Exit { jal, beq, bne_jal, compressed_jump, compressed_branch, straight, indirect };

struct ChainBlock {
  uint64_t at = 0;
  Exit exit = Exit::jal;
};

class FaultRestartLoop : public Case {
 public:
  explicit FaultRestartLoop(bool run_off) : run_off_(run_off) {}
  void setup(Harness &h) override {
    uint64_t base = run_off_ ? kTop - 0x200 : 0x80000000ull;
    std::vector<ChainBlock> loop = {{base, Exit::jal},
                                    {base + 0x48, Exit::beq},
                                    {base + 0xa4, Exit::bne_jal},
                                    {base + 0x130, Exit::compressed_branch}};
    if (run_off_) {
      loop.push_back({base + 0x198, Exit::straight});
    } else {
      loop.push_back({base + 0x196, Exit::compressed_jump});
      loop.push_back({base + 0x254, Exit::beq});
      loop.push_back({base + 0x2e0, Exit::jal});
      loop.push_back({base + 0x388, Exit::indirect});
    }
    std::vector<ChainBlock> handler = {{kHandler, Exit::jal},
                                       {kHandler + 0x6c, Exit::beq},
                                       {kHandler + 0x108, Exit::bne_jal},
                                       {kHandler + 0x1a4, Exit::compressed_branch},
                                       {kHandler + 0x20a, Exit::jal},
                                       {kHandler + 0x2c8, run_off_ ? Exit::indirect : Exit::jal}};
    place(h, loop, run_off_ ? kTop : kFar);
    place(h, handler, base);
    h.reset_pc = base;
    h.max_cycles = 40000;
    h.check_lookups = true;
  }
  void fault(Harness &h, const Lane &lane) override {
    faults_++;
    if (faults_ > kRestarts) {
      h.done = true;
      return;
    }
    FetchMode same;
    h.trap(lane, kHandler, same, 2);
  }
  void finish(Harness &h) override {
    if (!h.lookups) {
      h.fail("the lookup check did not run");
      return;
    }
    h.report = h.lookups->summary();
    if (h.lookups->restarts() != kRestarts)
      h.fail(std::to_string(h.lookups->restarts()) + " warm restarts at a fault block, expected " +
             std::to_string(kRestarts));
    // a training steal in the redirect cycle may leave a block without a lookup
    for (unsigned position = 0; position < 4; position++)
      if (h.lookups->compared_after(position) + kLostLookups < kRestarts)
        h.fail("only " + std::to_string(h.lookups->compared_after(position)) + " lookups compared at block " +
               std::to_string(position) + " after a fault block");
  }

 private:
  static constexpr uint64_t kTop = 1ull << 56;
  static constexpr uint64_t kFar = 0x0100000000000040ull;
  static constexpr uint64_t kHandler = 0x80001000ull;
  static constexpr unsigned kRestarts = 40;
  static constexpr unsigned kLostLookups = 4;

  // a nop and the exit to the next block, or to after from the last
  static void place(Harness &h, const std::vector<ChainBlock> &blocks, uint64_t after) {
    for (size_t i = 0; i < blocks.size(); i++) {
      uint64_t at = blocks[i].at;
      uint64_t next = i + 1 < blocks.size() ? blocks[i + 1].at : after;
      uint64_t exit = at + 4;
      h.put32(at, kNop);
      switch (blocks[i].exit) {
        case Exit::jal: h.put32(exit, encode_jal(int64_t(next - exit))); break;
        case Exit::beq: h.put32(exit, encode_branch(int64_t(next - exit), true)); break;
        case Exit::bne_jal:
          h.put32(exit, encode_branch(8, false));
          h.put32(exit + 4, encode_jal(int64_t(next - exit - 4)));
          break;
        case Exit::compressed_jump: h.put16(exit, encode_compressed_jump(int64_t(next - exit))); break;
        case Exit::compressed_branch: h.put16(exit, encode_compressed_branch(int64_t(next - exit))); break;
        case Exit::straight: fill(h, exit, next); break;
        case Exit::indirect:
          h.put32(exit, kIndirectJump);
          h.indirect_targets[exit] = next;
          break;
      }
    }
  }

  bool run_off_;
  unsigned faults_ = 0;
};

std::unique_ptr<Case> make_case(const std::string &name) {
  if (name == "fault_restart_far_jump") return std::unique_ptr<Case>(new FaultRestartLoop(false));
  if (name == "fault_restart_run_off") return std::unique_ptr<Case>(new FaultRestartLoop(true));
  static const struct {
    const char *name;
    Direct kind;
    uint64_t at;
    int64_t offset;
  } targets[] = {{"target_above_jal", Direct::jal, 0x00fffffffffffff0ull, 0x100},
                 {"target_below_jal", Direct::jal, 0x1010ull, -0x2000},
                 {"target_above_beq", Direct::beq, 0x00ffffffffffffe4ull, 0x200},
                 {"target_below_beq", Direct::beq, 0x804ull, -0xe00},
                 {"target_above_cj", Direct::compressed_jump, 0x00fffffffffffff6ull, 0x80},
                 {"target_below_cj", Direct::compressed_jump, 0x90ull, -0x800},
                 {"target_above_cbeqz", Direct::compressed_branch, 0x00fffffffffffffaull, 0x20},
                 {"target_below_cbeqz", Direct::compressed_branch, 0x88ull, -0x100}};
  for (const auto &target : targets) {
    if (name != target.name) continue;
    TargetSpec spec;
    spec.kind = target.kind;
    spec.at = target.at;
    spec.offset = target.offset;
    return std::unique_ptr<Case>(new DirectTargetEnd(spec));
  }
  EndSpec spec;
  static const struct {
    const char *name;
    unsigned satp;
    uint64_t target;
  } refetches[] = {{"machine", kSatpBare, 0xc000000080000100ull},
                   {"sv39", kSatpSv39, 0x0000011100020100ull},
                   {"sv48", kSatpSv48, 0x0001000000020100ull}};
  for (const auto &refetch : refetches) {
    std::string base = std::string("refetch_fault_") + refetch.name;
    if (name == base) return std::unique_ptr<Case>(new RefetchFault(refetch.satp, refetch.target, false));
    if (name == base + "_jump") return std::unique_ptr<Case>(new RefetchFault(refetch.satp, refetch.target, true));
  }
  if (name == "stale_target_refetch") return std::unique_ptr<Case>(new StaleRefetch);
  if (name == "stale_target_loop") return std::unique_ptr<Case>(new StaleLoop);
  if (name.rfind("end_", 0) != 0) return nullptr;
  std::string rest = name.substr(4);
  if (rest.rfind("machine", 0) == 0) {
    spec.satp = kSatpBare;
    spec.start = 0x00ffffffffffff00ull;
    spec.end = 0x0100000000000000ull;
  } else if (rest.rfind("sv39", 0) == 0) {
    spec.satp = kSatpSv39;
    spec.start = 0x0000003ffffff000ull;
    spec.end = 0x0000004000000000ull;
  } else if (rest.rfind("sv48", 0) == 0) {
    spec.satp = kSatpSv48;
    spec.start = 0x00007ffffffff000ull;
    spec.end = 0x0000800000000000ull;
  } else {
    return nullptr;
  }
  if (rest.find("_top") != std::string::npos) {
    spec.start = 0xfffffffffffff000ull;
    spec.end = 0;
    spec.wraps = true;
  }
  spec.compressed_last = rest.find("_rvc") != std::string::npos;
  spec.straddle = rest.find("_straddle") != std::string::npos;
  spec.not_taken = rest.find("_nottaken") != std::string::npos;
  spec.refetch = rest.find("_refetch") != std::string::npos;
  // the machine-mode straddle starts at the last halfword itself
  if (spec.straddle && spec.satp == kSatpBare) spec.start = spec.end - 2;
  return std::unique_ptr<Case>(new RunOffEnd(spec));
}

}  // namespace

int run_directed(int argc, char **argv) {
  std::string name = "directed";
  std::string which;
  std::string coverage = "coverage.dat";
  unsigned ftq_entries = 32;
  for (int i = 1; i + 1 < argc; i++) {
    std::string key = argv[i];
    if (key == "--name") name = argv[++i];
    else if (key == "--directed") which = argv[++i];
    else if (key == "--ftq") ftq_entries = unsigned(std::stoul(argv[++i]));
    else if (key == "--coverage-file") coverage = argv[++i];
  }
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  std::unique_ptr<Case> chosen = make_case(which);
  if (!chosen) {
    std::printf("FAIL %s: no directed case named '%s'\n", name.c_str(), which.c_str());
    return 2;
  }
  Harness harness(name, ftq_entries, coverage);
  return harness.run(*chosen);
}

}  // namespace gm
