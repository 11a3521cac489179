#pragma once
#include <algorithm>
#include <cstdint>
#include <list>
#include <map>
#include <random>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "gm_image.h"

namespace gm {

struct Random {
  std::mt19937_64 engine;
  explicit Random(uint64_t seed) : engine(seed) {}
  unsigned range(unsigned low, unsigned high) {
    return low >= high ? low : low + unsigned(engine() % (uint64_t(high) - low + 1));
  }
  bool chance(unsigned per_mille) { return per_mille && engine() % 1000 < per_mille; }
};

struct Beat {
  bool valid = false;
  unsigned id = 0;
  uint8_t data[32] = {};
  unsigned resp = 0;
  bool last = false;
  bool user = false;
};

// lines held by L2, least recently used first; a hinted line is in flight until its fetch from memory ends
class L2Lines {
 public:
  unsigned capacity = 16384;
  uint64_t evictions = 0;

  void clear() {
    order_.clear();
    where_.clear();
    fetching_.clear();
  }

  void settle(uint64_t cycle) {
    for (auto it = fetching_.begin(); it != fetching_.end();) {
      if (it->second > cycle) {
        ++it;
        continue;
      }
      install(it->first);
      it = fetching_.erase(it);
    }
  }

  bool present(uint64_t line) const { return where_.count(line) != 0; }
  bool in_flight(uint64_t line, uint64_t &ready) const {
    auto found = fetching_.find(line);
    if (found == fetching_.end()) return false;
    ready = found->second;
    return true;
  }
  size_t fetches() const { return fetching_.size(); }
  void fetch(uint64_t line, uint64_t ready) { fetching_[line] = ready; }

  void install(uint64_t line) {
    auto found = where_.find(line);
    if (found != where_.end()) order_.erase(found->second);
    order_.push_back(line);
    where_[line] = std::prev(order_.end());
    while (capacity && where_.size() > capacity) {
      where_.erase(order_.front());
      order_.pop_front();
      evictions++;
    }
  }

 private:
  std::list<uint64_t> order_;
  std::unordered_map<uint64_t, std::list<uint64_t>::iterator> where_;
  std::map<uint64_t, uint64_t> fetching_;
};

class L2Model {
 public:
  unsigned latency_min = 4;
  unsigned latency_max = 30;
  unsigned ready_per_mille = 850;
  unsigned beat_per_mille = 800;
  unsigned miss_min = 4;
  unsigned miss_max = 30;
  bool interleave = false;
  bool first_beats = false;
  std::map<uint64_t, unsigned> error_lines;
  std::vector<std::string> errors;
  uint64_t requests = 0;
  uint64_t error_responses = 0;
  uint64_t misses = 0;
  uint64_t late_hinted = 0;
  L2Lines lines;

  L2Model(const Image &image, Random &random) : image_(image), random_(random) {}

  void reset() {
    bursts_.clear();
    held_ = Beat();
  }

  bool ar_ready() {
    ready_ = random_.chance(ready_per_mille);
    return ready_;
  }

  void accept(uint64_t cycle, unsigned id, uint64_t address, unsigned len, unsigned size, unsigned burst, unsigned prot) {
    requests++;
    if (len != 1 || size != 5 || burst != 2) errors.push_back("AXI burst is not two 32-byte WRAP beats");
    if (address & 31) errors.push_back("AXI address not 32-byte aligned");
    if (!(prot & 4) || (prot & 2)) errors.push_back("AXI ARPROT does not mark an instruction access");
    for (const Burst &burst_entry : bursts_)
      if (burst_entry.id == id) errors.push_back("two outstanding AXI bursts share ID " + std::to_string(id));
    Burst burst_entry;
    burst_entry.id = id;
    burst_entry.address = address;
    uint64_t line = address & ~63ull;
    lines.settle(cycle);
    uint64_t ready = 0;
    if (!image_.in_ram(address)) {
      burst_entry.due = cycle + random_.range(latency_min, latency_max);
    } else if (lines.present(line)) {
      burst_entry.due = cycle + random_.range(latency_min, latency_max);
      lines.install(line);
    } else if (lines.in_flight(line, ready)) {
      // the read joins the hint's fetch from memory, so it is not a miss of its own
      burst_entry.due = std::max(cycle + random_.range(latency_min, latency_max), ready);
      late_hinted++;
    } else {
      burst_entry.due = cycle + random_.range(miss_min, miss_max);
      burst_entry.user = true;
      misses++;
      lines.install(line);
    }
    auto found = error_lines.find(line);
    if (!image_.in_ram(address)) {
      burst_entry.resp = 3;
    } else if (found != error_lines.end() && found->second > 0) {
      found->second--;
      burst_entry.resp = 2;
      injected_.insert(line);
    }
    if (burst_entry.resp) error_responses++;
    bursts_.push_back(burst_entry);
  }

