#include "gm_loop_model.h"

#include <algorithm>
#include <deque>

#include "gm_refmodel.h"
#include "gm_rv.h"
#include "gm_trace.h"

namespace gm {

void LoopModel::reset() {
  for (LoopEntry &entry : entries_) entry = LoopEntry();
  next_allocation_ = 0;
}

void LoopModel::flush() {
  for (LoopEntry &entry : entries_) entry.valid = false;
}

LoopLookup LoopModel::lookup(uint64_t pc, bool dinfo_valid, uint64_t dinfo, bool enabled, bool partition,
                             unsigned owner) const {
  LoopLookup result;
  result.pc = pc;
  result.owner = owner;
  result.straddle = dinfo_valid && dinfo_straddle(dinfo);
  for (unsigned s = 0; s < 2; s++) {
    LoopSlot &slot = result.slot[s];
    slot.conditional = dinfo_valid && dinfo_conditional(dinfo, s);
    if (!slot.conditional) continue;
    slot.offset = dinfo_offset(dinfo, s);
    uint64_t address = branch_address(pc, slot.offset);
    slot.set = set_of(address);
    slot.tag = tag_of(address);
    if (!enabled) continue;
    for (unsigned way = 0; way < kLoopWays; way++) {
      const LoopEntry &entry = entries_[slot.set * kLoopWays + way];
      if (!entry.valid || entry.tag != slot.tag || (partition && entry.owner != owner)) continue;
      slot.hit = true;
      slot.way = way;
      break;
    }
    // both slots on one entry: slot 0 keeps it
    if (s == 1 && slot.hit && result.slot[0].hit && result.slot[0].set == slot.set && result.slot[0].way == slot.way)
      slot.hit = false;
    if (!slot.hit) continue;
    const LoopEntry &entry = entries_[slot.set * kLoopWays + slot.way];
    slot.allocation = entry.allocation;
    slot.count = entry.count;
    slot.continue_taken = entry.continue_taken;
    slot.synced = entry.synced;
    slot.confidence = entry.confidence;
    slot.trip = entry.trip;
    slot.desync_cause = entry.desync_cause;
    slot.override_used = entry.confidence == kLoopConfidenceMax && entry.synced && entry.count < kLoopCountMax;
    slot.direction = entry.count + 1 == entry.trip ? !entry.continue_taken : entry.continue_taken;
  }
  return result;
}

void LoopModel::advance(const LoopLookup &lookup, const bool reach[2], const bool taken[2], bool partition) {
  for (unsigned s = 0; s < 2; s++) {
    const LoopSlot &slot = lookup.slot[s];
    if (!slot.hit || !reach[s]) continue;
    LoopEntry &entry = entries_[slot.set * kLoopWays + slot.way];
    // a lookup kept while its block waited updates only an entry that it still hits
    if (!entry.valid || entry.tag != slot.tag || (partition && entry.owner != lookup.owner)) continue;
    // the entry's direction before this cycle's training, as a turn in the same cycle writes after the update
    if (taken[s] == entry.continue_taken) {
      if (entry.count < kLoopCountMax && ++entry.count == kLoopCountMax) saturations_++;
    } else {
      entry.count = 0;
    }
  }
}

unsigned LoopModel::correct(const LoopLookup &lookup, const LoopFix &fix, bool partition) {
  unsigned written = 0;
  for (unsigned s = 0; s < 2; s++) {
    const LoopSlot &slot = lookup.slot[s];
    if (!slot.hit) continue;
    unsigned index = slot.set * kLoopWays + slot.way;
    LoopEntry &entry = entries_[index];
    if (entry.allocation != slot.allocation || (partition && entry.owner != lookup.owner)) continue;
    if (!fix.reach[s])
      entry.count = slot.count;
    else if (fix.taken[s] == entry.continue_taken)
      entry.count = std::min(slot.count + 1, kLoopCountMax);
    else
      entry.count = 0;
    written |= 1u << index;
  }
  return written;
}

LoopSlot LoopModel::find(const LoopLookup &lookup, unsigned offset, bool enabled, bool partition) const {
  uint64_t address = branch_address(lookup.pc, offset);
  LoopSlot found;
  found.conditional = true;
  found.offset = offset;
  found.set = set_of(address);
  found.tag = tag_of(address);
  for (unsigned way = 0; way < kLoopWays && enabled && !found.hit; way++) {
    const LoopEntry &entry = entries_[found.set * kLoopWays + way];
    if (!entry.valid || entry.tag != found.tag || (partition && entry.owner != lookup.owner)) continue;
    found.hit = true;
    found.way = way;
  }
  if (!found.hit) return found;
  const LoopEntry &entry = entries_[found.set * kLoopWays + found.way];
  found.allocation = entry.allocation;
  found.count = entry.count;
  found.continue_taken = entry.continue_taken;
  found.synced = entry.synced;
  found.confidence = entry.confidence;
  found.trip = entry.trip;
  found.desync_cause = entry.desync_cause;
  found.override_used = entry.confidence == kLoopConfidenceMax && entry.synced && entry.count < kLoopCountMax;
  found.direction = entry.count + 1 == entry.trip ? !entry.continue_taken : entry.continue_taken;
  return found;
}

LoopLookup LoopModel::misfetch(const LoopLookup &lookup, const LoopCorrected &corrected, const bool known[2],
                               bool enabled, bool partition, uint64_t &unsure) {
  LoopLookup result = lookup;
  bool filled[2] = {false, false};
  for (unsigned t = 0; t < 2; t++) {
    LoopSlot &slot = result.slot[t];
    if (!corrected.conditional[t]) continue;

    // the hit slot whose branch the corrected slot holds keeps its metadata, its override only in its own slot
    int used = -1;
    for (unsigned s = 0; s < 2 && used < 0; s++)
      if (lookup.slot[s].hit && lookup.slot[s].offset == corrected.offset[t]) used = int(s);
    if (used >= 0) {
      slot = lookup.slot[used];
      if (unsigned(used) != t) slot.override_used = false;
      filled[t] = true;
      continue;
    }

    // otherwise the branch is looked up as a block lookup would, from the block's start and owner
    LoopSlot found = find(lookup, corrected.offset[t], enabled, partition);
    if (!found.hit) continue;
    LoopEntry &entry = entries_[found.set * kLoopWays + found.way];
    if (!known[t]) {
      unsure |= 1ull << (found.set * kLoopWays + found.way);
    } else if (corrected.reach[t]) {
      entry.count = corrected.taken[t] == entry.continue_taken ? std::min(entry.count + 1, kLoopCountMax) : 0;
    }
    slot = found;
    filled[t] = true;
  }

  // a hit slot whose branch is gone stays in its own slot if nothing took that slot, and is dropped otherwise
  for (unsigned s = 0; s < 2; s++) {
    if (filled[s]) continue;
    const LoopSlot &old = lookup.slot[s];
    bool held = false;
    for (unsigned t = 0; t < 2; t++) held = held || (corrected.conditional[t] && corrected.offset[t] == old.offset);
    if (old.hit && !held) {
      result.slot[s] = old;
      continue;
    }
    LoopSlot empty;
    empty.conditional = corrected.conditional[s];
    empty.offset = corrected.offset[s];
    if (empty.conditional) {
      uint64_t address = branch_address(lookup.pc, empty.offset);
      empty.set = set_of(address);
      empty.tag = tag_of(address);
    }
    result.slot[s] = empty;
  }
  return result;
}

LoopTraining LoopModel::train(const LoopRecord &record, bool enabled, bool partition) {
  LoopTraining result;
  bool tried = false;
  LoopEntry before[kLoopEntries];
  bool rise[kLoopEntries] = {};
  for (unsigned e = 0; e < kLoopEntries; e++) before[e] = entries_[e];
  for (unsigned s = 0; s < 2; s++) {
    if (!record.conditional[s] || !record.resolved[s]) continue;
    bool resolved = record.taken[s];
    if (record.override_used[s]) {
      result.override_used[s] = true;
      result.override_wrong[s] = record.predicted[s] != resolved;
    }
    if (!enabled) continue;

    // the branch's own entry as the set held it when training took the record
    uint64_t own_address = branch_address(record.pc, record.offset[s]);
    unsigned own_set = set_of(own_address);
    int own = -1;
    for (unsigned way = 0; way < kLoopWays && own < 0; way++) {
      const LoopEntry &entry = before[own_set * kLoopWays + way];
      if (entry.valid && entry.tag == tag_of(own_address) && (!partition || entry.owner == record.owner)) own = int(way);
    }

    if (record.hit[s]) {
      uint64_t address = branch_address(record.pc, record.lookup_offset[s]);
      LoopEntry &entry = entries_[set_of(address) * kLoopWays + record.way[s]];
      bool found = record.offset[s] == record.lookup_offset[s];
      bool same = entry.valid && entry.allocation == record.allocation[s] &&
                  (!partition || entry.owner == record.owner);
      if (!same) result.stale_entry[s] = true;
      if (found && same) {
        result.trained[s] = true;
        unsigned seen = record.count[s];
        if (resolved == entry.continue_taken) {
          if (entry.synced && seen + 1 >= entry.trip) entry.confidence = 0;
        } else if (!entry.synced) {
          entry.synced = true;
        } else if (seen == 0) {
          // the other direction twice in a row: the entry turns
          entry.continue_taken = resolved;
          entry.trip = 0;
          entry.confidence = 0;
          entry.synced = false;
          result.turned = true;
        } else if (seen == kLoopCountMax) {
          entry.confidence = 0;
        } else if (entry.trip == seen + 1) {
          entry.confidence = std::min(entry.confidence + 1, kLoopConfidenceMax);
          if (entry.confidence == kLoopConfidenceMax) result.confident = true;
        } else {
          entry.trip = seen + 1;
          entry.confidence = 0;
        }
        if (record.override_used[s] && record.predicted[s] == resolved && record.cbp_taken[s] != resolved) {
          entry.age = std::min(entry.age + 1, kLoopAgeMax);
          rise[set_of(address) * kLoopWays + record.way[s]] = true;
        }
        // an entry that stops predicting its loop is the first to go
        if (before[set_of(address) * kLoopWays + record.way[s]].confidence == kLoopConfidenceMax &&
            entry.confidence != kLoopConfidenceMax)
          entry.age = 0;
        continue;
      }
    }

    // the branch ran in a block whose lookup did not count it, so its entry's count is short
    if (own >= 0) {
      LoopEntry &entry = entries_[own_set * kLoopWays + unsigned(own)];
      result.desynced = result.desynced || entry.synced;
      if (entry.synced) entry.desync_cause = record.misfetched ? 1 : 2;
      entry.synced = false;
      continue;
    }

    // a mispredicted branch without an entry allocates, once per block
    if (tried || record.predicted[s] == resolved) continue;
    tried = true;
    uint64_t address = own_address;
    unsigned set = own_set;
    int chosen = -1;
    for (unsigned way = 0; way < kLoopWays && chosen < 0; way++)
      if (!before[set * kLoopWays + way].valid) chosen = int(way);
    for (unsigned way = 0; way < kLoopWays && chosen < 0 && partition; way++)
      if (before[set * kLoopWays + way].owner != record.owner) chosen = int(way);
    for (unsigned way = 0; way < kLoopWays && chosen < 0; way++)
      if (before[set * kLoopWays + way].age == 0) chosen = int(way);
    if (chosen < 0) {
      // confident entries keep their age, so a branch that is no loop never pushes one out;
      // a rise of the same record cancels the fall
      for (unsigned way = 0; way < kLoopWays; way++) {
        unsigned index = set * kLoopWays + way;
        const LoopEntry &old = before[index];
        bool confident = old.confidence == kLoopConfidenceMax && old.synced;
        if (old.valid && old.age && !confident) entries_[index].age = rise[index] ? old.age : old.age - 1;
      }
      result.aged = true;
      continue;
    }
    LoopEntry &entry = entries_[set * kLoopWays + unsigned(chosen)];
    entry = LoopEntry();
    entry.valid = true;
    entry.owner = record.owner;
    entry.tag = tag_of(address);
    entry.continue_taken = !resolved;
    entry.age = kLoopAgeMax;
    entry.allocation = next_allocation_;
    next_allocation_ = (next_allocation_ + 1) & 255;
    result.allocated = true;
    result.entry = set * kLoopWays + unsigned(chosen);
  }
  return result;
}

LoopFix LoopModel::redirect_fix(const LoopLookup &lookup, const bool predicted[2], const bool gone[2], bool serialize,
                                unsigned offset, bool taken) {
  LoopFix fix;
  for (unsigned s = 0; s < 2; s++) {
    const LoopSlot &slot = lookup.slot[s];
    if (!slot.conditional || gone[s]) continue;
    // the path reached the point through the block, so every slot before it was not taken
    if (slot.offset < offset) {
      fix.reach[s] = true;
      fix.taken[s] = false;
    } else if (serialize) {
      continue;
    } else if (slot.offset == offset) {
      fix.reach[s] = true;
      fix.taken[s] = taken;
    } else if (!taken) {
      fix.reach[s] = true;
      fix.taken[s] = predicted[s];
    }
  }
  return fix;
}

std::vector<unsigned> LoopModel::counts() const {
  std::vector<unsigned> result(kLoopEntries);
  for (unsigned i = 0; i < kLoopEntries; i++) result[i] = entries_[i].count;
  return result;
}

void LoopModel::load(const std::vector<unsigned> &counts) {
  for (unsigned i = 0; i < kLoopEntries && i < counts.size(); i++) entries_[i].count = counts[i];
}

}  // namespace gm
