#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "Vgm_ifu.h"
#include "gm_image.h"
#include "gm_ifu_regs.h"
#include "gm_refmodel.h"
#include "gm_rv.h"
#include "gm_tb_ports.h"
#include "gm_tb_signals.h"
#include "verilated.h"

namespace gm {

int run_meet(int argc, char **argv);

namespace {

constexpr unsigned kLanes = 8;
constexpr uint32_t kNop = 0x00000013;
// addi x0, x0, 1 and addi x0, x0, 2: nops whose bits tell which copy of a line was fetched
constexpr uint32_t kNopOne = 0x00100013;
constexpr uint32_t kNopTwo = 0x00200013;
constexpr uint32_t kMret = 0x30200073;
constexpr unsigned kSatpBare = 0;
constexpr unsigned kSatpSv39 = 8;
constexpr unsigned kSatpSv48 = 9;
constexpr uint64_t kVpnMask = (1ull << 36) - 1;
constexpr unsigned kKindResolved = 0;
constexpr unsigned kKindMispredict = 1;
constexpr unsigned kKindRefetch = 2;
constexpr unsigned kCmdNone = 0;
constexpr unsigned kCmdFenceI = 1;
constexpr unsigned kCmdSfence = 2;
constexpr uint32_t kCtrlNoPrefetch = GM_IFU_CTRL_RESET & ~GM_IFU_CTRL_PF_EN_MASK;
constexpr uint32_t kCtrlNoCache = GM_IFU_CTRL_RESET & ~(GM_IFU_CTRL_PF_EN_MASK | GM_IFU_CTRL_IC_EN_MASK);
constexpr uint32_t kFlushCache = 1u << 6;

struct FetchMode {
  unsigned priv = 3;
  unsigned satp = kSatpBare;
  unsigned asid = 0;
  bool translated() const { return priv != 3 && satp != kSatpBare; }
};

struct Leaf {
  uint64_t ppn = 0;
  bool user = false;
};

struct Block {
  unsigned ftq_idx = 0;
  std::vector<unsigned> offsets;
  bool complete = false;
  uint64_t complete_cycle = 0;
  unsigned unresolved = 0;
};

// one lane of the resolve port, presented in its due cycle exactly
struct Request {
  uint64_t due = 0;
  unsigned kind = kKindResolved;
  unsigned ftq_idx = 0;
  unsigned offset = 0;
  unsigned slot = 0;
  bool taken = false;
  uint64_t target = 0;
  uint64_t pc = 0;
  unsigned length = 4;
  // the specification drops it, so the expected stream does not change
  bool dropped = false;
  // it resolves an instruction that its block waits for
  bool counted = false;
};

struct Serial {
  uint64_t due = 0;
  unsigned ftq_idx = 0;
  unsigned offset = 0;
  uint64_t restart = 0;
  FetchMode mode;
  unsigned command = kCmdNone;
  bool sfence_addr_valid = false;
  bool sfence_asid_valid = false;
  uint64_t sfence_addr = 0;
  unsigned sfence_asid = 0;
  bool dropped = false;
};

struct Burst {
  unsigned id = 0;
  uint64_t address = 0;
  uint64_t line = 0;
  unsigned cache = 0;
  uint64_t ar_cycle = 0;
  uint64_t due = 0;
  uint64_t last_cycle = 0;
  unsigned beats = 0;
  unsigned response = 0;
  uint8_t data[64] = {};
};

struct Walk {
  uint64_t request_cycle = 0;
  uint64_t response_cycle = 0;
  uint64_t vpn = 0;
  unsigned asid = 0;
  unsigned mode = 0;
  bool found = false;
  Leaf leaf;
  uint64_t due = 0;
};

struct Access {
  bool write = false;
  unsigned address = 0;
  uint32_t data = 0;
  uint64_t complete = 0;
  std::function<void(uint32_t, bool)> done;
};

class Bench;

class Case {
 public:
  virtual ~Case() = default;
  virtual void setup(Bench &b) = 0;
  // an on-path instruction lane; true when the case took over the path
  virtual bool instruction(Bench &b, const Lane &lane) {
    (void)b;
    (void)lane;
    return false;
  }
  // an on-path fault lane; false leaves it to the translation check
  virtual bool fault(Bench &b, const Lane &lane) {
    (void)b;
    (void)lane;
    return false;
  }
  virtual void cycle(Bench &b) { (void)b; }
  virtual bool decode_ready(Bench &b) {
    (void)b;
    return true;
  }
  virtual unsigned latency(Bench &b, uint64_t line) {
    (void)b;
    (void)line;
    return 3;
  }
  virtual unsigned response(Bench &b, uint64_t line) {
    (void)b;
    (void)line;
    return 0;
  }
  virtual unsigned walk_latency(Bench &b, uint64_t vpn) {
    (void)b;
    (void)vpn;
    return 3;
  }
  virtual void finish(Bench &b) { (void)b; }
};

class Bench {
 public:
  Bench(const std::string &name, unsigned ftq_entries, unsigned ways, const std::string &coverage)
      : name_(name), ftq_entries(ftq_entries), ways(ways), coverage_(coverage), context_(new VerilatedContext) {
    context_->randReset(2);
    context_->fatalOnError(false);
    context_->randSeed(1);
    dut_.reset(new Vgm_ifu(context_.get(), "TOP"));
    while ((1u << idx_width_) < ftq_entries) idx_width_++;
  }
  ~Bench() { dut_->final(); }

  const unsigned ftq_entries;
  const unsigned ways;
  Image memory;
  std::map<uint64_t, Leaf> pages;
  FetchMode mode;
  uint64_t reset_pc = 0x80000000ull;
  uint64_t max_cycles = 4000;
  bool done = false;
  unsigned commit_delay = 4;
  // blocks from this entry on wait to commit
  bool barrier = false;
  unsigned barrier_idx = 0;
  std::vector<Burst> bursts;
  std::vector<Walk> walks;
  // lanes taken in the current cycle, on the path or not
  std::vector<Lane> taken;
  // a conditional branch that the case resolves itself
  uint64_t own_resolve_pc = 0;
  // blocks committed on the lanes in the current cycle
  unsigned commits_now = 0;
  // a serializing commit whose older entries are not all committed waits a cycle
  bool flexible_serial = false;