  // the beat driven in this cycle; it stays until taken
  const Beat &drive(uint64_t cycle) {
    if (held_.valid) return held_;
    std::vector<size_t> ready;
    for (size_t i = 0; i < bursts_.size(); i++)
      if (bursts_[i].due <= cycle) ready.push_back(i);
    // first beats go ahead of second ones, and with interleave beats wait until four bursts are open and
    // due (up to 32 cycles), so that bursts end in consecutive cycles
    if ((interleave || first_beats) && !ready.empty()) {
      uint64_t oldest = cycle;
      for (size_t i : ready) oldest = std::min(oldest, bursts_[i].due);
      bool started = false;
      for (const Burst &open : bursts_) started = started || open.beats != 0;
      if (interleave && !started && (ready.size() < 4 || ready.size() < bursts_.size()) && cycle < oldest + 32)
        return held_;
      std::vector<size_t> first;
      for (size_t i : ready)
        if (bursts_[i].beats == 0) first.push_back(i);
      if (!first.empty()) ready = first;
    }
    if (ready.empty() || !random_.chance(beat_per_mille)) return held_;
    Burst &burst = bursts_[ready[random_.range(0, ready.size() - 1)]];
    uint64_t address = burst.beats == 0 ? burst.address : burst.address ^ 32;
    held_.valid = true;
    held_.id = burst.id;
    for (unsigned byte = 0; byte < 32; byte++) held_.data[byte] = image_.read8(address + byte);
    held_.resp = burst.resp;
    held_.last = burst.beats == 1;
    held_.user = burst.user;
    return held_;
  }

  void taken() {
    if (!held_.valid) return;
    for (size_t i = 0; i < bursts_.size(); i++) {
      if (bursts_[i].id != held_.id) continue;
      if (++bursts_[i].beats == 2) bursts_.erase(bursts_.begin() + i);
      break;
    }
    held_ = Beat();
  }

  const Beat &current() const { return held_; }
  bool injected(uint64_t line) const { return injected_.count(line) != 0; }
  size_t outstanding() const { return bursts_.size(); }

  // a hint starts a fetch from memory unless the line is held or on its way, or too many hint fetches are open
  enum HintOutcome { hint_fetched, hint_present, hint_busy, hint_outside };
  unsigned hint_fetch_limit = 8;
  HintOutcome hint(uint64_t cycle, uint64_t line, Random &random) {
    lines.settle(cycle);
    uint64_t ready = 0;
    if (!image_.in_ram(line)) return hint_outside;
    if (lines.present(line) || lines.in_flight(line, ready)) return hint_present;
    if (lines.fetches() >= hint_fetch_limit) return hint_busy;
    lines.fetch(line, cycle + random.range(miss_min, miss_max));
    return hint_fetched;
  }

 private:
  struct Burst {
    unsigned id = 0;
    uint64_t address = 0;
    uint64_t due = 0;
    unsigned beats = 0;
    unsigned resp = 0;
    bool user = false;
  };
  const Image &image_;
  Random &random_;
  std::vector<Burst> bursts_;
  std::set<uint64_t> injected_;
  Beat held_;
  bool ready_ = false;
};

// the L2's prefetch hint port: ready at random, held low over the given windows and while a directed
// case asks for it, with its own random stream so that the other models draw as they did without it
class HintPort {
 public:
  unsigned ready_per_mille = 900;
  std::vector<std::pair<uint64_t, uint64_t>> holds;
  bool held = false;
  uint64_t accepted = 0;
  uint64_t fetched = 0;
  uint64_t dropped_present = 0;
  uint64_t dropped_busy = 0;
  uint64_t dropped_outside = 0;
  uint64_t held_cycles = 0;
  Random random;

