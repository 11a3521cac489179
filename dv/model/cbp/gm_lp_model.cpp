#include "gm_lp_model.h"

#include <algorithm>

namespace gm {

void LpModel::reset() {
  for (auto& set : sets_) set.fill(LpEntry{});
  refusals_.fill(0);
  next_alloc_ = 0;
}

void LpModel::flush() {
  for (auto& set : sets_) {
    for (LpEntry& e : set) e.valid = false;
  }
}

unsigned LpModel::set_of(uint64_t address) {
  return static_cast<unsigned>(((address >> 1) ^ (address >> 6)) & (kLpSets - 1));
}

unsigned LpModel::tag_of(uint64_t address) {
  return static_cast<unsigned>(((address >> 4) ^ (address >> 16)) & kLpTagMask);
}

std::array<LpSlotMeta, 2> LpModel::lookup(const std::array<LpSlot, 2>& slot, const LpConfig& cfg) const {
  std::array<LpSlotMeta, 2> meta{};
  for (int s = 0; s < 2; ++s) {
    LpSlotMeta& m = meta[s];
    m.offset = slot[s].offset;
    if (!cfg.enable || !slot[s].cond) continue;
    unsigned set = set_of(slot[s].address);
    unsigned tag = tag_of(slot[s].address);
    for (unsigned w = 0; w < kLpWays; ++w) {
      const LpEntry& e = sets_[set][w];
      if (!e.valid || e.tag != tag || (cfg.part_en && e.owner != cfg.owner)) continue;
      m.hit = true;
      m.way = w;
      break;
    }
    if (!m.hit) continue;

    // an entry that both slots hit belongs to slot 0
    if (s == 1 && meta[0].hit && meta[0].way == m.way && set_of(slot[0].address) == set) {
      m.hit = false;
      continue;
    }
    const LpEntry& e = sets_[set][m.way];
    m.alloc = e.alloc;
    m.count = e.count;
    m.over = e.conf == kLpConfMax && e.synced && e.count < kLpCountMax;
  }
  return meta;
}

unsigned LpModel::predict(const std::array<LpSlot, 2>& slot, const std::array<LpSlotMeta, 2>& meta,
                          unsigned cbp_taken) const {
  unsigned taken = cbp_taken;
  for (int s = 0; s < 2; ++s) {
    if (!meta[s].over) continue;
    const LpEntry& e = sets_[set_of(slot[s].address)][meta[s].way];
    unsigned dir = meta[s].count + 1 == e.trip ? e.dir ^ 1 : e.dir;
    taken = (taken & ~(1u << s)) | (dir << s);
  }
  return taken;
}

// Every slot of the block was reached in its resolved direction, so the repair leaves the count
// that the lookup saw plus one, or zero.
void LpModel::update(const LpRecord& rec, const LpConfig& cfg) {
  for (int s = 0; s < 2; ++s) {
    const LpSlotMeta& m = rec.meta[s];
    if (!m.hit) continue;
    LpEntry& e = sets_[set_of(rec.slot[s].address)][m.way];
    if (!e.valid || e.alloc != m.alloc || (cfg.part_en && e.owner != rec.owner)) continue;
    e.count = rec.slot[s].taken == e.dir ? std::min(m.count + 1, kLpCountMax) : 0;
  }
}

// The victim, the ages and the search for the branch's own entry come from the set as it was
// before the record, so an age rise of one slot and the fall of a failed allocation of the other
// cancel, and an allocation replaces an entry that the other slot trained.
void LpModel::train(const LpRecord& rec, const LpConfig& cfg) {
  if (!cfg.enable) return;
  const auto before = sets_;
  bool rise[kLpSets][kLpWays] = {};
  bool zero[kLpSets][kLpWays] = {};
  bool fall[kLpSets] = {};
  bool tried = false;
  int alloc_set = -1;
  int alloc_way = -1;
  unsigned alloc_slot = 0;
  for (int s = 0; s < 2; ++s) {
    const LpSlot& slot = rec.slot[s];
    const LpSlotMeta& m = rec.meta[s];
    if (!slot.cond) continue;
    unsigned out = slot.taken;
    unsigned predicted = (rec.predicted >> s) & 1;
    unsigned set = set_of(slot.address);
    unsigned tag = tag_of(slot.address);

    // the branch's own entry, as a lookup would find it
    int own = -1;
    for (unsigned w = 0; w < kLpWays && own < 0; ++w) {
      const LpEntry& e = before[set][w];
      if (e.valid && e.tag == tag && (!cfg.part_en || e.owner == rec.owner)) own = int(w);
    }

    if (m.over) {
      ++counts_.overrides;
      if (predicted != out) ++counts_.wrong;
    }

    // entry that the lookup hit
    if (m.hit) {
      LpEntry& e = sets_[set][m.way];
      if (e.valid && e.alloc == m.alloc && (!cfg.part_en || e.owner == rec.owner)) {
        ++counts_.trained;
        unsigned runs = m.count + 1;
        if (out == e.dir) {
          if (e.synced && runs >= e.trip) e.conf = 0;
        } else if (!e.synced) {
          e.synced = true;
        } else if (cfg.turn && m.count == 0) {
          ++counts_.turned;
          e.dir = out;
          e.synced = false;
          e.trip = 0;
          e.conf = 0;
        } else if (m.count == kLpCountMax) {
          e.conf = 0;
        } else if (e.trip == runs) {
          e.conf = std::min(e.conf + 1, kLpConfMax);
        } else {
          e.trip = runs;
          e.conf = 0;
        }
        if (m.over && predicted == out && ((rec.cbp_taken >> s) & 1) != out) {
          rise[set][m.way] = true;
          e.useful = true;
        }
        if (e.conf != kLpConfMax) e.useful = false;
        // an entry that stops predicting its loop is the first to go
        if (before[set][m.way].conf == kLpConfMax && e.conf != kLpConfMax) zero[set][m.way] = true;
        continue;
      }
      ++counts_.stale;
    }

    // A branch that has an entry which its lookup did not count leaves the entry's count short
    // of the path, so the entry waits for the next exit to sync again.
    if (own >= 0) {
      if (sets_[set][own].synced) ++counts_.desynced;
      sets_[set][own].synced = false;
      continue;
    }

    // allocation by the first mispredicted slot whose branch has no entry
    if (predicted == out || tried) continue;
    tried = true;
    int way = -1;
    for (unsigned w = 0; w < kLpWays && way < 0; ++w) {
      if (!before[set][w].valid) way = int(w);
    }
    for (unsigned w = 0; w < kLpWays && way < 0 && cfg.part_en; ++w) {
      if (before[set][w].owner != rec.owner) way = int(w);
    }
    for (unsigned w = 0; w < kLpWays && way < 0; ++w) {
      if (before[set][w].age == 0) way = int(w);
    }
    if (way < 0) {
      ++counts_.refused;
      fall[set] = true;
      continue;
    }
    alloc_set = int(set);
    alloc_way = way;
    alloc_slot = unsigned(s);
  }

  // ages
  for (unsigned set = 0; set < kLpSets; ++set) {
    bool period = true;
    if (fall[set] && cfg.age_rule == LpConfig::age_period_all) {
      refusals_[set] = (refusals_[set] + 1) % std::max(cfg.age_period, 1u);
      period = refusals_[set] == 0;
    }
    for (unsigned w = 0; w < kLpWays; ++w) {
      const LpEntry& b = before[set][w];
      bool aged = cfg.age_rule == LpConfig::age_all ||
                  (cfg.age_rule == LpConfig::age_unconfident && !(b.conf == kLpConfMax && b.synced)) ||
                  (cfg.age_rule == LpConfig::age_period_all && period);
      bool down = fall[set] && b.valid && b.age != 0 && aged;
      LpEntry& e = sets_[set][w];
      if (rise[set][w] && !down) e.age = std::min(e.age + 1, kLpAgeMax);
      if (down && !rise[set][w]) --e.age;
      if (zero[set][w]) e.age = 0;
    }
  }

  if (alloc_set < 0) return;
  ++counts_.allocations;
  const LpSlot& slot = rec.slot[alloc_slot];
  LpEntry& e = sets_[alloc_set][alloc_way];
  if (e.valid && e.useful) ++counts_.evicted_useful;
  e = LpEntry{};
  e.valid = true;
  e.owner = rec.owner;
  e.tag = tag_of(slot.address);
  e.dir = slot.taken ^ 1;
  e.age = kLpAgeMax;
  e.alloc = next_alloc_;
  next_alloc_ = (next_alloc_ + 1) & kLpAllocMask;
}

unsigned LpRunner::block(const std::array<LpSlot, 2>& slot, unsigned cbp_taken, const LpConfig& cfg) {
  LpRecord rec;
  rec.owner = cfg.owner;
  rec.slot = slot;
  rec.meta = model_.lookup(slot, cfg);
  rec.cbp_taken = cbp_taken;
  rec.predicted = model_.predict(slot, rec.meta, cbp_taken);
  model_.update(rec, cfg);
  last_ = rec;

  // training in commit order, a fixed number of blocks later in the ahead mode
  if (!delayed_) {
    model_.train(rec, cfg);
    return rec.predicted;
  }
  pending_.push_back(rec);
  if (pending_.size() > delay_) {
    model_.train(pending_.front(), cfg);
    pending_.pop_front();
  }
  return rec.predicted;
}

}  // namespace gm