  void put32(uint64_t address, uint32_t bits) {
    memory.write16(address, uint16_t(bits));
    memory.write16(address + 2, uint16_t(bits >> 16));
  }
  void fill(uint64_t start, uint64_t end, uint32_t bits = kNop) {
    for (uint64_t address = start; address + 4 <= end; address += 4) put32(address, bits);
  }
  void map(uint64_t virtual_address, uint64_t physical, bool user) {
    Leaf leaf;
    leaf.ppn = physical >> 12;
    leaf.user = user;
    pages[(virtual_address >> 12) & kVpnMask] = leaf;
  }
  void fail(const std::string &reason) {
    if (errors_.size() < 12) errors_.push_back("cycle " + std::to_string(cycle_) + ": " + reason);
  }
  void failf(const char *format, ...) __attribute__((format(printf, 2, 3))) {
    char text[400];
    va_list args;
    va_start(args, format);
    std::vsnprintf(text, sizeof text, format, args);
    va_end(args);
    fail(text);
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
  bool waiting_redirect() const { return expect_; }
  // cycle in which the first lane of the latest applied redirect was taken
  uint64_t resumed_cycle() const { return resumed_cycle_; }

  // back-end requests
  void request(unsigned kind, const Lane &lane, bool taken_dir, uint64_t target, uint64_t due, bool dropped) {
    Request r;
    r.due = due;
    r.kind = kind;
    r.ftq_idx = lane.ftq_idx;
    r.offset = lane.offset;
    r.slot = lane.slot;
    r.taken = taken_dir;
    r.target = target;
    r.pc = lane.pc;
    r.length = lane.rvc ? 2 : 4;
    r.dropped = dropped;
    requests_.push_back(r);
  }
  // a resolve as predicted that its block waits for
  void resolve(const Lane &lane, uint64_t due) {
    Request r;
    r.due = due;
    r.ftq_idx = lane.ftq_idx;
    r.offset = lane.offset;
    r.slot = lane.slot;
    r.taken = lane.pred_taken;
    r.target = lane.pred_taken ? lane.pred_target : 0;
    r.pc = lane.pc;
    r.counted = true;
    for (Block &block : blocks_)
      if (block.ftq_idx == lane.ftq_idx) block.unresolved++;
    requests_.push_back(r);
  }
  void serialize(const Lane &lane, uint64_t restart, const FetchMode &next, unsigned command, uint64_t due, bool dropped) {
    Serial s;
    s.due = due;
    s.ftq_idx = lane.ftq_idx;
    s.offset = lane.offset;
    s.restart = restart;
    s.mode = next;
    s.command = command;
    s.dropped = dropped;
    serials_.push_back(s);
  }
  void serialize(const Serial &s) { serials_.push_back(s); }
  // the lanes after this one are off the path until a redirect of the case is presented
  void leave_path() {
    if (!blocks_.empty()) blocks_.back().unresolved++;
    off_path_ = true;
  }

  // APB accesses, each completing in its cycle exactly
  void apb_write(unsigned address, uint32_t data, uint64_t complete) {
    Access a;
    a.write = true;
    a.address = address;
    a.data = data;
    a.complete = complete;
    schedule(a);
  }
  void apb_read(unsigned address, uint64_t complete, uint32_t expect, uint32_t mask, const std::string &what) {
    Access a;
    a.address = address;
    a.complete = complete;
    a.done = [this, expect, mask, what](uint32_t data, bool error) {
      note("read %s: %08x", what.c_str(), data);
      if (error) failf("read of %s returned an error", what.c_str());
      if ((data & mask) != (expect & mask))
        failf("%s reads %08x, expected %08x under mask %08x", what.c_str(), data, expect, mask);
    };
    schedule(a);
  }
  bool apb_idle() const { return accesses_.empty() && !apb_phase_; }

  unsigned bursts_of(uint64_t line, uint64_t from) const {
    unsigned count = 0;
    for (const Burst &burst : bursts)
      if (burst.line == line && burst.ar_cycle >= from) count++;
    return count;
  }

  int run(Case &which);

 private:
  void schedule(const Access &a) {
    if (a.complete <= cycle_) {
      fail("stimulus: an APB access was scheduled in the past");
      return;
    }
    auto place = std::find_if(accesses_.begin(), accesses_.end(),
                              [&](const Access &other) { return other.complete > a.complete; });
    accesses_.insert(place, a);
  }
  bool translate(uint64_t address, uint64_t &physical, bool &fault) const {
    fault = false;
    if (!mode.translated()) {
      physical = address;
      fault = (address >> 56) != 0;
      return !fault;
    }
    unsigned bits = mode.satp == kSatpSv48 ? 48 : 39;
    int64_t shifted = int64_t(address << (64 - bits)) >> (64 - bits);
    auto found = pages.find((address >> 12) & kVpnMask);
    if (uint64_t(shifted) != address || found == pages.end() || found->second.user != (mode.priv == 0)) {
      fault = true;
      return false;
    }
    physical = (found->second.ppn << 12) | (address & 0xfff);
    return true;
  }
  // age of an instruction from the oldest uncommitted entry
  unsigned age(unsigned ftq_idx, unsigned offset) const {
    unsigned head = blocks_.empty() ? ftq_idx : blocks_.front().ftq_idx;
    return ((ftq_idx + ftq_entries - head) % ftq_entries) * 16 + offset;
  }

  void reset();
  void drive();
  void drive_commits();
  void drive_serial();
  void drive_requests();
  void drive_apb();
  void apply(unsigned kind, unsigned ftq_idx, unsigned offset, uint64_t resume, const char *what);
  void clock();
  void accept(const Lane &lane, bool last_in_cycle);
  void on_path(const Lane &lane);
  void start_block(const Lane &lane);

  std::string name_;
  std::string coverage_;
  unsigned idx_width_ = 0;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vgm_ifu> dut_;
  Case *case_ = nullptr;
  std::vector<std::string> errors_;
  uint64_t cycle_ = 0;
  uint64_t release_ = 0;

  // expected stream
  uint64_t arch_pc_ = 0;
  bool off_path_ = false;
  bool expect_ = false;
  uint64_t expect_pc_ = 0;
  uint64_t expect_from_ = 0;
  uint64_t resumed_cycle_ = 0;
  bool chain_valid_ = false;
  uint64_t chain_pc_ = 0;
  bool faulted_ = false;
  std::deque<Block> blocks_;
  std::vector<Request> requests_;
  std::vector<Serial> serials_;
  bool serial_now_ = false;

  // APB
  std::deque<Access> accesses_;
  bool apb_phase_ = false;
  Access apb_current_;

  bool walk_busy_ = false;
};

void Bench::reset() {
  reset_block(*dut_, *context_, reset_pc, cycle_);
  release_ = cycle_ + 2;
  arch_pc_ = reset_pc;
}

void Bench::drive() {
  bool live = cycle_ >= release_;
  dut_->gm_ifu_dec_ready = live && case_->decode_ready(*this);
  dut_->gm_ifu_ar_ready = live;
  // the walker takes a request at any time, so a second outstanding walk would be seen
  dut_->gm_ifu_ptw_req_ready = live;

  // read data: two beats per burst, the critical half first, bursts in the order they are due
  dut_->gm_ifu_r_valid = 0;
  Burst *serving = nullptr;
  for (Burst &burst : bursts)
    if (burst.beats < 2 && burst.due <= cycle_ && (!serving || burst.due < serving->due)) serving = &burst;
  if (serving) {
    unsigned half = (serving->address & 32) ^ (serving->beats ? 32 : 0);
    dut_->gm_ifu_r_valid = 1;
    dut_->gm_ifu_r_id = serving->id;
    dut_->gm_ifu_r_resp = serving->response;
    dut_->gm_ifu_r_last = serving->beats == 1;
    dut_->gm_ifu_r_user = 0;
    for (unsigned byte = 0; byte < 32; byte++) set_bits(dut_->gm_ifu_r_data, 8 * byte, 8, serving->data[half + byte]);
  }

  // walks answer from the table as it stood when they were requested
  dut_->gm_ifu_ptw_resp_valid = 0;
  for (Walk &walk : walks) {
    if (walk.response_cycle || walk.due > cycle_) continue;
    walk.response_cycle = cycle_;
    walk_busy_ = false;
    dut_->gm_ifu_ptw_resp_valid = 1;
    dut_->gm_ifu_ptw_resp_page_fault = !walk.found;
    dut_->gm_ifu_ptw_resp_access_fault = 0;
    dut_->gm_ifu_ptw_resp_level = 0;
    dut_->gm_ifu_ptw_resp_ppn = walk.leaf.ppn;
    // {G, U, X, A}
    dut_->gm_ifu_ptw_resp_perm = (walk.leaf.user ? 4 : 0) | 2 | 1;
    break;
  }

  dut_->gm_ifu_res_valid = 0;
  dut_->gm_ifu_cmt_valid = 0;
  dut_->gm_ifu_ser_valid = 0;
  drive_apb();
  if (!live) return;
  drive_commits();
  drive_serial();
  drive_requests();
}

void Bench::drive_apb() {
  dut_->gm_ifu_psel = 0;
  dut_->gm_ifu_penable = 0;
  if (apb_phase_) {
    dut_->gm_ifu_psel = 1;
    dut_->gm_ifu_penable = 1;
    dut_->gm_ifu_pwrite = apb_current_.write;
    dut_->gm_ifu_paddr = apb_current_.address;
    dut_->gm_ifu_pwdata = apb_current_.data;
    return;
  }
  if (accesses_.empty()) return;
  if (accesses_.front().complete < cycle_ + 1) {
    fail("stimulus: two APB accesses were scheduled too close");
    accesses_.pop_front();
    return;
  }
  if (accesses_.front().complete != cycle_ + 1) return;
  apb_current_ = accesses_.front();
  accesses_.pop_front();
  dut_->gm_ifu_psel = 1;
  dut_->gm_ifu_pwrite = apb_current_.write;
  dut_->gm_ifu_paddr = apb_current_.address;
  dut_->gm_ifu_pwdata = apb_current_.data;
  dut_->gm_ifu_pstrb = 0xf;
}

void Bench::drive_commits() {
  unsigned lane = 0;
  commits_now = 0;
  bool serial_due = false;
  for (const Serial &s : serials_) serial_due = serial_due || (!s.dropped && s.due == cycle_);
  while (lane < 2 && !blocks_.empty()) {
    Block &block = blocks_.front();
    if (!block.complete || block.unresolved || (cycle_ < block.complete_cycle + commit_delay && !serial_due)) break;
    if (barrier && block.ftq_idx == barrier_idx) break;
    bool serial = false;
    for (const Serial &s : serials_) serial = serial || (!s.dropped && s.ftq_idx == block.ftq_idx);
    if (serial) break;
    set_bits(dut_->gm_ifu_cmt_ftq_idx, lane * idx_width_, idx_width_, block.ftq_idx);
    set_bits(dut_->gm_ifu_cmt_count, lane * 5, 5, block.offsets.size());
    dut_->gm_ifu_cmt_valid |= 1u << lane;
    blocks_.pop_front();
    lane++;
    commits_now = lane;
  }
}

void Bench::drive_serial() {
  serial_now_ = false;
  for (size_t i = 0; i < serials_.size(); i++) {
    Serial s = serials_[i];
    if (s.due != cycle_) continue;
    serials_.erase(serials_.begin() + i);
    if (!s.dropped && (blocks_.empty() || blocks_.front().ftq_idx != s.ftq_idx)) {
      if (flexible_serial) {
        s.due++;
        serials_.push_back(s);
        return;
      }
      failf("stimulus: entry %u is not the oldest uncommitted entry when its serializing commit is due", s.ftq_idx);
      return;
    }
    dut_->gm_ifu_ser_valid = 1;
    dut_->gm_ifu_ser_ftq_idx = s.ftq_idx;
    dut_->gm_ifu_ser_offset = s.offset;
    dut_->gm_ifu_ser_pc = s.restart;
    dut_->gm_ifu_ser_priv = s.mode.priv;
    dut_->gm_ifu_ser_satp_mode = s.mode.satp;
    dut_->gm_ifu_ser_asid = s.mode.asid;
    dut_->gm_ifu_ser_cmd = s.command;
    dut_->gm_ifu_ser_sfence_addr_valid = s.sfence_addr_valid;
    dut_->gm_ifu_ser_sfence_asid_valid = s.sfence_asid_valid;
    dut_->gm_ifu_ser_sfence_addr = s.sfence_addr;
    dut_->gm_ifu_ser_sfence_asid = s.sfence_asid;
    serial_now_ = true;
    note("serializing commit of entry %u offset %u presented, restart %llx command %u%s", s.ftq_idx, s.offset,
         (unsigned long long)s.restart, s.command, s.dropped ? ", to be dropped" : "");
    if (s.dropped) return;
    // the released entry and everything younger leave the back end
    blocks_.clear();
    mode = s.mode;
    apply(kKindResolved, s.ftq_idx, s.offset, s.restart, "serializing commit");
    return;
  }
}

void Bench::drive_requests() {
  unsigned lane = 0;
  for (size_t i = 0; i < requests_.size();) {
    Request r = requests_[i];
    if (r.due != cycle_) {
      i++;
      continue;
    }
    requests_.erase(requests_.begin() + i);
    if (lane == 2) {
      fail("stimulus: more than two requests are due in one cycle");
      continue;
    }
    set_bits(dut_->gm_ifu_res_ftq_idx, lane * idx_width_, idx_width_, r.ftq_idx);
    set_bits(dut_->gm_ifu_res_offset, lane * 4, 4, r.offset);
    set_bits(dut_->gm_ifu_res_slot, lane, 1, r.slot);
    set_bits(dut_->gm_ifu_res_kind, lane * 2, 2, r.kind);
    set_bits(dut_->gm_ifu_res_taken, lane, 1, r.taken);
    set_bits(dut_->gm_ifu_res_target, lane * 64, 64, r.target);
    dut_->gm_ifu_res_valid |= 1u << lane;
    static const char *kinds[] = {"resolve", "mispredict", "refetch", "?"};
    note("lane %u: %s of entry %u offset %u pc %llx taken %d target %llx%s", lane, kinds[r.kind & 3], r.ftq_idx,
         r.offset, (unsigned long long)r.pc, r.taken, (unsigned long long)r.target, r.dropped ? ", to be dropped" : "");
    lane++;
    if (r.counted) {
      for (Block &block : blocks_)
        if (block.ftq_idx == r.ftq_idx && block.unresolved) {
          block.unresolved--;
          break;
        }
    }
    if (r.kind == kKindResolved || r.dropped) continue;
    if (r.kind == kKindMispredict) {
      apply(r.kind, r.ftq_idx, r.offset, r.taken ? r.target : r.pc + r.length, "mispredict");
    } else {
      apply(r.kind, r.ftq_idx, r.offset, r.pc, "refetch");
    }
  }
}

// a redirect the specification applies: the blocks from its point on are replaced by the new epoch
void Bench::apply(unsigned kind, unsigned ftq_idx, unsigned offset, uint64_t resume, const char *what) {
  (void)what;
  if (kind != kKindResolved) {
    bool found = false;
    for (size_t b = 0; b < blocks_.size(); b++) {
      if (blocks_[b].ftq_idx != ftq_idx) continue;
      found = true;
      std::vector<unsigned> kept;
      for (unsigned o : blocks_[b].offsets)
        if (o < offset || (kind == kKindMispredict && o == offset)) kept.push_back(o);
      blocks_[b].offsets = kept;
      blocks_[b].complete = false;
      blocks_[b].unresolved = 0;
      blocks_.resize(b + 1);
      if (kept.empty()) blocks_.pop_back();
      break;
    }
    if (!found) failf("stimulus: the %s names entry %u, which holds no uncommitted instruction", what, ftq_idx);
  }
  // resolves of squashed instructions are not presented
  unsigned point = age(ftq_idx, offset);
  requests_.erase(std::remove_if(requests_.begin(), requests_.end(),
                                 [&](const Request &r) {
                                   return r.kind == kKindResolved && r.due > cycle_ &&
                                          age(r.ftq_idx, r.offset) > point;
                                 }),
                  requests_.end());
  expect_ = true;
  expect_pc_ = resume;
  expect_from_ = cycle_ + 2;
  chain_valid_ = false;
  faulted_ = false;
  off_path_ = false;
}

void Bench::start_block(const Lane &lane) {
  if (!blocks_.empty() && blocks_.back().ftq_idx == lane.ftq_idx && !blocks_.back().complete) {
    blocks_.back().offsets.push_back(lane.offset);
    return;
  }
  if (!blocks_.empty() && !blocks_.back().complete) {
    blocks_.back().complete = true;
    blocks_.back().complete_cycle = cycle_;
  }
  Block block;
  block.ftq_idx = lane.ftq_idx;
  block.offsets.push_back(lane.offset);
  blocks_.push_back(block);
}

void Bench::accept(const Lane &lane, bool last_in_cycle) {
  if (done) return;
  if (expect_) {
    // the corrected block is accepted by the cache in r + 1 at the earliest, so lanes up to r + 1 are old
    if (cycle_ < expect_from_ || lane.pc != expect_pc_) {
      if (cycle_ >= expect_from_)
        failf("lane at %llx taken after the redirect, expected its first instruction %llx",
              (unsigned long long)lane.pc, (unsigned long long)expect_pc_);
      return;
    }
    expect_ = false;
    resumed_cycle_ = cycle_;
    note("new epoch from %llx, entry %u offset %u", (unsigned long long)lane.pc, lane.ftq_idx, lane.offset);
    arch_pc_ = expect_pc_;
  }
  if (faulted_) failf("lane at %llx delivered after a fault lane of the same epoch", (unsigned long long)lane.pc);
  if (chain_valid_ && lane.pc != chain_pc_)
    failf("lane at %llx follows a lane that predicts %llx in the same epoch", (unsigned long long)lane.pc,
          (unsigned long long)chain_pc_);
  if (lane.exc) {
    if (!last_in_cycle) failf("fault lane at %llx is not the last valid lane", (unsigned long long)lane.pc);
    faulted_ = true;
    chain_valid_ = false;
  } else {
    unsigned length = lane.rvc ? 2 : 4;
    if (!lane.pred_taken && lane.pred_target != lane.pc + length)
      failf("lane at %llx predicts fall-through to %llx", (unsigned long long)lane.pc,
            (unsigned long long)lane.pred_target);
    chain_valid_ = true;
    chain_pc_ = lane.pred_target;
  }
  if (!off_path_) on_path(lane);
}

void Bench::on_path(const Lane &lane) {
  uint64_t physical = 0;
  bool fault = false;
  translate(arch_pc_, physical, fault);
  if (lane.exc) {
    if (lane.pc != arch_pc_) {
      failf("fault lane at %llx, expected the instruction at %llx", (unsigned long long)lane.pc,
            (unsigned long long)arch_pc_);
      done = true;
      return;
    }
    start_block(lane);
    if (case_->fault(*this, lane)) return;
    if (!fault) failf("fault lane at %llx cause %u, which translates", (unsigned long long)lane.pc, lane.cause);
    done = true;
    return;
  }
  uint32_t bits = memory.read32(physical);
  unsigned length = insn_length(bits);
  if (length == 2) bits &= 0xffff;
  if (fault || lane.pc != arch_pc_ || lane.bits != bits) {
    failf("expected %08x at %llx, got %08x at %llx", bits, (unsigned long long)arch_pc_, lane.bits,
          (unsigned long long)lane.pc);
    done = true;
    return;
  }
  start_block(lane);
  if (case_->instruction(*this, lane)) return;

  Insn insn = decode(bits);
  uint64_t after = lane.pc + length;
  uint64_t next = after;
  if (insn.cti == Cti::jump || insn.cti == Cti::call) next = lane.pc + uint64_t(insn.offset);
  if (insn.cti == Cti::cond && ((bits >> 12) & 7) == 0) next = lane.pc + uint64_t(insn.offset);
  if (insn.cti == Cti::ijmp || insn.cti == Cti::icall || insn.cti == Cti::ret) {
    fail("the program holds an indirect transfer");
    done = true;
    return;
  }
  uint64_t predicted = lane.pred_taken ? lane.pred_target : after;
  if (predicted != next) {
    note("mispredicted at %llx: predicted %llx, next %llx", (unsigned long long)lane.pc,
         (unsigned long long)predicted, (unsigned long long)next);
    leave_path();
    Request r;
    r.due = cycle_ + 3;
    r.kind = kKindMispredict;
    r.ftq_idx = lane.ftq_idx;
    r.offset = lane.offset;
    r.slot = lane.slot;
    r.taken = next != after;
    r.target = next;
    r.pc = lane.pc;
    r.length = length;
    r.counted = true;
    requests_.push_back(r);
    return;
  }
  if (insn.cti == Cti::cond && lane.pc != own_resolve_pc) resolve(lane, cycle_ + 2);
  arch_pc_ = next;
}

void Bench::clock() {
  dut_->clk = 0;
  dut_->eval();
  context_->timeInc(1);

  bool live = cycle_ >= release_;
  std::vector<Lane> lanes;
  uint8_t valid = dut_->gm_ifu_dec_valid;
  if (live && valid) {
    unsigned count = 0;
    while (count < kLanes && ((valid >> count) & 1)) count++;
    if (count < kLanes && (valid >> count))
      failf("decode valid %02x is not filled from lane 0", valid);
  }
  if (live && valid && dut_->gm_ifu_dec_ready) {
    for (unsigned lane = 0; lane < kLanes && ((valid >> lane) & 1); lane++) {
      lanes.push_back(decode_lane(*dut_, lane, idx_width_));
    }
  }
  bool ar_fire = live && dut_->gm_ifu_ar_valid && dut_->gm_ifu_ar_ready;
  unsigned ar_id = dut_->gm_ifu_ar_id;
  uint64_t ar_addr = dut_->gm_ifu_ar_addr;
  unsigned ar_cache = dut_->gm_ifu_ar_cache;
  bool r_fire = dut_->gm_ifu_r_valid && dut_->gm_ifu_r_ready;
  unsigned r_id = dut_->gm_ifu_r_id;
  bool walk_fire = live && dut_->gm_ifu_ptw_req_valid && dut_->gm_ifu_ptw_req_ready;
  uint64_t walk_vpn = dut_->gm_ifu_ptw_req_vpn;
  unsigned walk_asid = dut_->gm_ifu_ptw_req_asid;
  unsigned walk_mode = dut_->gm_ifu_ptw_req_mode;
  bool apb_done = apb_phase_ && dut_->gm_ifu_pready;
  uint32_t apb_data = dut_->gm_ifu_prdata;
  bool apb_error = dut_->gm_ifu_pslverr;

  dut_->clk = 1;
  dut_->eval();
  context_->timeInc(1);

  if (apb_done) {
    apb_phase_ = false;
    if (apb_current_.complete != cycle_) failf("APB access to %03x completed late", apb_current_.address);
    if (apb_current_.done) apb_current_.done(apb_data, apb_error);
  } else if (dut_->gm_ifu_psel && !dut_->gm_ifu_penable) {
    apb_phase_ = true;
  }
  if (r_fire) {
    for (Burst &burst : bursts) {
      if (burst.id != r_id || burst.beats >= 2 || burst.due > cycle_) continue;
      if (++burst.beats == 2) burst.last_cycle = cycle_;
      break;
    }
  }
  if (ar_fire) {
    Burst burst;
    burst.id = ar_id;
    burst.address = ar_addr;
    burst.line = ar_addr & ~63ull;
    burst.cache = ar_cache;
    burst.ar_cycle = cycle_;
    for (const Burst &other : bursts)
      if (other.id == ar_id && other.beats < 2) failf("AR of ID %u while a burst of that ID is outstanding", ar_id);
    burst.due = cycle_ + case_->latency(*this, burst.line);
    burst.response = case_->response(*this, burst.line);
    for (unsigned byte = 0; byte < 64; byte++) burst.data[byte] = memory.read8(burst.line + byte);
    note("AR id %u line %llx cache %x", ar_id, (unsigned long long)burst.line, ar_cache);
    bursts.push_back(burst);
  }
  if (walk_fire) {
    if (walk_busy_) failf("walk of vpn %llx requested while a walk is outstanding", (unsigned long long)walk_vpn);
    Walk walk;
    walk.request_cycle = cycle_;
    walk.vpn = walk_vpn & kVpnMask;
    walk.asid = walk_asid;
    walk.mode = walk_mode;
    auto found = pages.find(walk.vpn);
    walk.found = found != pages.end();
    if (walk.found) walk.leaf = found->second;
    walk.due = cycle_ + case_->walk_latency(*this, walk.vpn);
    walk_busy_ = true;
    note("walk of vpn %llx asid %u mode %u", (unsigned long long)walk.vpn, walk_asid, walk_mode);
    walks.push_back(walk);
  }
  taken = lanes;
  for (size_t i = 0; i < lanes.size(); i++) accept(lanes[i], i + 1 == lanes.size());
  case_->cycle(*this);
  cycle_++;
}

int Bench::run(Case &which) {
  case_ = &which;
  which.setup(*this);
  reset();
  while (cycle_ < max_cycles && !done && errors_.empty()) {
    drive();
    clock();
    if (context_->gotError() || context_->gotFinish()) {
      fail("an assertion failed or the simulation stopped (message above)");
      break;
    }
  }
  if (!done && errors_.empty()) fail("the case did not finish within " + std::to_string(max_cycles) + " cycles");
  if (errors_.empty()) which.finish(*this);
#if VM_COVERAGE
  context_->coveragep()->write(coverage_.c_str());
#endif
  if (errors_.empty()) {
    std::printf("PASS %s: requests met as the specification orders them\n", name_.c_str());
    return 0;
  }
  std::string reason;
  for (const std::string &error : errors_) reason += (reason.empty() ? "" : "; ") + error;
  std::printf("FAIL %s: %s\n", name_.c_str(), reason.c_str());
  return 1;
}

// a loop of straight code from 0x80000000, jumping back from its end
constexpr uint64_t kLoop = 0x80000000ull;
constexpr uint64_t kLoopEnd = 0x80000800ull;
constexpr uint64_t kHandler = 0x80000100ull;
constexpr uint64_t kWarm = 400;

void straight_loop(Bench &b) {
  b.fill(kLoop, kLoopEnd - 4);
  b.put32(kLoopEnd - 4, encode_jal(-int64_t(kLoopEnd - 4 - kLoop)));
}

uint32_t mode_value(unsigned ctx, const FetchMode &m) {
  unsigned satp = m.priv == 3 ? 0 : (m.satp == kSatpSv39 ? 1 : m.satp == kSatpSv48 ? 2 : 0);
  return ctx | m.priv << 4 | satp << 6;
}

// two requests in one cycle on the two resolve lanes
class TwoLanes : public Case {
 public:
  enum Form { wrap, same_block, same_instruction, resolve_then_redirect };
  explicit TwoLanes(Form form) : form_(form) {}
  void setup(Bench &b) override {
    straight_loop(b);
    if (form_ == same_instruction) {
      b.put32(kBranch, encode_branch(kTarget - kBranch, true));
    }
    if (form_ == resolve_then_redirect) {
      b.put32(kBranch, encode_branch(0x40, false));
      b.own_resolve_pc = kBranch;
    }
  }
  bool instruction(Bench &b, const Lane &lane) override {
    if (state_ == 0 && form_ == same_instruction && lane.pc == kBranch) {
      if (lane.pred_taken) return false;
      // the cold branch is taken and the block followed its fall-through
      state_ = 1;
      b.leave_path();
      b.request(kKindMispredict, lane, true, kTarget, b.cycle() + 3, false);
      b.request(kKindRefetch, lane, false, 0, b.cycle() + 3, true);
      meet_ = b.cycle() + 3;
      return true;
    }
    if (form_ == resolve_then_redirect && lane.pc == kBranch) {
      if (state_ == 0 && b.cycle() > kWarm && !lane.pred_taken) {
        state_ = 1;
        first_ = lane;
      } else {
        b.resolve(lane, b.cycle() + 2);
      }
      return false;
    }
    if (state_ == 1 && form_ == resolve_then_redirect && lane.ftq_idx != first_.ftq_idx) {
      // the branch resolves as predicted on lane 0 and a younger instruction is refetched on lane 1
      state_ = 2;
      meet_ = b.cycle() + 2;
      b.resolve(first_, meet_);
      b.request(kKindRefetch, lane, false, 0, meet_, false);
      return false;
    }
    if (state_ == 0 && (form_ == wrap || form_ == same_block) && b.cycle() > kWarm && lane.offset >= 3 &&
        lane.offset <= 7 && (form_ == same_block || lane.ftq_idx == b.ftq_entries - 1)) {
      state_ = 1;
      first_ = lane;
      return false;
    }
    if (state_ == 1 && form_ == wrap && lane.ftq_idx == 0 && lane.offset >= 5) {
      // lane 0 names the entry before the wrap, lane 1 the entry after it
      state_ = 2;
      meet_ = b.cycle() + 2;
      b.request(kKindMispredict, first_, false, 0, meet_, false);
      b.request(kKindRefetch, lane, false, 0, meet_, true);
      return false;
    }
    if (state_ == 1 && form_ == same_block && lane.ftq_idx == first_.ftq_idx && lane.offset > first_.offset + 2) {
      state_ = 2;
      meet_ = b.cycle() + 2;
      b.request(kKindRefetch, first_, false, 0, meet_, false);
      b.request(kKindMispredict, lane, false, 0, meet_, true);
      return false;
    }
    if (state_ == 1 && form_ == wrap && lane.ftq_idx != b.ftq_entries - 1 && lane.ftq_idx != 0) state_ = 0;
    if (state_ == 1 && form_ == same_block && lane.ftq_idx != first_.ftq_idx) state_ = 0;
    return false;
  }
  void cycle(Bench &b) override {
    if (meet_ && b.cycle() > meet_ + 300) b.done = true;
  }
  void finish(Bench &b) override {
    if (!meet_) b.fail("the two requests were never presented");
  }