  explicit HintPort(uint64_t seed) : random(seed ^ 0x68696e74ull) {}

  bool ready(uint64_t cycle) {
    bool low = held;
    for (const auto &hold : holds) low = low || (cycle >= hold.first && cycle < hold.first + hold.second);
    if (low) {
      held_cycles++;
      return false;
    }
    return random.chance(ready_per_mille);
  }

  void take(uint64_t cycle, uint64_t line, L2Model &l2) {
    accepted++;
    switch (l2.hint(cycle, line, random)) {
      case L2Model::hint_fetched:
        fetched++;
        break;
      case L2Model::hint_present:
        dropped_present++;
        break;
      case L2Model::hint_busy:
        dropped_busy++;
        break;
      case L2Model::hint_outside:
        dropped_outside++;
        break;
    }
  }
};

struct WalkResponse {
  bool valid = false;
  uint64_t ppn = 0;
  unsigned level = 0;
  unsigned perm = 0;
  bool page_fault = false;
  bool access_fault = false;
};

class WalkerModel {
 public:
  unsigned latency_min = 3;
  unsigned latency_max = 25;
  unsigned ready_per_mille = 800;
  unsigned faults_to_inject = 0;
  std::vector<std::string> errors;
  std::set<uint64_t> injected_pages;
  std::set<uint64_t> forced_pages;
  uint64_t forced = 0;
  uint64_t walks = 0;

  WalkerModel(const Image &image, Random &random) : image_(image), random_(random) {}

  void reset() { pending_ = false; }

  bool req_ready() { return random_.chance(ready_per_mille); }

  // a request may still carry the mode that was replaced a few cycles earlier, so it is walked under that mode
  void accept(uint64_t cycle, uint64_t vpn, unsigned asid, unsigned mode, const Mode &in_effect, const Mode &previous,
              bool previous_recent) {
    walks++;
    if (pending_) errors.push_back("second walk requested while one is outstanding");
    auto matches = [&](const Mode &candidate) {
      unsigned expected_mode = candidate.satp_mode() == 9 ? 2 : 1;
      return candidate.translated() && mode == expected_mode && asid == candidate.asid();
    };
    if (matches(in_effect)) {
      satp_ = in_effect.satp;
    } else if (previous_recent && matches(previous)) {
      satp_ = previous.satp;
    } else {
      errors.push_back("walk request mode or ASID differs from the mode in effect");
      satp_ = in_effect.satp;
    }
    pending_ = true;
    vpn_ = vpn;
    due_ = cycle + random_.range(latency_min, latency_max);
  }

  WalkResponse respond(uint64_t cycle) {
    WalkResponse response;
    if (!pending_ || cycle < due_) return response;
    pending_ = false;
    response.valid = true;
    if (forced_pages.erase(vpn_)) {
      forced++;
      response.page_fault = true;
      injected_pages.insert(vpn_);
      return response;
    }
    if (faults_to_inject && random_.chance(300)) {
      faults_to_inject--;
      response.page_fault = true;
      injected_pages.insert(vpn_);
      return response;
    }
    Walk leaf = walk(image_, satp_, vpn_);
    response.page_fault = leaf.page_fault;
    response.access_fault = leaf.access_fault;
    response.ppn = leaf.ppn;
    response.level = leaf.level;
    uint64_t pte = leaf.pte;
    response.perm = (((pte >> 5) & 1) << 3) | (((pte >> 4) & 1) << 2) | (((pte >> 3) & 1) << 1) | ((pte >> 6) & 1);
    return response;
  }

 private:
  const Image &image_;
  Random &random_;
  bool pending_ = false;
  uint64_t vpn_ = 0;
  uint64_t satp_ = 0;
  uint64_t due_ = 0;
};

}  // namespace gm
