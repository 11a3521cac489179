#include "gm_tb_loop.h"

#include <algorithm>
#include <cctype>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <functional>
#include <regex>
#include <sstream>

#include "gm_tb.h"

namespace gm {

namespace {

// runs of a --flush-runs program before the first flush, so its loops are confident
constexpr uint64_t kLearningRuns = 9;

}  // namespace

WideProbe::WideProbe(const std::string &path) : path_(path) {
  handle_ = vpi_handle_by_name(const_cast<PLI_BYTE8 *>(path.c_str()), nullptr);
  if (handle_) width_ = vpi_get(vpiSize, handle_);
}

void WideProbe::read(std::vector<uint32_t> &words) const {
  words.assign((width_ + 31) / 32, 0);
  if (!handle_) return;
  s_vpi_value value;
  value.format = vpiVectorVal;
  vpi_get_value(handle_, &value);
  for (size_t i = 0; i < words.size(); i++) words[i] = uint32_t(value.value.vector[i].aval);
  if (width_ % 32) words.back() &= (1u << (width_ % 32)) - 1;
}

uint64_t field_of(const std::vector<uint32_t> &words, unsigned low, unsigned width) {
  uint64_t result = 0;
  for (unsigned bit = 0; bit < width && bit < 64; bit++) {
    unsigned index = low + bit;
    if (index / 32 < words.size() && ((words[index / 32] >> (index % 32)) & 1)) result |= 1ull << bit;
  }
  return result;
}

// sums, differences, products and quotients of integers and names
bool Layout::evaluate(const std::string &text, long &value) {
  size_t at = 0;
  bool ok = true;
  std::function<long()> expression, term, factor;
  auto skip = [&]() {
    while (at < text.size() && std::isspace((unsigned char)text[at])) at++;
  };
  factor = [&]() -> long {
    skip();
    if (at < text.size() && text[at] == '(') {
      at++;
      long inner = expression();
      skip();
      if (at < text.size() && text[at] == ')') at++;
      else ok = false;
      return inner;
    }
    if (at < text.size() && std::isdigit((unsigned char)text[at])) {
      long number = 0;
      while (at < text.size() && std::isdigit((unsigned char)text[at])) number = number * 10 + (text[at++] - '0');
      return number;
    }
    size_t start = at;
    while (at < text.size() && (std::isalnum((unsigned char)text[at]) || text[at] == '_')) at++;
    std::string name = text.substr(start, at - start);
    auto found = values_.find(name);
    if (name.empty() || found == values_.end()) {
      ok = false;
      return 0;
    }
    return found->second;
  };
  term = [&]() -> long {
    long result = factor();
    for (skip(); at < text.size() && (text[at] == '*' || text[at] == '/'); skip()) {
      char op = text[at++];
      long right = factor();
      if (op == '*') result *= right;
      else if (right) result /= right;
      else ok = false;
    }
    return result;
  };
  expression = [&]() -> long {
    long result = term();
    for (skip(); at < text.size() && (text[at] == '+' || text[at] == '-'); skip()) {
      char op = text[at++];
      long right = term();
      result = op == '+' ? result + right : result - right;
    }
    return result;
  };
  value = expression();
  skip();
  return ok && at == text.size();
}

bool Layout::load(std::string &error) {
  std::string root;
  if (const char *env = std::getenv("GM_ROOT")) root = env;
  if (root.empty() || !std::ifstream(root + "/rtl/include/gm_defs.vh")) {
    // the testbench is compiled from dv/tb of the tree whose RTL it runs
    std::string file = __FILE__;
    for (int up = 0; up < 3 && file.rfind('/') != std::string::npos; up++) file = file.substr(0, file.rfind('/'));
    root = file;
  }
  std::regex line_form("^\\s*localparam\\s+integer\\s+(\\w+)\\s*=\\s*([^;]+);");
  std::regex include_form("^\\s*`include\\s+\"([^\"]+)\"");
  std::function<bool(const std::string &)> read = [&](const std::string &name) -> bool {
    std::ifstream in(root + "/rtl/include/" + name);
    if (!in) {
      error = "cannot read " + root + "/rtl/include/" + name;
      return false;
    }
    std::string text;
    while (std::getline(in, text)) {
      std::smatch match;
      if (std::regex_search(text, match, include_form)) {
        if (!read(match[1])) return false;
        continue;
      }
      if (!std::regex_search(text, match, line_form)) continue;
      long value = 0;
      if (evaluate(match[2], value)) values_[match[1]] = value;
    }
    return true;
  };
  return read("gm_defs.vh");
}

unsigned Layout::operator()(const std::string &name) {
  auto found = values_.find(name);
  if (found != values_.end()) return unsigned(found->second);
  if (missing_.find(name) == std::string::npos) missing_ += " " + name;
  return 0;
}

LoopCheck::LoopCheck(Testbench &bench) : bench_(bench) {}

void LoopCheck::fail(const std::string &reason) { bench_.fail("loop predictor: " + reason); }

bool LoopCheck::probes() {
  std::string error;
  if (!layout_.load(error)) {
    fail(error);
    return false;
  }
  const std::string unit = "TOP.gm_ifu.u_lp.";
  enabled_ = Probe(unit + "gm_cfg_lp_en");
  partition_ = Probe(unit + "gm_cfg_part_en");
  owner_ = Probe(unit + "gm_cfg_owner");
  flush_ = Probe(unit + "gm_cfg_flush");
  pc_ = Probe(unit + "gm_iag_lp_pc");
  dinfo_valid_ = Probe(unit + "gm_iag_lp_dinfo_valid");
  dinfo_ = Probe(unit + "gm_iag_lp_dinfo");
  hit_ = Probe(unit + "gm_lp_hit_p0");
  override_ = Probe(unit + "gm_lp_ovr_p0");
  direction_ = Probe(unit + "gm_lp_dir_p0");
  meta_ = Probe(unit + "gm_lp_meta_p0");
  advance_ = Probe(unit + "gm_iag_lp_adv");
  reach_ = Probe(unit + "gm_iag_lp_reach");
  taken_ = Probe(unit + "gm_iag_lp_taken");
  record_valid_ = Probe(unit + "gm_ghm_trn_lp_valid");
  ready_probe_ = Probe(unit + "gm_lp_trn_ready");
  stat_override_ = Probe(unit + "gm_lp_stat_ovr");
  stat_wrong_ = Probe(unit + "gm_lp_stat_wrong");
  valid_ = Probe(unit + "gm_lp_valid_q");
  load_ = Probe(unit + "gm_iag_lp_load");
  fix_ = Probe(unit + "gm_iag_lp_fix");
  // the FTQ entry of the block in final selection
  selection_idx_ = Probe("TOP.gm_ifu.u_iag.gm_iag_idx_q");
  fix_reach_ = Probe(unit + "gm_iag_lp_fix_reach");
  fix_taken_ = Probe(unit + "gm_iag_lp_fix_taken");
  record_ = WideProbe(unit + "gm_ghm_trn_lp_rec");
  snapshot_ = WideProbe(unit + "gm_lp_snap_p0");
  bool ok = true;
  for (const Probe *probe : {&enabled_, &partition_, &owner_, &flush_, &pc_, &dinfo_valid_, &dinfo_, &hit_, &override_,
                             &direction_, &meta_, &advance_, &reach_, &taken_, &record_valid_, &ready_probe_,
                             &stat_override_, &stat_wrong_, &valid_, &load_, &fix_, &selection_idx_}) {
    if (!probe->found()) {
      fail("observation point " + probe->path() + " is missing");
      ok = false;
    }
  }
  for (const WideProbe *probe : {&record_, &snapshot_}) {
    if (!probe->found()) {
      fail("observation point " + probe->path() + " is missing");
      ok = false;
    }
  }
  for (const Probe *probe : {&bench_.block_valid_, &bench_.training_queue_, &bench_.iag_directions_}) {
    if (!probe->found()) {
      fail("observation point " + probe->path() + " is missing");
      ok = false;
    }
  }
  if (!ok) return false;

  struct Width {
    const char *what;
    unsigned seen;
    std::string expected;
  };
  for (const Width &width : {Width{"gm_ghm_trn_lp_rec", record_.width(), "GM_TR_W"},
                             Width{"gm_lp_snap_p0", snapshot_.width(), "GM_LP_SNAP_W"},
                             Width{"gm_lp_meta_p0", meta_.width(), "GM_LP_META_W"},
                             Width{"gm_iag_lp_dinfo", dinfo_.width(), "GM_DINFO_W"},
                             Width{"gm_lp_valid_q", valid_.width(), "GM_LP_ENTRIES"}}) {
    unsigned expected = layout_(width.expected);
    if (width.seen != expected) {
      fail(std::string(width.what) + " is " + std::to_string(width.seen) + " bits wide, " + width.expected + " is " +
           std::to_string(expected));
      ok = false;
    }
  }
  for (const char *name : {"GM_TR_PC_LSB", "GM_TR_PDI_LSB", "GM_TR_PDIV_BIT", "GM_TR_DINFO_LSB", "GM_TR_PTAKEN_LSB",
                           "GM_TR_RTAKEN_LSB", "GM_TR_RVALID_LSB", "GM_TR_OWNER_LSB", "GM_TR_CBPM_LSB",
                           "GM_CBP_META_TAKEN_LSB", "GM_TR_LPM_LSB", "GM_LP_MS_W", "GM_LP_MS_HIT_BIT",
                           "GM_LP_MS_OVR_BIT", "GM_LP_MS_WAY_LSB", "GM_LP_MS_OFF_LSB", "GM_LP_MS_ALLOC_LSB",
                           "GM_LP_MS_CNT_LSB", "GM_LP_MS_SET_LSB", "GM_LP_CNT_W", "GM_FL_LP", "GM_VA_W", "GM_OWNER_W"})
    layout_(name);
  if (!layout_.missing().empty()) {
    fail("the include files give no value for" + layout_.missing());
    ok = false;
  }
  if (layout_("GM_LP_ENTRIES") != kLoopEntries || layout_("GM_LP_CNT_W") != 12) {
    fail("the loop predictor geometry in gm_lp_defs.vh differs from the specification");
    ok = false;
  }
  count_width_ = layout_("GM_LP_CNT_W");
  ftq_entries_ = bench_.options_.ftq_entries;
  stands_.assign(ftq_entries_, LoopStand());
  committed_early_.assign(ftq_entries_, false);
  if (bench_.options_.lp_flush_phase) {
    phase_pc_ = bench_.image_.symbol("lp_phase2");
    if (!phase_pc_) {
      fail("the program has no lp_phase2 symbol for the flush");
      ok = false;
    }
  }
  if (bench_.options_.flush_runs) {
    run_pc_ = bench_.image_.symbol("lp_run");
    if (!run_pc_) {
      fail("the program has no lp_run symbol for the flushes");
      ok = false;
    }
  }
  if (!bench_.options_.loop_dump.empty()) {
    dump_ = std::fopen(bench_.options_.loop_dump.c_str(), "w");
    if (!dump_) {
      fail("cannot write " + bench_.options_.loop_dump);
      ok = false;
    }
  }
  ready_ = ok;
  return ok;
}

void LoopCheck::reset() {
  model_.reset();
  stands_.assign(ftq_entries_, LoopStand());
  committed_early_.assign(ftq_entries_, false);
  committed_.clear();
  released_.clear();
  pending_.clear();
  redirect_ = LoopRedirect();
  count_checks_pending_ = 0;
  have_before_ = false;
  sampled_ = false;
  uncertain_ = 0;
  final_state_ = 0;
  held_ = Held();
}

void LoopCheck::sample() {
  sampled_ = false;
  if (!ready_ || bench_.cycle_ < bench_.reset_release_) return;
  LoopPorts &p = now_;
  p.enabled = enabled_.read();
  p.partition = partition_.read();
  p.owner = unsigned(owner_.read());
  p.flush = (flush_.read() >> layout_("GM_FL_LP")) & 1;
  p.pc = pc_.read();
  p.dinfo_valid = dinfo_valid_.read();
  p.dinfo = dinfo_.read();
  p.hit = unsigned(hit_.read());
  p.override_bits = unsigned(override_.read());
  p.direction = unsigned(direction_.read());
  p.meta = meta_.read();
  p.advance = advance_.read();
  p.reach = unsigned(reach_.read());
  p.taken = unsigned(taken_.read());
  p.record_valid = record_valid_.read();
  p.ready = ready_probe_.read();
  record_.read(p.record);
  p.stat_override = unsigned(stat_override_.read());
  p.stat_wrong = unsigned(stat_wrong_.read());
  snapshot_.read(p.snapshot);
  p.valid = valid_.read();
  p.load = load_.read();
  p.fix = fix_.read();
  p.alloc_idx = unsigned(selection_idx_.read());
  p.block_valid = bench_.block_valid_.read();
  p.way_hits = bench_.way_matches_.found() ? unsigned(bench_.way_matches_.read()) : 0;
  p.predicted_way = unsigned(bench_.predicted_way_.read() & 1);
  p.cbp_taken = unsigned(bench_.iag_directions_.read());
  sampled_ = true;
  // gm_lp takes a record in the cycle it reaches an empty queue, so a drop names the blocks committed the
  // shortest commit-to-take delay before it
  if (bench_.training_drop_.found() && bench_.training_drop_.read()) {
    unsigned drops = unsigned(bench_.training_drop_.read());
    last_drop_cycle_ = bench_.cycle_;
    for (size_t i = committed_.size(); i > 0 && drops; i--) {
      if (committed_[i - 1].cycle + record_delay_ != bench_.cycle_) continue;
      bench_.note("loop: training drop of the record of block %llx", (unsigned long long)committed_[i - 1].pc);
      committed_.erase(committed_.begin() + long(i - 1));
      drops_placed_++;
      drops--;
    }
    if (drops) metadata_unsure_ = true;
  }

  // a configuration change may reach the lookup a cycle later than the port shows it
  if (have_before_ && (p.enabled != before_.enabled || p.partition != before_.partition || p.owner != before_.owner))
    quiet_until_ = bench_.cycle_ + 3;
  if (have_before_ && (p.enabled != before_.enabled || p.partition != before_.partition))
    train_quiet_until_ = bench_.cycle_ + 3;
  before_ = p;
  have_before_ = true;
  loads_seen_ += p.load;
  port_overrides_ += (p.stat_override & 1) + ((p.stat_override >> 1) & 1);
  port_wrong_ += (p.stat_wrong & 1) + ((p.stat_wrong >> 1) & 1);

  check_counts();
}

LoopLookup LoopCheck::lookup_now() const {
  return model_.lookup(now_.pc, now_.dinfo_valid, now_.dinfo, now_.enabled, now_.partition, now_.owner);
}

void LoopCheck::compare_lookup(const LoopLookup &lookup) {
  if (bench_.cycle_ < quiet_until_) {
    lookups_skipped_++;
    return;
  }
  unsigned hit = 0, override_bits = 0, direction = 0;
  for (unsigned s = 0; s < 2; s++) {
    const LoopSlot &slot = lookup.slot[s];
    if (!slot.hit) continue;
    if ((uncertain_ >> (slot.set * kLoopWays + slot.way)) & 1) {
      lookups_skipped_++;
      return;
    }
    hit |= 1u << s;
    if (slot.override_used) {
      override_bits |= 1u << s;
      direction |= unsigned(slot.direction) << s;
    }
  }
  // a slot that misses in the model may hit an entry the model is unsure of
  for (unsigned s = 0; s < 2; s++) {
    const LoopSlot &slot = lookup.slot[s];
    if (slot.conditional && !slot.hit && ((uncertain_ >> (slot.set * kLoopWays)) & 15)) {
      lookups_skipped_++;
      return;
    }
  }
  lookups_compared_++;
  std::string difference;
  char text[200];
  // In the cycle that sets the counts back the loop predictor's port still shows the override of the live counts,
  // which final selection masks, and no probe shows the masked one, so only the hits and the recorded counts are
  // compared there.
  bool load_cycle = now_.load;
  if (hit != now_.hit ||
      (!load_cycle && (override_bits != now_.override_bits || ((direction ^ now_.direction) & override_bits)))) {
    std::snprintf(text, sizeof text, "hit %u override %u direction %u, model hit %u override %u direction %u", now_.hit,
                  now_.override_bits, now_.direction & now_.override_bits, hit, override_bits, direction);
    difference = text;
  } else {
    unsigned width = layout_("GM_LP_MS_W");
    for (unsigned s = 0; s < 2 && difference.empty(); s++) {
      const LoopSlot &slot = lookup.slot[s];
      if (!slot.hit) continue;
      uint64_t field = now_.meta >> (s * width);
      unsigned way = unsigned((field >> layout_("GM_LP_MS_WAY_LSB")) & 3);
      unsigned offset = unsigned((field >> layout_("GM_LP_MS_OFF_LSB")) & 15);
      unsigned allocation = unsigned((field >> layout_("GM_LP_MS_ALLOC_LSB")) & 255);
      unsigned count = unsigned((field >> layout_("GM_LP_MS_CNT_LSB")) & kLoopCountMax);
      unsigned set = unsigned((field >> layout_("GM_LP_MS_SET_LSB")) & 7);
      bool hit_bit = (field >> layout_("GM_LP_MS_HIT_BIT")) & 1;
      // the count of an entry that is not synced reaches no prediction and is not compared
      bool synced = model_.entry(slot.set * kLoopWays + slot.way).synced;
      if (!hit_bit || way != slot.way || set != slot.set || offset != slot.offset || allocation != slot.allocation ||
          (synced && count != slot.count)) {
        std::snprintf(text, sizeof text,
                      "slot %u metadata hit %d set %u way %u offset %u allocation %u count %u, model set %u way %u "
                      "offset %u allocation %u count %u",
                      s, hit_bit, set, way, offset, allocation, count, slot.set, slot.way, slot.offset,
                      slot.allocation, slot.count);
        difference = text;
      }
    }
  }
  if (difference.empty()) return;
  lookup_mismatches_++;
  std::snprintf(text, sizeof text, "lookup of block %llx (decode information %06llx%s, owner %02x): ",
                (unsigned long long)now_.pc, (unsigned long long)now_.dinfo, now_.dinfo_valid ? "" : " not valid",
                now_.owner);
  fail(text + difference);
}

void LoopCheck::redirect(const LoopRedirect &redirect) {
  if (!ready_) return;
  if (redirect_.active) {
    fail("two redirects seen in one cycle");
    return;
  }
  redirect_ = redirect;
  redirect_.active = true;
  // the released entry takes the serializing commit's place in the commit order
  if (redirect.kind == LoopRedirect::serialize) {
    const LoopStand &stand = stands_[redirect.ftq_idx % ftq_entries_];
    committed_.push_back(Committed{stand.stood ? stand.lookup.pc : 0, generation_});
    released_.push_back(redirect.ftq_idx % ftq_entries_);
    bench_.note("loop: released entry %u of block %llx in the commit order", redirect.ftq_idx,
                (unsigned long long)(stand.stood ? stand.lookup.pc : 0));
  }
}

// the slots of the block as predecode finds them in memory
bool LoopCheck::misfetch_fix(const LoopStand &stand, LoopFix &fix, bool gone[2], LoopCorrected &corrected,
                             bool known_slot[2]) {
  struct Found {
    bool valid = false;
    bool conditional = false;
    unsigned offset = 0;
  } found[2];
  uint64_t start = stand.lookup.pc;
  uint64_t limit = block_limit(start);
  bool no_bypass = bench_.ctrl_active_ & kCtrlPolicy;
  unsigned ctis = 0;

  // predecode carries the straddle from the block before, which the program's own path shows better than
  // the predicted decode information
  if (lengths_.empty())
    for (const Step &step : bench_.steps_)
      if (!step.trap) lengths_[step.pc] = insn_length(uint32_t(step.bits & 0xffff));
  bool straddle = stand.lookup.straddle;
  auto before = lengths_.find(start - 2);
  if (before != lengths_.end() && before->second == 4)
    straddle = true;
  else if (lengths_.count(start))
    straddle = false;
  if (straddle != stand.lookup.straddle) straddle_fixes_++;
  uint64_t pc = straddle ? start - 2 : start;
  while (pc + 2 <= limit) {
    Translation low = translate(bench_.image_, bench_.mode_, pc);
    if (!low.ok) return false;
    uint32_t bits = bench_.image_.read16(low.physical);
    unsigned length = insn_length(bits);
    if (pc + length > limit) break;
    if (length == 4) {
      Translation high = translate(bench_.image_, bench_.mode_, pc + 2);
      if (!high.ok) return false;
      bits |= uint32_t(bench_.image_.read16(high.physical)) << 16;
    }
    Insn insn = decode(bits);
    if (is_cti(insn.cti)) {
      ctis++;
      unsigned slot = (!no_bypass && ctis == 1 && insn.cti == Cti::cond) ? 0 : 1;
      found[slot].valid = true;
      found[slot].conditional = insn.cti == Cti::cond;
      found[slot].offset = unsigned((pc + length - 2 - start) / 2);
      if (slot == 1) break;
    }
    pc += length;
  }
  // direction of each corrected slot, unknown where an override of another branch decided it
  bool known[2];
  for (unsigned k = 0; k < 2; k++) {
    const LoopSlot &slot = stand.lookup.slot[k];
    bool same = slot.conditional && found[k].conditional && found[k].offset == slot.offset;
    known[k] = same || !(slot.hit && slot.override_used);
  }
  // an entry found for a branch that the lookup missed overrides its corrected slot as a lookup would
  bool direction[2] = {stand.direction[0], stand.direction[1]};
  for (unsigned k = 0; k < 2 && bench_.options_.loop_misfetch_lookup; k++) {
    if (!found[k].conditional) continue;
    bool used = false;
    for (unsigned s = 0; s < 2; s++)
      used = used || (stand.lookup.slot[s].hit && stand.lookup.slot[s].offset == found[k].offset);
    if (used) continue;
    LoopSlot entry = model_.find(stand.lookup, found[k].offset, now_.enabled, now_.partition);
    if (!entry.hit || !entry.override_used) continue;
    direction[k] = entry.direction;
    known[k] = true;
  }
  bool first_taken = found[0].conditional && direction[0];
  for (unsigned k = 0; k < 2; k++) {
    corrected.conditional[k] = found[k].conditional;
    corrected.offset[k] = found[k].offset;
    corrected.reach[k] = k == 0 || !first_taken;
    corrected.taken[k] = direction[k];
    known_slot[k] = known[k] && (k == 0 || !found[0].conditional || known[0]);
  }
  for (unsigned s = 0; s < 2; s++) {
    const LoopSlot &slot = stand.lookup.slot[s];
    int at = -1;
    if (slot.conditional && !stand.gone[s])
      for (unsigned k = 0; k < 2 && at < 0; k++)
        if (found[k].conditional && found[k].offset == slot.offset) at = int(k);
    gone[s] = slot.conditional && at < 0;
    if (at < 0) continue;
    if (slot.hit && (!known[at] || (at == 1 && !known[0]))) return false;
    fix.reach[s] = at == 0 || !first_taken;
    fix.taken[s] = direction[at];
  }
  return true;
}

void LoopCheck::apply_redirect() {
  LoopRedirect redirect = redirect_;
  redirect_ = LoopRedirect();
  unsigned m = redirect.ftq_idx % ftq_entries_;
  LoopStand &stand = stands_[m];
  static const char *const names[] = {"mispredict", "misfetch", "serializing commit", "refetch"};
  redirect_name_ = std::string(names[redirect.kind]) + " of entry " + std::to_string(m);
  // a refetch leaves every count as it is, which is checked too
  if (redirect.kind == LoopRedirect::refetch) {
    count_checks_pending_ = 2;
    first_difference_.clear();
    return;
  }

  // a redirect at a corrected block whose lookup met counts that its own restore changed
  if (x_changed_.size() == ftq_entries_ && x_changed_[m]) {
    x_redirects_++;
    x_changed_[m] = false;
  }

  // a block still in final selection never made its own update, so the live counts are its own
  bool in_selection = now_.block_valid && now_.alloc_idx == m && !now_.advance;
  LoopLookup lookup;
  bool taken[2] = {false, false};
  if (in_selection) {
    restore_moved_.resize(ftq_entries_, false);
    restore_moved_[m] = false;
    selection_redirects_++;
    bench_.note("loop: redirect of entry %u in final selection, its last stand %s at cycle %llu of block %llx", m,
                stand.stood ? "standing" : "released", (unsigned long long)stand.cycle,
                (unsigned long long)stand.lookup.pc);
    if (stand.stood) {
      lookup = stand.lookup;
      taken[0] = stand.direction[0];
      taken[1] = stand.direction[1];
    } else {
      lookup = held_.same(now_) ? held_.lookup : lookup_now();
      for (unsigned s = 0; s < 2; s++) {
        const LoopSlot &slot = lookup.slot[s];
        taken[s] = slot.hit && slot.override_used ? slot.direction : bool((now_.cbp_taken >> s) & 1);
      }
    }
  } else {
    if (!stand.stood) {
      fail(redirect_name_ + " names a block the model never saw stand");
      return;
    }
    std::vector<unsigned> live = model_.counts();
    model_.load(stand.counts);
    restored_changed_ = 0;
    for (unsigned e = 0; e < kLoopEntries; e++)
      if (model_.entry(e).valid && model_.entry(e).synced && live[e] != model_.entry(e).count)
        restored_changed_ |= 1ull << e;
    restores_++;
    restore_moved_.resize(ftq_entries_, false);
    restore_moved_[m] = restored_changed_ != 0;
    if (bench_.cycle_ <= stand.cycle + 2) young_redirects_++;
    redirect_ages_[std::min<uint64_t>(bench_.cycle_ - stand.cycle, 7)]++;
    lookup = stand.lookup;
    taken[0] = stand.direction[0];
    taken[1] = stand.direction[1];
  }
  // nothing younger than a block in final selection has stood
  if (!in_selection) {
    std::string squashed;
    for (unsigned e = 0; e < ftq_entries_; e++) {
      LoopStand &other = stands_[e];
      if (!other.stood || other.sequence <= stand.sequence) continue;
      other.stood = false;
      squashed += " " + std::to_string(e);
    }
    bench_.note("loop: %s (stand %llu at cycle %llu) squashes entries%s", redirect_name_.c_str(),
                (unsigned long long)stand.sequence, (unsigned long long)stand.cycle, squashed.c_str());
  }

  if (redirect.kind == LoopRedirect::misfetch) stand.misfetched = true;
  LoopFix fix;
  bool moved_gone[2] = {false, false};
  LoopCorrected corrected;
  bool known[2] = {true, true};
  if (redirect.kind == LoopRedirect::misfetch) {
    LoopStand probe = stand;
    probe.lookup = lookup;
    probe.direction[0] = taken[0];
    probe.direction[1] = taken[1];
    bool sure = misfetch_fix(probe, fix, moved_gone, corrected, known);
    if (!bench_.options_.loop_misfetch_lookup) {
      if (!sure) {
        for (unsigned s = 0; s < 2; s++)
          if (lookup.slot[s].hit) uncertain_ |= 1ull << (lookup.slot[s].set * kLoopWays + lookup.slot[s].way);
        uncertain_events_++;
        return;
      }
      for (unsigned s = 0; s < 2; s++)
        if (moved_gone[s]) stand.gone[s] = true;
    } else if (!sure) {
      for (unsigned s = 0; s < 2; s++)
        if (lookup.slot[s].hit) uncertain_ |= 1ull << (lookup.slot[s].set * kLoopWays + lookup.slot[s].way);
      uncertain_events_++;
      // the branches the lookup missed are still looked up, and the metadata rewritten
      bool none[2] = {false, false};
      uint64_t unsure = 0;
      LoopLookup rewritten = model_.misfetch(lookup, corrected, none, now_.enabled, now_.partition, unsure);
      uncertain_ |= unsure;
      if (!in_selection) {
        stand.lookup = rewritten;
        stand.rewritten = true;
        for (unsigned s = 0; s < 2; s++) stand.gone[s] = rewritten.slot[s].hit && moved_gone[s];
      }
      return;
    }
  } else {
    bool none[2] = {false, false};
    fix = LoopModel::redirect_fix(lookup, taken, in_selection ? none : stand.gone,
                                  redirect.kind == LoopRedirect::serialize, redirect.offset, redirect.taken);
  }
  if (bench_.options_.verbose) {
    std::string counts;
    for (unsigned e = 0; e < kLoopEntries; e++)
      if (model_.entry(e).valid) counts += " " + std::to_string(e) + ":" + std::to_string(model_.entry(e).count);
    bench_.note("loop: %s restored%s, fix reach %d%d taken %d%d (design's repair inputs reach %llx taken %llx), "
                "counts%s",
                redirect_name_.c_str(), in_selection ? " (in selection, no load)" : "", fix.reach[0], fix.reach[1],
                fix.taken[0], fix.taken[1], (unsigned long long)fix_reach_.read(), (unsigned long long)fix_taken_.read(),
                counts.c_str());
  }
  if (model_.correct(lookup, fix, now_.partition)) corrections_++;

  // a misfetch also counts the branches its block's lookup missed, and rewrites the block's metadata
  bool rewrote = false;
  bool rewritten_gone[2] = {false, false};
  if (redirect.kind == LoopRedirect::misfetch && bench_.options_.loop_misfetch_lookup) {
    uint64_t unsure = 0;
    LoopLookup rewritten = model_.misfetch(lookup, corrected, known, now_.enabled, now_.partition, unsure);
    uncertain_ |= unsure;
    if (unsure) uncertain_events_++;
    for (unsigned t = 0; t < 2; t++) {
      const LoopSlot &slot = rewritten.slot[t];
      bool held = false;
      for (unsigned k = 0; k < 2; k++) held = held || (corrected.conditional[k] && corrected.offset[k] == slot.offset);
      rewritten_gone[t] = slot.hit && !held;
      bool was_hit = false;
      for (unsigned s = 0; s < 2; s++) was_hit = was_hit || (lookup.slot[s].hit && lookup.slot[s].offset == slot.offset);
      if (slot.hit && held && !was_hit) misfetch_found_++;
      if (slot.hit && held && was_hit && !(lookup.slot[t].hit && lookup.slot[t].offset == slot.offset)) misfetch_moved_++;
    }
    if (bench_.options_.verbose)
      bench_.note("loop: misfetch of entry %u rewrites metadata hit %d%d offset %u/%u way %u/%u count %u/%u", m,
                  rewritten.slot[0].hit, rewritten.slot[1].hit, rewritten.slot[0].offset, rewritten.slot[1].offset,
                  rewritten.slot[0].way, rewritten.slot[1].way, rewritten.slot[0].count, rewritten.slot[1].count);
    lookup = rewritten;
    rewrote = true;
    if (!in_selection) {
      stand.lookup = rewritten;
      stand.rewritten = true;
      for (unsigned s = 0; s < 2; s++) {
        stand.gone[s] = rewritten_gone[s];
        if (corrected.conditional[s]) stand.direction[s] = corrected.taken[s];
      }
    }
  }
  x_pending_ = !in_selection;
  held_x_pending_ = true;

  // the corrected record holds the directions of the repeated selection, so a later redirect of the same
  // entry (an older slot after a younger one) reaches a slot in the direction this one gave it
  if (redirect.kind == LoopRedirect::mispredict && !in_selection)
    for (unsigned s = 0; s < 2; s++)
      if (fix.reach[s]) stand.direction[s] = fix.taken[s];
  count_checks_pending_ = 2;
  first_difference_.clear();

  // the corrected block leaves final selection through the repair, which stands for its own update
  if (in_selection) {
    bool gone[2] = {stand.stood && stand.gone[0], stand.stood && stand.gone[1]};
    if (redirect.kind == LoopRedirect::misfetch)
      for (unsigned s = 0; s < 2; s++) gone[s] = rewrote ? rewritten_gone[s] : moved_gone[s];
    stand = LoopStand();
    stand.stood = true;
    stand.sequence = ++sequence_;
    stand.cycle = bench_.cycle_;
    stand.lookup = lookup;
    stand.rewritten = rewrote;
    stand.misfetched = redirect.kind == LoopRedirect::misfetch;
    for (unsigned s = 0; s < 2; s++) {
      // a misfetch leaves each slot position's direction, whichever branch the position now holds
      bool moved = rewrote;
      stand.taken[s] = stand.direction[s] =
          moved ? (corrected.conditional[s] ? corrected.taken[s] : taken[s]) : fix.reach[s] ? fix.taken[s] : taken[s];
      stand.gone[s] = gone[s];
    }
    stand.counts = model_.counts();
  }
}


void LoopCheck::train() {
  if (!now_.record_valid || !now_.ready) {
    if (now_.stat_override || now_.stat_wrong) {
      stat_mismatches_++;
      fail("status override " + std::to_string(now_.stat_override) + " wrong " + std::to_string(now_.stat_wrong) +
           " in a cycle without a record");
    }
    return;
  }
  records_++;
  const std::vector<uint32_t> &r = now_.record;
  LoopRecord record;
  record.pc = field_of(r, layout_("GM_TR_PC_LSB"), layout_("GM_VA_W"));
  record.owner = unsigned(field_of(r, layout_("GM_TR_OWNER_LSB"), layout_("GM_OWNER_W")));
  bool predecoded = field_of(r, layout_("GM_TR_PDIV_BIT"), 1);
  uint64_t dinfo = field_of(r, layout_(predecoded ? "GM_TR_PDI_LSB" : "GM_TR_DINFO_LSB"), 21);
  unsigned resolved = unsigned(field_of(r, layout_("GM_TR_RVALID_LSB"), 2));
  unsigned taken = unsigned(field_of(r, layout_("GM_TR_RTAKEN_LSB"), 2));
  unsigned predicted = unsigned(field_of(r, layout_("GM_TR_PTAKEN_LSB"), 2));
  unsigned cbp = unsigned(field_of(r, layout_("GM_TR_CBPM_LSB") + layout_("GM_CBP_META_TAKEN_LSB"), 2));
  uint64_t meta = field_of(r, layout_("GM_TR_LPM_LSB"), 2 * layout_("GM_LP_MS_W"));
  unsigned width = layout_("GM_LP_MS_W");
  for (unsigned s = 0; s < 2; s++) {
    uint64_t field = meta >> (s * width);
    record.conditional[s] = dinfo_conditional(dinfo, s);
    record.offset[s] = dinfo_offset(dinfo, s);
    record.resolved[s] = (resolved >> s) & 1;
    record.taken[s] = (taken >> s) & 1;
    record.predicted[s] = (predicted >> s) & 1;
    record.cbp_taken[s] = (cbp >> s) & 1;
    record.hit[s] = (field >> layout_("GM_LP_MS_HIT_BIT")) & 1;
    record.override_used[s] = record.hit[s] && ((field >> layout_("GM_LP_MS_OVR_BIT")) & 1);
    record.way[s] = unsigned((field >> layout_("GM_LP_MS_WAY_LSB")) & 3);
    record.lookup_offset[s] = unsigned((field >> layout_("GM_LP_MS_OFF_LSB")) & 15);
    record.allocation[s] = unsigned((field >> layout_("GM_LP_MS_ALLOC_LSB")) & 255);
    record.count[s] = unsigned((field >> layout_("GM_LP_MS_CNT_LSB")) & kLoopCountMax);
  }

  // The record's place in the commit order says whether a flush came after it. Records of blocks
  // from before a flush may be discarded on the way, so a block committed since the last flush is
  // preferred, and a record is taken as one from before the flush only when no such block matches.
  uint64_t generation = generation_;
  bool matched = false;
  size_t limit = std::min<size_t>(committed_.size(), 256);
  size_t found = limit;
  for (size_t i = 0; i < limit && found == limit; i++)
    if (committed_[i].pc == record.pc && committed_[i].generation == generation_) found = i;
  for (size_t i = 0; i < limit && found == limit; i++)
    if (committed_[i].pc == record.pc) found = i;
  if (found < limit) {
    record_delay_ = std::min<uint64_t>(record_delay_, bench_.cycle_ - committed_[found].cycle);
    if (metadata_unsure_)
      metadata_skipped_ += committed_[found].rewritten;
    else if (committed_[found].rewritten)
      check_metadata(record, committed_[found].lookup);
    // every block committed before the drop has had its record once nothing is pending
    if (metadata_unsure_ && found + 1 == committed_.size()) metadata_unsure_ = false;
    record.misfetched = committed_[found].misfetched;
    // the recorded direction of a slot that the misfetch's metadata overrides is the override's
    if (committed_[found].rewritten && !metadata_unsure_)
      for (unsigned s = 0; s < 2; s++) {
        const LoopSlot &slot = committed_[found].lookup.slot[s];
        if (!slot.hit || !slot.override_used || !record.override_used[s] || record.lookup_offset[s] != slot.offset)
          continue;
        misfetch_directions_ += record.predicted[s] != slot.direction;
        record.predicted[s] = slot.direction;
      }
    for (size_t i = 0; i < found; i++) discarded_before_ += committed_[i].generation < generation_;
    generation = committed_[found].generation;
    committed_.erase(committed_.begin(), committed_.begin() + long(found) + 1);
    matched = true;
  }
  if (!matched) records_unmatched_++;
  bool stale = generation < generation_;
  bench_.note("loop: record of block %llx, %s, generation %llu of %llu, %zu blocks left in the commit order, "
              "metadata %llx",
              (unsigned long long)record.pc, matched ? "matched" : "not matched", (unsigned long long)generation,
              (unsigned long long)generation_, committed_.size(), (unsigned long long)meta);
  records_stale_ += stale;
  records_disabled_ += !now_.enabled;

  // the status outputs follow from the record alone
  unsigned expect_override = 0, expect_wrong = 0;
  for (unsigned s = 0; s < 2 && !stale; s++) {
    if (!record.conditional[s] || !record.resolved[s] || !record.override_used[s]) continue;
    expect_override |= 1u << s;
    expect_wrong |= unsigned(record.predicted[s] != record.taken[s]) << s;
  }
  if (!stale) pending_.push_back(std::make_pair(bench_.cycle_ + bench_.options_.loop_train_delay, record));
  stat_overrides_ += (expect_override & 1) + (expect_override >> 1);
  if (expect_override)
    bench_.note("loop: status override %u wrong %u", expect_override, expect_wrong);
  stat_wrong_total_ += (expect_wrong & 1) + (expect_wrong >> 1);
  overrides_wrong_ += (expect_wrong & 1) + (expect_wrong >> 1);
  if (expect_override != now_.stat_override || expect_wrong != now_.stat_wrong) {
    stat_mismatches_++;
    char text[200];
    std::snprintf(text, sizeof text,
                  "record of block %llx%s: status override %u wrong %u, model override %u wrong %u",
                  (unsigned long long)record.pc, stale ? " (from before a flush)" : "", now_.stat_override,
                  now_.stat_wrong, expect_override, expect_wrong);
    fail(text);
  }
}

// the record of a misfetched block carries the metadata that the misfetch wrote
void LoopCheck::check_metadata(const LoopRecord &record, const LoopLookup &expected) {
  for (unsigned s = 0; s < 2; s++) {
    const LoopSlot &slot = expected.slot[s];
    if ((uncertain_ >> (slot.set * kLoopWays + slot.way)) & 1) return;
  }
  metadata_checks_++;
  for (unsigned s = 0; s < 2; s++) {
    const LoopSlot &slot = expected.slot[s];
    bool same = record.hit[s] == slot.hit;
    if (same && slot.hit) {
      unsigned index = slot.set * kLoopWays + slot.way;
      bool synced = model_.entry(index).synced && model_.entry(index).allocation == slot.allocation;
      same = record.way[s] == slot.way && record.lookup_offset[s] == slot.offset &&
             record.allocation[s] == slot.allocation && record.override_used[s] == slot.override_used &&
             (!synced || record.count[s] == slot.count);
    }
    if (same) continue;
    // two commits a cycle into a full queue leave the charge of a drop to one of them uncertain, so a
    // difference within a few hundred cycles of a drop is counted and not failed
    if (last_drop_cycle_ && bench_.cycle_ < last_drop_cycle_ + 256) {
      metadata_near_drops_++;
      return;
    }
    metadata_mismatches_++;
    char text[300];
    std::snprintf(text, sizeof text,
                  "record of misfetched block %llx, slot %u: hit %d way %u offset %u allocation %u override %d count "
                  "%u, the misfetch's metadata hit %d way %u offset %u allocation %u override %d count %u",
                  (unsigned long long)record.pc, s, record.hit[s], record.way[s], record.lookup_offset[s],
                  record.allocation[s], record.override_used[s], record.count[s], slot.hit, slot.way, slot.offset,
                  slot.allocation, slot.override_used, slot.count);
    fail(text);
    return;
  }
}

// training takes effect a fixed number of cycles after the record is taken, as the design may pipeline it
void LoopCheck::apply_training() {
  while (!pending_.empty() && pending_.front().first <= bench_.cycle_) {
    LoopRecord record = pending_.front().second;
    pending_.pop_front();
  {
    bool unsure = bench_.cycle_ < train_quiet_until_;
    LoopModel before = model_;
    LoopTraining training = model_.train(record, now_.enabled, now_.partition);
    for (unsigned s = 0; s < 2; s++) {
      if (!record.conditional[s] || !record.resolved[s]) continue;
      uint64_t address = LoopModel::branch_address(record.pc, record.offset[s]);
      const LoopEntry &entry = model_.entry(LoopModel::set_of(address) * kLoopWays + record.way[s]);
      bench_.note("loop record %llx slot %u hit %d ovr %d seen %u resolved %d predicted %d cbp %d: trip %u confidence %u "
                  "synced %d allocated %d",
                  (unsigned long long)record.pc, s, record.hit[s], record.override_used[s], record.count[s],
                  record.taken[s], record.predicted[s], record.cbp_taken[s], entry.trip, entry.confidence,
                  entry.synced, training.allocated);
    }
    for (unsigned s = 0; s < 2; s++) replaced_records_ += training.stale_entry[s] && record.hit[s];
    allocations_ += training.allocated;
    failed_allocations_ += training.aged;
    confident_ += training.confident;
    if (training.allocated) {
      uncertain_ &= ~(1ull << training.entry);
      unsigned set = training.entry / kLoopWays;
      unsigned tag = model_.entry(training.entry).tag;
      for (const LoopStand &stand : stands_) {
        if (!stand.stood) continue;
        bool same = false;
        for (unsigned s = 0; s < 2; s++)
          same = same || (stand.lookup.slot[s].conditional && stand.lookup.slot[s].set == set &&
                          stand.lookup.slot[s].tag == tag);
        if (same) {
          allocations_in_flight_++;
          break;
        }
      }
    }
    // around a change of LP_EN, PART_EN or the owner the design may apply the record under either setting
    if (unsure) {
      for (unsigned e = 0; e < kLoopEntries; e++) {
        const LoopEntry &a = before.entry(e), &b = model_.entry(e);
        if (a.valid != b.valid || a.trip != b.trip || a.confidence != b.confidence || a.synced != b.synced ||
            a.age != b.age || a.allocation != b.allocation)
          uncertain_ |= 1ull << e;
      }
      for (unsigned s = 0; s < 2; s++)
        if (record.conditional[s]) {
          uint64_t address = LoopModel::branch_address(record.pc, record.offset[s]);
          uncertain_ |= 15ull << (LoopModel::set_of(address) * kLoopWays);
        }
      uncertain_events_++;
    }
  }
  }
}

bool LoopCheck::counts_match(std::string &difference) const {
  unsigned width = count_width_;
  for (unsigned e = 0; e < kLoopEntries; e++) {
    if ((uncertain_ >> e) & 1) continue;
    bool valid = (now_.valid >> e) & 1;
    const LoopEntry &entry = model_.entry(e);
    unsigned count = unsigned(field_of(now_.snapshot, e * width, width));
    char text[160];
    if (valid != entry.valid) {
      std::snprintf(text, sizeof text, "entry %u (set %u way %u) valid %d, model %d", e, e / kLoopWays, e % kLoopWays,
                    valid, entry.valid);
      difference = text;
      return false;
    }
    if (valid && entry.synced && count != entry.count) {
      std::snprintf(text, sizeof text, "entry %u (set %u way %u%s) count %u, model %u", e, e / kLoopWays,
                    e % kLoopWays, entry.synced ? "" : ", not synced", count, entry.count);
      difference = text;
      return false;
    }
  }
  return true;
}

void LoopCheck::check_counts() {
  if (!count_checks_pending_) return;
  std::string difference;
  if (counts_match(difference)) {
    count_checks_++;
    count_checks_pending_ = 0;
    return;
  }
  if (first_difference_.empty()) first_difference_ = difference;
  bench_.note("loop: counts differ: %s; design valid bits %llx", difference.c_str(), (unsigned long long)now_.valid);
  if (--count_checks_pending_) return;
  count_checks_++;
  count_mismatches_++;
  fail("counts after the " + redirect_name_ + " (cycle " + std::to_string(bench_.cycle_) +
       "): " + first_difference_);
}

void LoopCheck::edge() {
  if (!ready_ || !sampled_) return;
  bool redirected = redirect_.active;
  if (redirected) apply_redirect();

  // the ports show every cycle's lookup, and a block waiting in final selection keeps its first one
  LoopLookup live = lookup_now();
  // a block predicted in the cycle that sets the counts back takes no override, and its lookup keeps the hits and
  // the set-back counts
  if (now_.load) {
    for (unsigned s = 0; s < 2; s++) live.slot[s].override_used = false;
    if (now_.advance || now_.block_valid) load_cycle_lookups_++;
  }
  LoopLookup lookup = live;
  bool present = now_.block_valid || now_.advance;
  if (redirected) held_.valid = false;
  unsigned held_cbp = now_.cbp_taken;
  if (present && held_.same(now_)) {
    lookup = held_.lookup;
    held_cbp = held_.cbp;
    held_lookups_++;
  } else if (present) {
    held_ = Held();
    held_.valid = true;
    held_.idx = now_.alloc_idx;
    held_.pc = now_.pc;
    held_.dinfo_valid = now_.dinfo_valid;
    held_.dinfo = now_.dinfo;
    held_.owner = now_.owner;
    held_.enabled = now_.enabled;
    held_.partition = now_.partition;
    held_.lookup = lookup;
    held_.cbp = now_.cbp_taken;
  }
  if (now_.advance || !now_.block_valid) held_.valid = false;

  // a block squashed by this cycle's redirect is not compared
  if (now_.advance || (now_.block_valid && !redirected)) compare_lookup(live);
  // the late way select in the two cases that differ from a plain hit of the predicted way
  if (now_.advance) {
    bool other_only = now_.way_hits == (1u << (1 - now_.predicted_way));
    for (unsigned s = 0; s < 2; s++) {
      bool used = live.slot[s].hit && live.slot[s].override_used;
      both_way_overrides_ += used && now_.way_hits == 3;
      other_way_overrides_ += used && other_only;
    }
  }

  bench_.note("loop: pc %llx dinfo %d/%06llx valid %d adv %d alloc %u reach %u taken %u hit %u/%u ovr %u/%u load %d fix %d "
              "record %d valid %llx flush %d en %d counts%s",
              (unsigned long long)now_.pc, now_.dinfo_valid, (unsigned long long)now_.dinfo, now_.block_valid,
              now_.advance, now_.alloc_idx, now_.reach, now_.taken, now_.hit,
              unsigned(live.slot[0].hit) | unsigned(live.slot[1].hit) << 1, now_.override_bits,
              unsigned(live.slot[0].hit && live.slot[0].override_used) |
                  unsigned(live.slot[1].hit && live.slot[1].override_used) << 1,
              now_.load, now_.fix, now_.record_valid, (unsigned long long)now_.valid, now_.flush, now_.enabled,
              [this]() {
                std::string text;
                if (!bench_.options_.verbose) return text;
                for (unsigned e = 0; e < kLoopEntries; e++)
                  if ((now_.valid >> e) & 1)
                    text += " " + std::to_string(e) + ":" + std::to_string(field_of(now_.snapshot, e * count_width_, count_width_)) + "/" +
                            std::to_string(model_.entry(e).count);
                return text;
              }().c_str());
  if (now_.advance) {
    bool reach[2] = {bool(now_.reach & 1), bool(now_.reach & 2)};
    bool taken[2] = {bool(now_.taken & 1), bool(now_.taken & 2)};
    std::vector<unsigned> before_counts = model_.counts();
    model_.advance(lookup, reach, taken, now_.partition);
    for (unsigned e = 0; e < kLoopEntries; e++)
      if (before_counts[e] != model_.entry(e).count)
        bench_.note("loop: stand of entry %u moves entry %u from %u to %u", now_.alloc_idx, e, before_counts[e],
                    model_.entry(e).count);
    for (unsigned s = 0; s < 2; s++) overrides_used_ += lookup.slot[s].hit && lookup.slot[s].override_used && reach[s];
    both_slots_ += lookup.slot[0].hit && lookup.slot[1].hit;
    // the corrected block, once it advances after a hold in the cycle after its redirect
    if (held_x_pending_) {
      held_x_pending_ = false;
      bool held = false;
      for (const RestartSample &sample : bench_.restarts_) held = held || (sample.hold_first && !sample.window.complete());
      if (held && (lookup.slot[0].hit || lookup.slot[1].hit)) held_x_hits_++;
    }
    // the first block to stand after a restore is the corrected block
    if (x_pending_) {
      bool changed = false;
      for (unsigned s = 0; s < 2; s++)
        changed = changed || (lookup.slot[s].hit &&
                              ((restored_changed_ >> (lookup.slot[s].set * kLoopWays + lookup.slot[s].way)) & 1));
      x_changed_.resize(ftq_entries_, false);
      x_changed_[now_.alloc_idx % ftq_entries_] = changed;
      x_pending_ = false;
      // a corrected block that hit an entry after final selection was held in the cycle after its redirect
    }
    LoopStand &stand = stands_[now_.alloc_idx % ftq_entries_];
    stand = LoopStand();
    stand.stood = true;
    stand.sequence = ++sequence_;
    stand.cycle = bench_.cycle_;
    stand.lookup = lookup;
    stand.taken[0] = taken[0];
    stand.taken[1] = taken[1];
    stand.cbp = held_cbp;
    for (unsigned s = 0; s < 2; s++) {
      const LoopSlot &slot = lookup.slot[s];
      stand.direction[s] = slot.hit && slot.override_used ? slot.direction : bool((now_.cbp_taken >> s) & 1);
    }
  }

  for (unsigned entry : released_) stands_[entry].stood = false;
  released_.clear();
  // a block committed before it stood holds no entry once it stands
  if (now_.advance && committed_early_[now_.alloc_idx % ftq_entries_]) {
    committed_early_[now_.alloc_idx % ftq_entries_] = false;
    stands_[now_.alloc_idx % ftq_entries_].stood = false;
  }

  // FLUSH.LP once the program reaches its second phase, applied by the next serializing commit
  if (phase_pc_ && !phase_flushed_ && bench_.arch_ < bench_.steps_.size() &&
      bench_.steps_[bench_.arch_].pc == phase_pc_ && bench_.apb_queue_.empty() && !bench_.apb_busy_) {
    ApbAccess write;
    write.write = true;
    write.address = kRegFlush;
    write.data = GM_IFU_FLUSH_LP_MASK;
    bench_.apb_queue_.push_back(write);
    bench_.flush_pending_ |= GM_IFU_FLUSH_LP_MASK;
    bench_.want_synthetic_ser_ = true;
    phase_flushed_ = true;
  }

  // after the learning runs, each run writes FLUSH, which the serializing commit at its end applies
  if (run_pc_ && bench_.arch_ < bench_.steps_.size() && bench_.steps_[bench_.arch_].pc == run_pc_ &&
      bench_.arch_ != run_step_) {
    run_step_ = bench_.arch_;
    if (++runs_ > kLearningRuns) {
      ApbAccess write;
      write.write = true;
      write.address = kRegFlush;
      write.data = bench_.options_.flush_runs;
      bench_.apb_queue_.push_back(write);
      bench_.flush_pending_ |= bench_.options_.flush_runs;
      run_flushes_++;
    }
  }

  train();
  // records still on their way into the entries come from blocks committed before the flush
  if (now_.flush) {
    discarded_before_ += pending_.size();
    pending_.clear();
  }
  apply_training();
  // LOOP_OVERRIDES and LOOP_WRONG are read during the run as well, and may lag the status outputs by a few cycles
  override_history_.push_back({stat_overrides_, stat_wrong_total_});
  while (override_history_.size() > 4) override_history_.pop_front();
  if (now_.record_valid) last_record_cycle_ = bench_.cycle_;
  if (!bench_.options_.loop_no_reads && bench_.cycle_ % 997 == 0 && bench_.apb_queue_.empty() && !bench_.apb_busy_ && !bench_.want_synthetic_ser_) {
    for (unsigned wrong = 0; wrong < 2; wrong++) {
      ApbAccess read;
      read.address = wrong ? GM_IFU_LOOP_WRONG : GM_IFU_LOOP_OVERRIDES;
      read.check = [this, wrong](uint32_t value) -> std::string {
        register_reads_++;
        for (const auto &seen : override_history_)
          if (value == uint32_t(wrong ? seen.second : seen.first)) return "";
        uint64_t model = wrong ? override_history_.back().second : override_history_.back().first;
        return std::string(wrong ? "LOOP_WRONG" : "LOOP_OVERRIDES") + " reads " + std::to_string(value) +
               " during the run, the model counts " + std::to_string(model) + " (within the last four cycles)";
      };
      bench_.apb_queue_.push_back(read);
    }
  }

  // an allocation in the cycle of the stand is part of the counts that the stand leaves
  if (now_.advance) stands_[now_.alloc_idx % ftq_entries_].counts = model_.counts();

  if (now_.flush) {
    bench_.note("loop: flush, valid bits before %llx", (unsigned long long)now_.valid);
    model_.flush();
    generation_++;
    flushes_++;
    uncertain_ = 0;
  }
}

void LoopCheck::committed(unsigned ftq_idx) {
  if (!ready_) return;
  LoopStand &stand = stands_[ftq_idx % ftq_entries_];
  Committed block;
  block.pc = stand.stood ? stand.lookup.pc : 0;
  block.generation = generation_;
  block.rewritten = stand.stood && stand.rewritten;
  block.misfetched = stand.stood && stand.misfetched;
  block.cycle = bench_.cycle_;
  block.lookup = stand.lookup;
  committed_.push_back(block);
  bench_.note("loop: committed entry %u of block %llx", ftq_idx, (unsigned long long)(stand.stood ? stand.lookup.pc : 0));
  // a redirect of the entry applied in the commit's cycle still needs its stand
  released_.push_back(ftq_idx % ftq_entries_);
  if (have_before_ && before_.block_valid && before_.alloc_idx % ftq_entries_ == ftq_idx % ftq_entries_ &&
      !stand.stood) {
    committed_early_[ftq_idx % ftq_entries_] = true;
    commits_before_stand_++;
    bench_.note("loop: entry %u committed while its block is in final selection", ftq_idx);
  }
  while (committed_.size() > 4096) committed_.pop_front();
}

void LoopCheck::branch(const Lane &lane, unsigned length, int64_t displacement, bool predicted_taken, bool taken,
                       size_t step) {
  if (!ready_) return;
  // the stand recorded under the lane's entry must be its block, which shows that gm_iag_alloc_idx names it
  const LoopStand &stand = stands_[lane.ftq_idx % ftq_entries_];
  if (stand.stood) {
    stand_checks_++;
    stand_mismatches_ += stand.lookup.pc != ((lane.pc + length - 2 - 2 * lane.offset) & ((1ull << 56) - 1));
  }
  // A block can be delivered while it still waits in final selection, before it stands, and its
  // entry's stand is then an older block's. Its prediction is that of its first lookup.
  uint64_t start = (lane.pc + length - 2 - 2 * lane.offset) & ((1ull << 56) - 1);
  const LoopLookup *looked = nullptr;
  unsigned cbp = 0;
  if (stand.stood && stand.lookup.pc == start) {
    looked = &stand.lookup;
    cbp = stand.cbp;
  } else if (held_.valid && held_.idx % ftq_entries_ == lane.ftq_idx % ftq_entries_ && held_.lookup.pc == start) {
    looked = &held_.lookup;
    cbp = held_.cbp;
  }

  // every branch on the committed path with the lookup behind its prediction, for the gain study
  if (dump_) {
    int at = -1;
    for (unsigned s = 0; s < 2 && looked && at < 0; s++)
      if (looked->slot[s].conditional && looked->slot[s].offset == lane.offset) at = int(s);
    const LoopSlot *slot = at >= 0 ? &looked->slot[at] : nullptr;
    std::fprintf(dump_, "%zu %d %d %d %d %d %d %d %u %u %u %u\n", step, slot ? int((cbp >> at) & 1) : -1,
                 int(predicted_taken), int(taken), looked ? (slot ? 1 : 0) : -1, slot && slot->hit,
                 slot && slot->hit && slot->override_used, slot && slot->hit && slot->synced,
                 slot && slot->hit ? slot->confidence : 0u, slot && slot->hit ? slot->count : 0u,
                 slot && slot->hit ? slot->trip : 0u, slot && slot->hit ? slot->desync_cause : 0u);
  }

  if (!looked) path_unknown_++;
  for (unsigned s = 0; s < 2 && looked; s++) {
    const LoopSlot &slot = looked->slot[s];
    if (!slot.hit || !slot.override_used || slot.offset != lane.offset) continue;
    path_overrides_++;
    path_wrong_ += slot.direction != taken;
  }

  if (displacement >= 0) return;
  LoopBranch &branch = branches_[lane.pc];
  bool wrong = predicted_taken != taken;
  bool overridden = false;
  for (unsigned s = 0; s < 2 && looked; s++) {
    const LoopSlot &slot = looked->slot[s];
    overridden = overridden || (slot.hit && slot.override_used && slot.offset == lane.offset);
  }
  if (!taken) {
    branch.exits++;
    branch.exits_wrong += wrong;
    branch.overridden_exits += overridden;
    int warmup = bench_.options_.loop_exits;
    if (wrong && warmup >= 0 && branch.exits > uint64_t(warmup)) branch.late_exits_wrong++;
  } else {
    branch.continues_wrong += wrong;
  }
  if (overridden && wrong) {
    branch.confident_wrong++;
    bench_.note("loop: branch %llx of entry %u delivered with direction %d and resolved %d with the override used",
                (unsigned long long)lane.pc, lane.ftq_idx, predicted_taken, taken);
  }
}

// A count from the model's overrides on the program's path. A dropped record can take away at most two slots, and
// a branch delivered without a known lookup may add one, so the register must lie between those bounds.
std::string LoopCheck::path_check(const char *name, uint32_t value, uint64_t expected) const {
  uint64_t lowest = expected - std::min<uint64_t>(expected, 2 * bench_.training_drops_);
  uint64_t highest = std::min<uint64_t>(expected + path_unknown_, 0xffffffffu);
  if (value >= lowest && value <= highest) return "";
  char text[300];
  std::snprintf(text, sizeof text,
                "%s reads %u at the end of the run, the model's overrides on the program's path give %llu (%llu to %llu "
                "with %llu training records dropped and %llu branches without a known lookup)",
                name, value, (unsigned long long)expected, (unsigned long long)lowest, (unsigned long long)highest,
                (unsigned long long)bench_.training_drops_, (unsigned long long)path_unknown_);
  return text;
}

// the status registers are read once the training queue has drained
bool LoopCheck::finished() {
  if (!ready_) return true;
  switch (final_state_) {
    case 0:
      if (bench_.training_queue_.read() || now_.record_valid) {
        final_quiet_ = bench_.cycle_;
        return false;
      }
      if (bench_.cycle_ < final_quiet_ + 16 || !bench_.apb_queue_.empty() || bench_.apb_busy_) return false;
      {
        ApbAccess read;
        read.address = GM_IFU_LOOP_OVERRIDES;
        read.expect_now = [this]() { return uint32_t(std::min<uint64_t>(stat_overrides_, 0xffffffffu)); };
        read.expect_mask = ~0u;
        read.what = "LOOP_OVERRIDES at the end of the run";
        if (bench_.options_.loop_wrong_check)
          read.check = [this](uint32_t value) { return path_check("LOOP_OVERRIDES", value, path_overrides_); };
        bench_.apb_queue_.push_back(read);
        read.address = GM_IFU_LOOP_WRONG;
        read.expect_now = [this]() { return uint32_t(std::min<uint64_t>(stat_wrong_total_, 0xffffffffu)); };
        read.what = "LOOP_WRONG at the end of the run";
        if (bench_.options_.loop_wrong_check)
          read.check = [this](uint32_t value) { return path_check("LOOP_WRONG", value, path_wrong_); };
        bench_.apb_queue_.push_back(read);
      }
      final_state_ = 1;
      return false;
    case 1:
      if (!bench_.apb_queue_.empty() || bench_.apb_busy_) return false;
      final_state_ = 2;
      return true;
    default:
      return true;
  }
}

void LoopCheck::report(std::string &text, bool &met) {
  if (dump_) {
    std::fclose(dump_);
    dump_ = nullptr;
  }
  if (!ready_) {
    met = false;
    text += "; loop predictor not observed";
    return;
  }
  uint64_t exits = 0, exits_wrong = 0, late = 0, confident_wrong = 0, continues_wrong = 0;
  std::string loops;
  for (const auto &entry : branches_) {
    const LoopBranch &branch = entry.second;
    exits += branch.exits;
    exits_wrong += branch.exits_wrong;
    late += branch.late_exits_wrong;
    confident_wrong += branch.confident_wrong;
    continues_wrong += branch.continues_wrong;
    if (branch.exits < 2) continue;
    char line[200];
    std::snprintf(line, sizeof line,
                  "  loop branch %llx: %llu exits, %llu mispredicted (%.3f per exit, %llu after warm-up), %llu "
                  "overridden, %llu false exits, %llu wrong with the override\n",
                  (unsigned long long)entry.first, (unsigned long long)branch.exits,
                  (unsigned long long)branch.exits_wrong, double(branch.exits_wrong) / double(branch.exits),
                  (unsigned long long)branch.late_exits_wrong, (unsigned long long)branch.overridden_exits,
                  (unsigned long long)branch.continues_wrong, (unsigned long long)branch.confident_wrong);
    loops += line;
  }
  std::fprintf(stderr, "%s: loop exits by branch (LP_EN %s)\n%s", bench_.options_.name.c_str(),
               bench_.options_.lp_off ? "cleared" : "set", loops.c_str());
  std::fprintf(stderr,
               "%s: loop predictor: %llu lookups compared (%llu skipped, %llu differ), %llu count checks after "
               "redirects (%llu differ), %llu records (%llu from before a flush, %llu unmatched, %llu with LP_EN "
               "clear, %llu status differences), %llu overrides used, %llu wrong, %llu allocations (%llu with "
               "the branch in flight, %llu failed), %llu records of replaced entries, %llu entries confident, "
               "%llu restores (%llu loads seen), %llu corrections, %llu redirects of the block in final selection, "
               "%llu within two cycles of the stand, %llu lookups with both slots hit, %llu saturations, %llu "
               "overrides on blocks with both BTB ways matching, %llu with only the other way matching, %llu flushes (%llu blocks from before one never reached the port), "
               "%llu unsure events, %llu register reads during the run\n",
               bench_.options_.name.c_str(), (unsigned long long)lookups_compared_,
               (unsigned long long)lookups_skipped_, (unsigned long long)lookup_mismatches_,
               (unsigned long long)count_checks_, (unsigned long long)count_mismatches_, (unsigned long long)records_,
               (unsigned long long)records_stale_, (unsigned long long)records_unmatched_,
               (unsigned long long)records_disabled_, (unsigned long long)stat_mismatches_,
               (unsigned long long)overrides_used_, (unsigned long long)overrides_wrong_,
               (unsigned long long)allocations_, (unsigned long long)allocations_in_flight_,
               (unsigned long long)failed_allocations_, (unsigned long long)replaced_records_,
               (unsigned long long)confident_, (unsigned long long)restores_, (unsigned long long)loads_seen_,
               (unsigned long long)corrections_, (unsigned long long)selection_redirects_,
               (unsigned long long)young_redirects_, (unsigned long long)both_slots_,
               (unsigned long long)model_.saturations(), (unsigned long long)both_way_overrides_,
               (unsigned long long)other_way_overrides_,
               (unsigned long long)flushes_, (unsigned long long)discarded_before_,
               (unsigned long long)uncertain_events_, (unsigned long long)register_reads_);

  std::fprintf(stderr, "%s: %llu blocks predicted in the cycle that sets the counts back, their override not compared\n",
               bench_.options_.name.c_str(), (unsigned long long)load_cycle_lookups_);
  std::fprintf(stderr, "%s: redirects by cycles since their block stood: 0 %llu, 1 %llu, 2 %llu, 3 %llu, 4 %llu, 5 %llu, "
               "6 %llu, 7 or more %llu\n", bench_.options_.name.c_str(), (unsigned long long)redirect_ages_[0],
               (unsigned long long)redirect_ages_[1], (unsigned long long)redirect_ages_[2],
               (unsigned long long)redirect_ages_[3], (unsigned long long)redirect_ages_[4],
               (unsigned long long)redirect_ages_[5], (unsigned long long)redirect_ages_[6],
               (unsigned long long)redirect_ages_[7]);
  std::fprintf(stderr, "%s: %llu redirects at a corrected block whose lookup hit a count that its restore changed\n",
               bench_.options_.name.c_str(), (unsigned long long)x_redirects_);
  std::fprintf(stderr, "%s: misfetch corrections: %llu entries found for branches the lookup missed, %llu hit slots "
               "moved to the other slot, %llu records of misfetched blocks checked (%llu differ, %llu skipped after training drops, %llu differences "
               "left unfailed near a drop, %llu drops placed at their block), %llu with the straddle taken from the "
               "program's path, %llu overridden slots whose record predicted another direction\n",
               bench_.options_.name.c_str(), (unsigned long long)misfetch_found_, (unsigned long long)misfetch_moved_,
               (unsigned long long)metadata_checks_, (unsigned long long)metadata_mismatches_,
               (unsigned long long)metadata_skipped_, (unsigned long long)metadata_near_drops_,
               (unsigned long long)drops_placed_,
               (unsigned long long)straddle_fixes_, (unsigned long long)misfetch_directions_);
  std::fprintf(stderr, "%s: %llu entries committed while their block was still in final selection\n",
               bench_.options_.name.c_str(), (unsigned long long)commits_before_stand_);
  std::fprintf(stderr, "%s: status outputs over the run: %llu overrides, %llu wrong; model %llu and %llu\n",
               bench_.options_.name.c_str(), (unsigned long long)port_overrides_, (unsigned long long)port_wrong_,
               (unsigned long long)stat_overrides_, (unsigned long long)stat_wrong_total_);
  std::fprintf(stderr, "%s: %llu conditional lanes found their block's stand under their entry, %llu did not\n",
               bench_.options_.name.c_str(), (unsigned long long)(stand_checks_ - stand_mismatches_),
               (unsigned long long)stand_mismatches_);
  if (!stand_checks_ || stand_mismatches_ * 100 > stand_checks_)
    fail("the stands recorded under gm_iag_idx_q do not match the delivered blocks (" +
         std::to_string(stand_mismatches_) + " of " + std::to_string(stand_checks_) + ")");
  if (!lookups_compared_) fail("no lookup was compared");
  if (!records_) fail("no training record was seen");
  if ((restores_ || corrections_) && !count_checks_) fail("redirects were applied and no count was checked");
  if (final_state_ != 2) fail("LOOP_OVERRIDES and LOOP_WRONG were not read at the end of the run");
  if (phase_pc_ && !phase_flushed_) fail("the program never reached lp_phase2, so FLUSH.LP was not written");
  if (run_pc_) {
    std::fprintf(stderr, "%s: %llu runs, FLUSH %03x written in %llu of them\n", bench_.options_.name.c_str(),
                 (unsigned long long)runs_, bench_.options_.flush_runs, (unsigned long long)run_flushes_);
    if (!run_flushes_) fail("no run after the learning runs, so FLUSH was never written");
  }
  if (bench_.options_.loop_exits >= 0) {
    if (late) fail(std::to_string(late) + " loop exits mispredicted after " +
                   std::to_string(bench_.options_.loop_exits) + " exits of their branch");
    if (confident_wrong) fail(std::to_string(confident_wrong) + " loop branches mispredicted with the override used");
  }
  const std::map<std::string, uint64_t> points = {
      {"override", overrides_used_}, {"override_wrong", overrides_wrong_}, {"allocation", allocations_},
      {"allocation_in_flight", allocations_in_flight_}, {"failed_allocation", failed_allocations_},
      {"replaced_record", replaced_records_}, {"restore", restores_}, {"selection_redirect", selection_redirects_},
      {"young_redirect", young_redirects_}, {"both_slots", both_slots_}, {"saturation", model_.saturations()},
      {"x_in_flight", x_redirects_}, {"tag_fix", other_way_overrides_}, {"both_ways", both_way_overrides_}, {"flush", flushes_}, {"stale_record", records_stale_},
      {"confident", confident_}, {"disabled_record", records_disabled_}, {"discarded", discarded_before_},
      {"misfetch_found", misfetch_found_}, {"misfetch_moved", misfetch_moved_}};
  for (const std::string &need : bench_.options_.loop_need) {
    if ((need == "tag_fix" || need == "both_ways") && (!bench_.way_matches_.found() || !bench_.predicted_way_.found())) {
      fail("event " + need + " needs " + bench_.way_matches_.path() + " and " + bench_.predicted_way_.path() +
           ", which are missing");
      continue;
    }
    auto found = points.find(need);
    if (found == points.end()) fail("unknown event " + need);
    else if (!found->second) fail("event " + need + " never happened");
  }
  char figure[300];
  std::snprintf(figure, sizeof figure,
                "%s%llu loop exits, %llu mispredicted (%llu after warm-up, %llu false exits); %llu lookups and %llu "
                "count checks against the model",
                text.empty() ? "" : "; ", (unsigned long long)exits, (unsigned long long)exits_wrong,
                (unsigned long long)late, (unsigned long long)continues_wrong, (unsigned long long)lookups_compared_,
                (unsigned long long)count_checks_);
  text += figure;
  if (bench_.options_.loop_wrong_check) {
    std::snprintf(figure, sizeof figure,
                  "; %llu overridden branches on the program's path, %llu resolved against the override, %llu "
                  "branches without a known lookup",
                  (unsigned long long)path_overrides_, (unsigned long long)path_wrong_,
                  (unsigned long long)path_unknown_);
    text += figure;
  }
  (void)met;
}

}  // namespace gm