 private:
  static constexpr uint64_t kBranch = 0x80000400ull;
  static constexpr uint64_t kTarget = 0x80000600ull;
  Form form_;
  unsigned state_ = 0;
  Lane first_;
  uint64_t meet_ = 0;
};

// a serializing commit and a resolve redirect in one cycle
class SerialMeets : public Case {
 public:
  enum Form { older_mispredict, older_refetch, younger_mispredict, younger_refetch_same_block };
  explicit SerialMeets(Form form) : form_(form) {}
  void setup(Bench &b) override { straight_loop(b); }
  bool older() const { return form_ == older_mispredict || form_ == older_refetch; }
  bool instruction(Bench &b, const Lane &lane) override {
    if (state_ == 0 && b.cycle() >= kWarm) {
      // a pending CONTEXT write that only an applied serializing commit may apply
      b.apb_write(GM_IFU_CONTEXT, 5, b.cycle() + 4);
      state_ = 1;
      return false;
    }
    if (state_ == 1 && b.cycle() > kWarm + 20 && lane.offset >= 1 && lane.offset <= 5 && lane.pc >= kHandler + 0x100 &&
        lane.pc < kLoopEnd - 0x100) {
      state_ = 2;
      first_ = lane;
      b.barrier = true;
      b.barrier_idx = lane.ftq_idx;
      return false;
    }
    if (state_ == 2 && form_ != younger_mispredict && lane.ftq_idx == first_.ftq_idx &&
        lane.offset >= first_.offset + 4) {
      second_ = lane;
      present(b);
      return false;
    }
    if (state_ == 2 && form_ == younger_mispredict && lane.ftq_idx == (first_.ftq_idx + 1) % b.ftq_entries) {
      second_ = lane;
      present(b);
      return false;
    }
    if (state_ == 2 && lane.ftq_idx != first_.ftq_idx && form_ != younger_mispredict) {
      state_ = 1;
      b.barrier = false;
    }
    return false;
  }
  void present(Bench &b) {
    state_ = 3;
    meet_ = b.cycle() + 3;
    FetchMode user;
    user.priv = 0;
    user.satp = kSatpSv39;
    user.asid = 7;
    FetchMode supervisor;
    supervisor.priv = 1;
    if (older()) {
      // the serializing commit names the later instruction and carries a command and a mode change
      b.serialize(second_, second_.pc + 4, user, kCmdFenceI, meet_, true);
      if (form_ == older_mispredict)
        b.request(kKindMispredict, first_, false, 0, meet_, false);
      else
        b.request(kKindRefetch, first_, false, 0, meet_, false);
      line_ = (first_.pc + 4) & ~63ull;
    } else {
      b.serialize(first_, kHandler, supervisor, kCmdNone, meet_, false);
      if (form_ == younger_mispredict)
        b.request(kKindMispredict, second_, false, 0, meet_, true);
      else
        b.request(kKindRefetch, second_, false, 0, meet_, true);
    }
  }
  void cycle(Bench &b) override {
    if (state_ == 3 && b.cycle() == meet_) b.barrier = false;
    if (state_ != 3 || b.cycle() != meet_ + 30) return;
    state_ = 4;
    FetchMode machine;
    uint64_t at = b.cycle() + 2;
    if (older()) {
      b.apb_read(GM_IFU_ACTIVE_MODE, at, mode_value(0, machine), 0xff, "ACTIVE_MODE after a dropped serializing commit");
      b.apb_read(GM_IFU_STATUS, at + 2, 1, 1, "STATUS with the CONTEXT write still pending");
      b.apb_read(GM_IFU_RECONFIGS, at + 4, 0, ~0u, "RECONFIGS after a dropped serializing commit");
    } else {
      FetchMode supervisor;
      supervisor.priv = 1;
      b.apb_read(GM_IFU_ACTIVE_MODE, at, mode_value(5, supervisor), 0xff, "ACTIVE_MODE after an applied serializing commit");
      b.apb_read(GM_IFU_STATUS, at + 2, 0, 1, "STATUS after the CONTEXT write was applied");
      b.apb_read(GM_IFU_RECONFIGS, at + 4, 1, ~0u, "RECONFIGS after an applied serializing commit");
    }
    end_ = at + 200;
  }
  bool decode_ready(Bench &b) override {
    if (end_ && b.cycle() >= end_ && b.apb_idle()) b.done = true;
    return true;
  }
  void finish(Bench &b) override {
    if (!meet_) {
      b.fail("the serializing commit and the redirect were never presented");
      return;
    }
    // a dropped fence.i leaves the line of the restart in the cache
    if (older() && b.bursts_of(line_, meet_) != 0)
      b.failf("line %llx was read again after the dropped fence.i", (unsigned long long)line_);
  }

 private:
  Form form_;
  unsigned state_ = 0;
  Lane first_;
  Lane second_;
  uint64_t meet_ = 0;
  uint64_t end_ = 0;
  uint64_t line_ = 0;
};

// a request presented while decode is held after a redirect
class HeldDecode : public Case {
 public:
  enum Form { younger_dropped, younger_dropped_wrap, same_instruction, older_applied, after_decode_took,
              serial_dropped };
  explicit HeldDecode(Form form) : form_(form) {}
  void setup(Bench &b) override { straight_loop(b); }
  bool instruction(Bench &b, const Lane &lane) override {
    bool wrap = form_ == younger_dropped_wrap;
    if (state_ == 0 && b.cycle() > kWarm && lane.offset >= 1 && lane.offset <= 5 &&
        (wrap ? lane.ftq_idx == b.ftq_entries - 1 : lane.pc >= kLoop + 0x100 && lane.pc < kLoopEnd - 0x100)) {
      state_ = 1;
      first_ = lane;
      b.barrier = true;
      b.barrier_idx = lane.ftq_idx;
      return false;
    }
    if (state_ == 1 && form_ == serial_dropped) {
      if (lane.ftq_idx == first_.ftq_idx && lane.offset >= first_.offset + 4) {
        second_ = lane;
        present(b);
      } else if (lane.ftq_idx != first_.ftq_idx) {
        state_ = 0;
        b.barrier = false;
      }
      return false;
    }
    if (state_ == 1 && lane.ftq_idx != first_.ftq_idx) {
      if (lane.ftq_idx != (first_.ftq_idx + 1) % b.ftq_entries) {
        state_ = 0;
        b.barrier = false;
      } else if (lane.offset >= 3) {
        second_ = lane;
        present(b);
      }
      return false;
    }
    if (state_ == 3 && form_ == after_decode_took && b.resumed_cycle() == b.cycle() && lane.pc != first_.pc &&
        lane.pc == b.taken.back().pc) {
      // the last lane of the cycle that took the redirect's first instruction
      state_ = 4;
      later_ = b.cycle() + 1;
      b.request(kKindMispredict, lane, false, 0, later_, false);
    }
    return false;
  }
  void present(Bench &b) {
    state_ = 2;
    first_at_ = b.cycle() + 2;
    hold_from_ = first_at_ + 1;
    hold_to_ = first_at_ + 20;
    later_ = first_at_ + 5;
    switch (form_) {
      case younger_dropped:
      case younger_dropped_wrap:
        b.request(kKindRefetch, first_, false, 0, first_at_, false);
        b.request(kKindMispredict, second_, false, 0, later_, true);
        break;
      case same_instruction:
        b.request(kKindMispredict, first_, false, 0, first_at_, false);
        b.request(kKindRefetch, first_, false, 0, later_, false);
        break;
      case older_applied:
        b.request(kKindRefetch, second_, false, 0, first_at_, false);
        b.request(kKindMispredict, first_, false, 0, later_, false);
        break;
      case after_decode_took:
        hold_to_ = 0;
        b.request(kKindRefetch, first_, false, 0, first_at_, false);
        break;
      case serial_dropped: {
        FetchMode user;
        user.priv = 0;
        user.satp = kSatpSv39;
        user.asid = 3;
        b.request(kKindRefetch, first_, false, 0, first_at_, false);
        Serial s;
        s.due = later_;
        s.ftq_idx = second_.ftq_idx;
        s.offset = second_.offset;
        s.restart = kHandler;
        s.mode = user;
        s.command = kCmdFenceI;
        s.dropped = true;
        b.serialize(s);
        break;
      }
    }
  }
  bool decode_ready(Bench &b) override {
    if (state_ >= 2 && b.cycle() >= hold_from_ && b.cycle() <= hold_to_) return false;
    if (end_ && b.cycle() >= end_ && b.apb_idle()) b.done = true;
    return true;
  }
  void cycle(Bench &b) override {
    if (state_ >= 2 && b.cycle() == later_) b.barrier = false;
    if (state_ == 2 && b.cycle() > first_at_) state_ = 3;
    if (state_ >= 3 && !end_ && b.cycle() == first_at_ + 40) {
      end_ = b.cycle() + 200;
      if (form_ == serial_dropped) {
        FetchMode machine;
        b.apb_read(GM_IFU_ACTIVE_MODE, b.cycle() + 2, mode_value(0, machine), 0xff,
                   "ACTIVE_MODE after a dropped serializing commit");
        b.apb_read(GM_IFU_RECONFIGS, b.cycle() + 4, 0, ~0u, "RECONFIGS after a dropped serializing commit");
      }
    }
  }
  void finish(Bench &b) override {
    if (!first_at_) b.fail("the redirect was never presented");
    if (form_ == after_decode_took && state_ != 4) b.fail("no lane followed the redirect's first one in its cycle");
    if (form_ == serial_dropped && b.bursts_of(first_.pc & ~63ull, first_at_) != 0)
      b.failf("line %llx was read again after the dropped fence.i", (unsigned long long)(first_.pc & ~63ull));
  }

 private:
  Form form_;
  unsigned state_ = 0;
  Lane first_;
  Lane second_;
  uint64_t first_at_ = 0;
  uint64_t hold_from_ = 0;
  uint64_t hold_to_ = 0;
  uint64_t later_ = 0;
  uint64_t end_ = 0;
};

// an invalidation of the cache while a miss to the restart line is outstanding
class PoisonedMiss : public Case {
 public:
  explicit PoisonedMiss(bool flush_register) : flush_register_(flush_register) {}
  void setup(Bench &b) override {
    b.fill(kLoop, kLine + 0x100);
    b.put32(kLine + 0x100, encode_jal(-int64_t(kLine + 0x100 - kLoop)));
    b.max_cycles = 3000;
    b.flexible_serial = true;
  }
  unsigned latency(Bench &b, uint64_t line) override {
    (void)b;
    return line == kLine && !slow_used_++ ? 80 : 3;
  }
  void cycle(Bench &b) override {
    if (!ar_cycle_) {
      for (const Burst &burst : b.bursts) {
        if (burst.line != kLine) continue;
        ar_cycle_ = burst.ar_cycle;
        // the line is rewritten while its first read is in flight
        b.fill(kLine, kLine + 64, kNopOne);
        b.note("line %llx rewritten after its read was issued", (unsigned long long)kLine);
        if (flush_register_) b.apb_write(GM_IFU_FLUSH, kFlushCache, b.cycle() + 3);
        break;
      }
    }
    if (ar_cycle_ && fence_ && !presented_ && b.cycle() >= std::max(ar_cycle_ + 6, fence_cycle_ + 2)) {
      presented_ = b.cycle() + 1;
      FetchMode same;
      b.serialize(fence_lane_, kLine, same, flush_register_ ? kCmdNone : kCmdFenceI, presented_, false);
    }
    if (presented_ && b.cycle() == presented_ + 400) b.done = true;
  }
  bool instruction(Bench &b, const Lane &lane) override {
    if (lane.pc == kLine - 4 && !fence_) {
      fence_ = true;
      fence_lane_ = lane;
      fence_cycle_ = b.cycle();
      b.barrier = true;
      b.barrier_idx = lane.ftq_idx;
      b.leave_path();
      return true;
    }
    return false;
  }
  void finish(Bench &b) override {
    const Burst *first = nullptr;
    const Burst *again = nullptr;
    for (const Burst &burst : b.bursts) {
      if (burst.line != kLine) continue;
      if (!first) first = &burst;
      else if (!again) again = &burst;
    }
    if (!first || !presented_) {
      b.fail("the line's read and the invalidation never met");
      return;
    }
    if (first->last_cycle && first->last_cycle < presented_)
      b.failf("stimulus: the first read of the line ended in cycle %llu, before the invalidation",
              (unsigned long long)first->last_cycle);
    if (!again) {
      b.fail("the line was not read again after the invalidation");
      return;
    }
    if (again->ar_cycle <= first->last_cycle)
      b.failf("the line was read again in cycle %llu, before the poisoned read ended in cycle %llu",
              (unsigned long long)again->ar_cycle, (unsigned long long)first->last_cycle);
    b.note("first read %llu to %llu, invalidation %llu, second read %llu", (unsigned long long)first->ar_cycle,
           (unsigned long long)first->last_cycle, (unsigned long long)presented_, (unsigned long long)again->ar_cycle);
  }

 private:
  static constexpr uint64_t kLine = 0x80000200ull;
  bool flush_register_;
  unsigned slow_used_ = 0;
  uint64_t ar_cycle_ = 0;
  bool fence_ = false;
  Lane fence_lane_;
  uint64_t fence_cycle_ = 0;
  uint64_t presented_ = 0;
};

// a serializing commit that changes translation while a walk is outstanding
class WalkOutstanding : public Case {
 public:
  enum Form { sfence, asid_change, mode_change };
  explicit WalkOutstanding(Form form) : form_(form) {}
  void setup(Bench &b) override {
    b.put32(kLoop, kMret);
    b.fill(kLoop + 4, kLoop + 0x100);
    b.map(kCode, kFirst, false);
    b.map(kCode + 0x1000, kOld, false);
    b.fill(kFirst + 0xf00, kFirst + 0x1000);
    b.fill(kOld, kOld + 0x100);
    b.fill(kNew, kNew + 0x100, kNopTwo);
    b.put32(kOld + 0x100, encode_jal(-0x100));
    b.put32(kNew + 0x100, encode_jal(-0x100));
    b.max_cycles = 3000;
    b.flexible_serial = true;
  }
  unsigned walk_latency(Bench &b, uint64_t vpn) override {
    (void)b;
    return vpn == ((kCode + 0x1000) >> 12) && !slow_used_++ ? 60 : 3;
  }
  bool instruction(Bench &b, const Lane &lane) override {
    if (lane.pc == kLoop && !entered_) {
      entered_ = true;
      FetchMode supervisor;
      supervisor.priv = 1;
      supervisor.satp = kSatpSv39;
      supervisor.asid = 1;
      b.leave_path();
      b.serialize(lane, kCode + 0xf00, supervisor, kCmdNone, b.cycle() + 2, false);
      return true;
    }
    if (lane.pc == kCode + 0xffc && !last_) {
      last_ = true;
      last_lane_ = lane;
      last_cycle_ = b.cycle();
      b.barrier = true;
      b.barrier_idx = lane.ftq_idx;
      b.leave_path();
      return true;
    }
    return false;
  }
  void cycle(Bench &b) override {
    if (!walk_) {
      for (size_t i = 0; i < b.walks.size(); i++)
        if (b.walks[i].vpn == ((kCode + 0x1000) >> 12)) walk_ = i + 1;
    }
    if (walk_ && last_ && !presented_ && b.cycle() >= std::max(b.walks[walk_ - 1].request_cycle + 4, last_cycle_ + 2)) {
      presented_ = b.cycle() + 1;
      if (b.walks[walk_ - 1].response_cycle)
        b.fail("stimulus: the walk answered before the serializing commit");
      FetchMode next = b.mode;
      Serial s;
      s.due = presented_;
      s.ftq_idx = last_lane_.ftq_idx;
      s.offset = last_lane_.offset;
      s.restart = kCode + 0x1000;
      if (form_ == sfence) s.command = kCmdSfence;
      if (form_ == asid_change) next.asid = 2;
      if (form_ == mode_change) next.satp = kSatpSv48;
      s.mode = next;
      b.serialize(s);
      // the page is mapped anew, and the walk in flight still answers with the old leaf
      b.map(kCode + 0x1000, kNew, false);
    }
    if (presented_ && b.cycle() == presented_ + 400) b.done = true;
  }
  void finish(Bench &b) override {
    if (!presented_) {
      b.fail("the walk and the serializing commit never met");
      return;
    }
    const Walk &stale = b.walks[walk_ - 1];
    const Walk *again = nullptr;
    for (const Walk &walk : b.walks)
      if (walk.request_cycle > stale.request_cycle && walk.vpn == stale.vpn) {
        again = &walk;
        break;
      }
    if (!again) {
      b.fail("the page was not walked again after the serializing commit");
      return;
    }
    if (again->request_cycle <= stale.response_cycle)
      b.failf("the page was walked again in cycle %llu, before the outstanding walk answered in cycle %llu",
              (unsigned long long)again->request_cycle, (unsigned long long)stale.response_cycle);
    if (form_ == asid_change && again->asid != 2) b.failf("the new walk carries ASID %u, expected 2", again->asid);
    if (form_ == mode_change && again->mode != 2) b.failf("the new walk carries mode %u, expected 2 (Sv48)", again->mode);
    b.note("walk %llu to %llu, serializing commit %llu, new walk %llu", (unsigned long long)stale.request_cycle,
           (unsigned long long)stale.response_cycle, (unsigned long long)presented_,
           (unsigned long long)again->request_cycle);
  }

 private:
  static constexpr uint64_t kCode = 0x40000000ull;
  static constexpr uint64_t kFirst = 0x80010000ull;
  static constexpr uint64_t kOld = 0x80011000ull;
  static constexpr uint64_t kNew = 0x80012000ull;
  Form form_;
  unsigned slow_used_ = 0;
  bool entered_ = false;
  bool last_ = false;
  Lane last_lane_;
  uint64_t last_cycle_ = 0;
  size_t walk_ = 0;
  uint64_t presented_ = 0;
};

// misses to one line, with the cache enabled or disabled, or to one set
class Misses : public Case {
 public:
  enum Form { one_line_cached, one_line_uncached, one_set };
  explicit Misses(Form form) : form_(form) {}
  void setup(Bench &b) override {
    b.fill(kLoop, kLoop + 0x40);
    b.max_cycles = 5000;
    b.flexible_serial = true;
    if (form_ == one_set) {
      lines_ = std::min(b.ways, 4u);
      // each line is entered at its own offset, so the jumps' blocks start at different addresses
      for (unsigned k = 0; k < lines_; k++) {
        uint64_t line = kRegion + k * kSetStride;
        b.fill(line, line + 64);
        uint64_t next = k + 1 < lines_ ? kRegion + (k + 1) * kSetStride + 8 * (k + 1) : kRegion;
        b.put32(line + 8 * k + 4, encode_jal(int64_t(next) - int64_t(line + 8 * k + 4)));
      }
    } else {
      b.fill(kRegion, kRegion + 0x3fc);
      b.put32(kRegion + 0x3fc, encode_jal(-0x3fc));
    }
  }
  unsigned latency(Bench &b, uint64_t line) override {
    (void)b;
    (void)line;
    return started_ ? 40 : 3;
  }
  bool instruction(Bench &b, const Lane &lane) override {
    if (lane.pc == kLoop + 8 && !configured_) {
      configured_ = true;
      b.apb_write(GM_IFU_CTRL, form_ == one_line_uncached ? kCtrlNoCache : kCtrlNoPrefetch, b.cycle() + 2);
      FetchMode same;
      b.leave_path();
      b.serialize(lane, kRegion, same, kCmdNone, b.cycle() + 4, false);
      configured_at_ = b.cycle() + 4;
      return true;
    }
    if (lane.pc == kRegion && !started_) {
      started_ = b.cycle();
      b.note("region entered");
    }
    if (form_ == one_set && lane.pc == kRegion) {
      passes_++;
      if (passes_ == 4 && !fenced_) {
        // the predicted chain now runs ahead, so the misses after the fence.i are outstanding together
        fenced_ = true;
        fence_from_ = b.cycle();
        b.leave_path();
        b.serialize(lane, kRegion + 4, FetchMode(), kCmdFenceI, b.cycle() + 2, false);
        return true;
      }
      if (fenced_ && passes_ == 6) settled_ = b.cycle();
      if (fenced_ && passes_ == 12) b.done = true;
    }
    if (form_ != one_set && started_ && b.cycle() > started_ + 1500) b.done = true;
    return false;
  }
  void finish(Bench &b) override {
    if (form_ == one_set) {
      if (!settled_) {
        b.fail("the set was not run after the fence.i");
        return;
      }
      std::vector<const Burst *> after;
      for (const Burst &burst : b.bursts)
        if (burst.ar_cycle > fence_from_ && burst.ar_cycle < settled_ && (burst.line - kRegion) % kSetStride == 0)
          after.push_back(&burst);
      if (after.size() < lines_) {
        b.failf("%zu reads after the fence.i, expected one for each of the %u lines", after.size(), lines_);
        return;
      }
      for (size_t i = 1; i < lines_; i++)
        if (after[i]->ar_cycle > after[0]->last_cycle)
          b.failf("stimulus: the miss of line %llx started after the first miss ended",
                  (unsigned long long)after[i]->line);
      for (unsigned k = 0; k < lines_; k++) {
        uint64_t line = kRegion + k * kSetStride;
        unsigned reads = b.bursts_of(line, settled_);
        if (reads) b.failf("line %llx of the set was read %u times after its miss filled", (unsigned long long)line, reads);
      }
      b.note("%u lines of one set missed together and stayed", lines_);
      return;
    }
    unsigned repeated = 0;
    for (uint64_t line = kRegion; line < kRegion + 0x400; line += 64) {
      std::vector<const Burst *> reads;
      for (const Burst &burst : b.bursts)
        if (burst.line == line && burst.ar_cycle >= configured_at_) reads.push_back(&burst);
      if (form_ == one_line_cached && reads.size() != 1)
        b.failf("line %llx was read %zu times with the cache enabled", (unsigned long long)line, reads.size());
      for (size_t i = 0; i < reads.size(); i++) {
        if (form_ == one_line_uncached && reads[i]->cache != 3)
          b.failf("read of line %llx carries cache %x with the cache disabled", (unsigned long long)line,
                  reads[i]->cache);
        if (i == 0) continue;
        repeated++;
        if (reads[i]->ar_cycle <= reads[i - 1]->last_cycle || !reads[i - 1]->last_cycle)
          b.failf("line %llx read in cycle %llu before its earlier read ended in cycle %llu", (unsigned long long)line,
                  (unsigned long long)reads[i]->ar_cycle, (unsigned long long)reads[i - 1]->last_cycle);
      }
    }
    if (form_ == one_line_uncached && !repeated) b.fail("no line was read twice with the cache disabled");
    b.note("%u repeated reads", repeated);
  }

 private:
  static constexpr uint64_t kRegion = 0x80003000ull;
  // 256 sets of 64-byte lines
  static constexpr uint64_t kSetStride = 0x4000ull;
  Form form_;
  unsigned lines_ = 0;
  bool configured_ = false;
  uint64_t configured_at_ = 0;
  uint64_t started_ = 0;
  unsigned passes_ = 0;
  bool fenced_ = false;
  uint64_t fence_from_ = 0;
  uint64_t settled_ = 0;
};

// serializing commits presented with the commits of the two entries before them
class SerialWithCommits : public Case {
 public:
  void setup(Bench &b) override {
    straight_loop(b);
    b.max_cycles = 8000;
  }
  bool instruction(Bench &b, const Lane &lane) override {
    if (state_ == 0 && done_ < kTimes && b.cycle() > next_ && lane.offset == 1 && lane.pc >= kHandler + 0x100) {
      state_ = 1;
      oldest_ = lane.ftq_idx;
      b.barrier = true;
      b.barrier_idx = oldest_;
      return false;
    }
    if (state_ == 1 && lane.ftq_idx == (oldest_ + 2) % b.ftq_entries) {
      state_ = 2;
      due_ = b.cycle() + b.commit_delay + 2;
      b.leave_path();
      FetchMode next;
      next.priv = done_ % 2 ? 3 : 1;
      expected_ = next;
      b.serialize(lane, kHandler, next, kCmdNone, due_, false);
      return true;
    }
    return false;
  }
  void cycle(Bench &b) override {
    if (state_ == 2 && b.cycle() + 1 == due_) b.barrier = false;
    if (state_ == 2 && b.cycle() == due_) {
      if (b.commits_now != 2)
        b.failf("stimulus: %u entries were committed with the serializing commit, expected 2", b.commits_now);
      state_ = 0;
      done_++;
      next_ = b.cycle() + 150;
      b.apb_read(GM_IFU_ACTIVE_MODE, b.cycle() + 8, mode_value(0, expected_), 0xff, "ACTIVE_MODE after the commit");
      if (done_ == kTimes) b.apb_read(GM_IFU_RECONFIGS, b.cycle() + 10, kTimes, ~0u, "RECONFIGS");
    }
    if (done_ == kTimes) after_ += b.taken.size();
    if (done_ == kTimes && b.cycle() > next_ + 4 * b.ftq_entries + 200) {
      if (after_ < 64 * b.ftq_entries) b.failf("%llu lanes after the last serializing commit", (unsigned long long)after_);
      b.done = true;
    }
  }
  bool decode_ready(Bench &b) override {
    (void)b;
    return true;
  }

 private:
  static constexpr unsigned kTimes = 6;
  unsigned state_ = 0;
  unsigned oldest_ = 0;
  uint64_t due_ = 0;
  uint64_t next_ = kWarm;
  unsigned done_ = 0;
  FetchMode expected_;
  uint64_t after_ = 0;
};

// APB writes and reads around the cycle of a serializing commit
class RegisterTiming : public Case {
 public:
  enum Form { write_in_cycle, write_after_cycle, reads_around };
  explicit RegisterTiming(Form form) : form_(form) {}
  void setup(Bench &b) override {
    straight_loop(b);
    b.max_cycles = 5000;
  }
  bool instruction(Bench &b, const Lane &lane) override {
    unsigned steps = form_ == write_in_cycle ? 1 : form_ == write_after_cycle ? 2 : 4;
    if (step_ >= steps || pending_ || b.cycle() < next_ || lane.offset != 3 || lane.pc < kHandler + 0x100 ||
        !b.apb_idle())
      return false;
    pending_ = true;
    uint64_t s = b.cycle() + 8;
    b.leave_path();
    b.serialize(lane, kHandler, FetchMode(), kCmdNone, s, false);
    plan(b, s);
    return true;
  }
  void plan(Bench &b, uint64_t s) {
    FetchMode machine;
    switch (form_) {
      case write_in_cycle:
        b.apb_write(GM_IFU_CONTEXT, 3, s);
        b.apb_read(GM_IFU_ACTIVE_MODE, s + 2, mode_value(3, machine), 0xff, "ACTIVE_MODE after a write in cycle s");
        b.apb_read(GM_IFU_STATUS, s + 4, 0, 1, "STATUS after a write in cycle s");
        b.apb_read(GM_IFU_RECONFIGS, s + 6, 1, ~0u, "RECONFIGS");
        step_++;
        break;
      case write_after_cycle:
        if (step_ == 0) {
          b.apb_write(GM_IFU_CONTEXT, 3, s + 1);
          b.apb_read(GM_IFU_ACTIVE_MODE, s + 3, mode_value(0, machine), 0xff, "ACTIVE_MODE after a write in s + 1");
          b.apb_read(GM_IFU_STATUS, s + 5, 1, 1, "STATUS after a write in s + 1");
        } else {
          b.apb_read(GM_IFU_ACTIVE_MODE, s + 2, mode_value(3, machine), 0xff, "ACTIVE_MODE at the next commit");
          b.apb_read(GM_IFU_STATUS, s + 4, 0, 1, "STATUS at the next commit");
          b.apb_read(GM_IFU_RECONFIGS, s + 6, 2, ~0u, "RECONFIGS");
        }
        step_++;
        break;
      case reads_around:
        // the reads in s and s + 1 return the values from before the commit
        if (step_ == 0) {
          b.apb_write(GM_IFU_CONTEXT, 3, s - 2);
          b.apb_read(GM_IFU_ACTIVE_MODE, s, mode_value(0, machine), 0xff, "ACTIVE_MODE in cycle s");
          b.apb_read(GM_IFU_RECONFIGS, s + 2, 1, ~0u, "RECONFIGS in s + 2");
          b.apb_read(GM_IFU_ACTIVE_MODE, s + 4, mode_value(3, machine), 0xff, "ACTIVE_MODE in s + 4");
        } else if (step_ == 1) {
          b.apb_write(GM_IFU_CONTEXT, 5, s - 1);
          b.apb_read(GM_IFU_ACTIVE_MODE, s + 1, mode_value(3, machine), 0xff, "ACTIVE_MODE in s + 1");
          b.apb_read(GM_IFU_ACTIVE_MODE, s + 3, mode_value(5, machine), 0xff, "ACTIVE_MODE in s + 3");
        } else if (step_ == 2) {
          b.apb_write(GM_IFU_CONTEXT, 6, s - 3);
          b.apb_read(GM_IFU_STATUS, s - 1, 1, 1, "STATUS in s - 1");
          b.apb_read(GM_IFU_STATUS, s + 1, 1, 1, "STATUS in s + 1");
          b.apb_read(GM_IFU_STATUS, s + 3, 0, 1, "STATUS in s + 3");
        } else {
          b.apb_read(GM_IFU_RECONFIGS, s, 3, ~0u, "RECONFIGS in cycle s");
          b.apb_read(GM_IFU_RECONFIGS, s + 2, 4, ~0u, "RECONFIGS in s + 2");
        }
        step_++;
        break;
    }
  }
  void cycle(Bench &b) override {
    if (pending_ && b.apb_idle()) {
      pending_ = false;
      next_ = b.cycle() + 100;
    }
    unsigned steps = form_ == write_in_cycle ? 1 : form_ == write_after_cycle ? 2 : 4;
    if (step_ >= steps && !pending_ && b.cycle() > next_) b.done = true;
  }

 private:
  Form form_;
  bool pending_ = false;
  uint64_t next_ = kWarm;
  unsigned step_ = 0;
};

// an access fault, then the redirect that ends the wait after it
class FaultWait : public Case {
 public:
  explicit FaultWait(bool refetch_fault) : refetch_fault_(refetch_fault) {}
  void setup(Bench &b) override {
    straight_loop(b);
    b.max_cycles = 3000;
  }
  unsigned response(Bench &b, uint64_t line) override {
    (void)b;
    if (line == kLine && armed_ && !errors_++) return 2;
    return 0;
  }
  bool instruction(Bench &b, const Lane &lane) override {
    if (lane.pc == kLoop + 8 && !configured_) {
      configured_ = true;
      b.apb_write(GM_IFU_CTRL, kCtrlNoPrefetch, b.cycle() + 2);
      b.leave_path();
      b.serialize(lane, kLoop + 12, FetchMode(), kCmdFenceI, b.cycle() + 4, false);
      arm_at_ = b.cycle() + 4;
      return true;
    }
    if (lane.pc == kLine - 8 && !older_taken_) {
      older_taken_ = true;
      older_ = lane;
    }
    if (seen_ && lane.pc == kLine && !delivered_) {
      // the offset is not compared, because the length of an instruction that was never read is not known
      if (refetch_fault_ && lane.ftq_idx != fault_.ftq_idx)
        b.failf("the instruction at the fault is delivered with entry %u, the fault lane had entry %u", lane.ftq_idx,
                fault_.ftq_idx);
      delivered_ = b.cycle();
    }
    if (delivered_ && b.cycle() > delivered_ + 200) b.done = true;
    return false;
  }
  bool fault(Bench &b, const Lane &lane) override {
    if (seen_ || lane.pc != kLine) return false;
    if (lane.cause != 1 || lane.tval != kLine)
      b.failf("fault lane at %llx cause %u tval %llx, expected cause 1 tval %llx", (unsigned long long)lane.pc,
              lane.cause, (unsigned long long)lane.tval, (unsigned long long)kLine);
    seen_ = b.cycle();
    fault_ = lane;
    b.barrier = true;
    b.barrier_idx = older_.ftq_idx;
    // nothing may follow the fault lane for 40 cycles, then the back end redirects
    if (refetch_fault_)
      b.request(kKindRefetch, lane, false, 0, b.cycle() + 40, false);
    else
      b.request(kKindMispredict, older_, false, 0, b.cycle() + 40, false);
    return true;
  }
  void cycle(Bench &b) override {
    if (arm_at_ && b.cycle() >= arm_at_) armed_ = true;
    if (seen_ && b.cycle() == seen_ + 40) b.barrier = false;
  }
  void finish(Bench &b) override {
    if (!seen_) b.fail("no fault lane was delivered for the failed read");
    if (!delivered_) b.fail("the instruction at the fault was not delivered after the redirect");
  }

 private:
  static constexpr uint64_t kLine = 0x80000300ull;
  bool refetch_fault_;
  bool configured_ = false;
  bool armed_ = false;
  uint64_t arm_at_ = 0;
  unsigned errors_ = 0;
  bool older_taken_ = false;
  Lane older_;
  uint64_t seen_ = 0;
  Lane fault_;
  uint64_t delivered_ = 0;
};

std::unique_ptr<Case> make_case(const std::string &name) {
  using P = std::unique_ptr<Case>;
  if (name == "lanes_wrap") return P(new TwoLanes(TwoLanes::wrap));
  if (name == "lanes_same_block") return P(new TwoLanes(TwoLanes::same_block));
  if (name == "lanes_same_instruction") return P(new TwoLanes(TwoLanes::same_instruction));
  if (name == "lanes_resolve_then_redirect") return P(new TwoLanes(TwoLanes::resolve_then_redirect));
  if (name == "ser_older_mispredict") return P(new SerialMeets(SerialMeets::older_mispredict));
  if (name == "ser_older_refetch") return P(new SerialMeets(SerialMeets::older_refetch));
  if (name == "ser_younger_mispredict") return P(new SerialMeets(SerialMeets::younger_mispredict));
  if (name == "ser_younger_refetch") return P(new SerialMeets(SerialMeets::younger_refetch_same_block));
  if (name == "held_younger") return P(new HeldDecode(HeldDecode::younger_dropped));
  if (name == "held_younger_wrap") return P(new HeldDecode(HeldDecode::younger_dropped_wrap));
  if (name == "held_same_instruction") return P(new HeldDecode(HeldDecode::same_instruction));
  if (name == "held_older") return P(new HeldDecode(HeldDecode::older_applied));
  if (name == "after_decode_took") return P(new HeldDecode(HeldDecode::after_decode_took));
  if (name == "held_serial") return P(new HeldDecode(HeldDecode::serial_dropped));
  if (name == "fence_i_miss") return P(new PoisonedMiss(false));
  if (name == "flush_ic_miss") return P(new PoisonedMiss(true));
  if (name == "walk_sfence") return P(new WalkOutstanding(WalkOutstanding::sfence));
  if (name == "walk_asid") return P(new WalkOutstanding(WalkOutstanding::asid_change));
  if (name == "walk_mode") return P(new WalkOutstanding(WalkOutstanding::mode_change));
  if (name == "line_cached") return P(new Misses(Misses::one_line_cached));
  if (name == "line_uncached") return P(new Misses(Misses::one_line_uncached));
  if (name == "one_set") return P(new Misses(Misses::one_set));
  if (name == "ser_with_commits") return P(new SerialWithCommits);
  if (name == "apb_write_in_s") return P(new RegisterTiming(RegisterTiming::write_in_cycle));
  if (name == "apb_write_after_s") return P(new RegisterTiming(RegisterTiming::write_after_cycle));
  if (name == "apb_reads_around_s") return P(new RegisterTiming(RegisterTiming::reads_around));
  if (name == "fault_refetch") return P(new FaultWait(true));
  if (name == "fault_older") return P(new FaultWait(false));
  return nullptr;
}

}  // namespace

int run_meet(int argc, char **argv) {
  std::string name = "meet";
  std::string which;
  std::string coverage = "coverage.dat";
  unsigned ftq_entries = 32;
  unsigned ways = 4;
  for (int i = 1; i + 1 < argc; i++) {
    std::string key = argv[i];
    if (key == "--name") name = argv[++i];
    else if (key == "--meet") which = argv[++i];
    else if (key == "--ftq") ftq_entries = unsigned(std::stoul(argv[++i]));
    else if (key == "--ways") ways = unsigned(std::stoul(argv[++i]));
    else if (key == "--coverage-file") coverage = argv[++i];
  }
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  std::unique_ptr<Case> chosen = make_case(which);
  if (!chosen) {
    std::printf("FAIL %s: no case named '%s'\n", name.c_str(), which.c_str());
    return 2;
  }
  Bench bench(name, ftq_entries, ways, coverage);
  return bench.run(*chosen);
}

}  // namespace gm
