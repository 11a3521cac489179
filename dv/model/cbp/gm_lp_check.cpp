#include <cstdio>
#include <string>

#include "gm_lp_model.h"

using namespace gm;

namespace {

int failures = 0;

void check(bool ok, const std::string& what) {
  if (ok) return;
  std::printf("FAIL lp_model_check: %s\n", what.c_str());
  ++failures;
}

LpSlot cond(uint64_t address, unsigned taken) {
  LpSlot s;
  s.cond = true;
  s.address = address;
  s.offset = unsigned((address >> 1) & 15);
  s.taken = taken;
  return s;
}

// one block with the branch in slot 0 and nothing in slot 1, looked up, updated and trained at once
struct Single {
  LpModel lp;
  LpConfig cfg;
  unsigned run(uint64_t address, unsigned taken, unsigned cbp_taken, bool* over = nullptr) {
    LpRecord rec;
    rec.slot[0] = cond(address, taken);
    rec.meta = lp.lookup(rec.slot, cfg);
    rec.cbp_taken = cbp_taken;
    rec.predicted = lp.predict(rec.slot, rec.meta, cbp_taken);
    if (over) *over = rec.meta[0].over;
    lp.update(rec, cfg);
    lp.train(rec, cfg);
    return rec.predicted & 1;
  }
  const LpEntry* find(uint64_t address) const {
    unsigned set = LpModel::set_of(address);
    for (unsigned w = 0; w < kLpWays; ++w) {
      const LpEntry& e = lp.entry(set, w);
      if (e.valid && e.tag == LpModel::tag_of(address)) return &e;
    }
    return nullptr;
  }
};

// a loop of ten trips whose exit the conditional predictor always misses: allocated at the first
// exit, synced at the second, trip count at the third, confident at the sixth, exact after it
void counted_loop() {
  Single s;
  const uint64_t a = 0x80001236;
  check(LpModel::set_of(a) == ((0x1236 >> 1) ^ (0x1236 >> 6)) % 8, "set of the branch address");
  check(LpModel::tag_of(a) == ((0x80001236 >> 4) ^ (0x80001236 >> 16)) % 4096, "tag of the branch address");
  unsigned wrong_after = 0;
  unsigned overrides = 0;
  for (int exit = 1; exit <= 12; ++exit) {
    for (int i = 1; i <= 10; ++i) {
      unsigned taken = i < 10;
      bool over = false;
      unsigned predicted = s.run(a, taken, 1, &over);
      overrides += over;
      if (exit >= 7 && predicted != taken) ++wrong_after;
      if (exit == 1 && i < 10) check(!over, "override before the first exit");
    }
    const LpEntry* e = s.find(a);
    check(e != nullptr, "entry allocated at the first mispredicted exit");
    if (!e) return;
    if (exit == 1) {
      check(e->dir == 1 && e->trip == 0 && e->conf == 0 && e->age == kLpAgeMax && !e->synced && e->count == 0,
            "fields of a new entry");
    }
    if (exit == 2) check(e->synced && e->trip == 0, "second exit syncs and learns nothing");
    if (exit == 3) check(e->trip == 10 && e->conf == 0, "third exit learns the trip count");
    if (exit == 6) check(e->conf == kLpConfMax, "confidence 3 after three more exits");
  }
  check(wrong_after == 0, "every direction predicted from the seventh run on");
  check(overrides == 60, "overrides of the last six runs");
  check(s.lp.counts().allocations == 1 && s.lp.counts().wrong == 0, "one allocation and no wrong override");
}

// the conditional predictor misses a continuing iteration first, so the entry continues the
// other way and learns a trip count of one
void inverted_allocation() {
  Single s;
  s.cfg.turn = false;
  const uint64_t a = 0x80000040;
  s.run(a, 1, 0);
  const LpEntry* e = s.find(a);
  check(e && e->dir == 0, "an entry allocated on a taken mispredict continues not taken");
  for (int i = 0; i < 6; ++i) s.run(a, 1, 1);
  e = s.find(a);
  check(e && e->synced && e->trip == 1 && e->conf == kLpConfMax, "an inverted entry learns a trip count of one");
  s.run(a, 0, 0);
  e = s.find(a);
  check(e && e->conf == 0 && e->trip == 1, "the loop's own exit clears the confidence of an inverted entry");

  Single t;
  t.run(a, 1, 0);
  t.run(a, 1, 1);
  t.run(a, 1, 1);
  e = t.find(a);
  check(e && e->dir == 1 && !e->synced && e->trip == 0 && e->conf == 0 && t.lp.counts().turned == 1,
        "a synced entry that sees the exit direction twice in a row turns");
  for (int i = 0; i < 6; ++i) t.run(a, 1, 1);
  t.run(a, 0, 0);
  e = t.find(a);
  check(e && e->dir == 1 && e->synced, "a turned entry continues in the direction it turned to");
}

// four entries of one set, then a fifth branch: three refusals age the set to zero, and the
// fourth allocation takes way 0
void replacement() {
  Single s;
  uint64_t base = 0x80000000;
  uint64_t a[5];
  for (int i = 0; i < 5; ++i) a[i] = base + (uint64_t(i + 1) << 16);
  for (int i = 0; i < 5; ++i) check(LpModel::set_of(a[i]) == LpModel::set_of(a[0]), "addresses share a set");
  for (int i = 0; i < 4; ++i) s.run(a[i], 0, 1);
  check(s.lp.counts().allocations == 4, "four ways allocated");
  unsigned set = LpModel::set_of(a[0]);
  for (int round = 1; round <= 3; ++round) {
    s.run(a[4], 0, 1);
    check(s.lp.counts().refused == unsigned(round), "refused while every way is aged");
    for (unsigned w = 0; w < kLpWays; ++w) check(s.lp.entry(set, w).age == kLpAgeMax - round, "ages fall by one");
  }
  s.run(a[4], 0, 1);
  check(s.lp.counts().allocations == 5 && s.lp.entry(set, 0).tag == LpModel::tag_of(a[4]),
        "the first way of age zero is replaced");
  check(s.lp.entry(set, 0).alloc == 4, "allocation numbers count allocations");
}

// two slots that find one entry: slot 0 keeps it
void shared_entry() {
  Single s;
  const uint64_t a = 0x80000104;
  const uint64_t b = a ^ 0x10010;
  check(LpModel::set_of(a) == LpModel::set_of(b) && LpModel::tag_of(a) == LpModel::tag_of(b), "aliases");
  s.run(a, 0, 1);
  std::array<LpSlot, 2> slot{{cond(a, 1), cond(b, 1)}};
  std::array<LpSlotMeta, 2> meta = s.lp.lookup(slot, s.cfg);
  check(meta[0].hit && !meta[1].hit, "slot 1 misses the entry that slot 0 hits");
  LpConfig off;
  off.enable = false;
  meta = s.lp.lookup(slot, off);
  check(!meta[0].hit && !meta[1].hit, "nothing hits with LP_EN clear");
}

// training that reaches an entry allocated again after the lookup neither trains nor allocates
void stale_training() {
  Single s;
  const uint64_t a = 0x80000300;
  s.run(a, 0, 1);
  LpRecord rec;
  rec.slot[0] = cond(a, 0);
  rec.meta = s.lp.lookup(rec.slot, s.cfg);
  rec.cbp_taken = 1;
  rec.predicted = s.lp.predict(rec.slot, rec.meta, 1);
  check(rec.meta[0].hit, "lookup hits");
  s.lp.flush();
  s.run(a, 0, 1);
  s.lp.train(rec, s.cfg);
  check(s.lp.counts().stale == 1 && s.lp.counts().allocations == 2, "a replaced entry is not trained");
  const LpEntry* e = s.find(a);
  check(e && !e->synced, "the new entry is left alone");
}

// a loop longer than the count: the count stops at 4,095, no override, the trip count is kept
void saturation() {
  Single s;
  const uint64_t a = 0x80000520;
  for (int run = 0; run < 8; ++run) {
    for (int i = 0; i < 300; ++i) s.run(a, i < 299, 1);
  }
  const LpEntry* e = s.find(a);
  check(e && e->trip == 300 && e->conf == kLpConfMax, "trip count of 300 learned");
  for (int i = 0; i < 4200; ++i) s.run(a, 1, 1);
  e = s.find(a);
  check(e && e->count == kLpCountMax && e->conf == 0, "count saturates and the long run clears the confidence");
  bool over = true;
  s.run(a, 0, 1, &over);
  e = s.find(a);
  check(e && e->trip == 300 && e->conf == 0, "an exit seen at 4,095 keeps the trip count");
}

// a record whose slot 0 raises the age of its entry and whose slot 1 fails to allocate in the
// same set: the two cancel for that entry, and the other ways fall
void same_record() {
  Single s;
  const uint64_t loop = 0x80000010;
  for (int exit = 0; exit < 6; ++exit) {
    for (int i = 1; i <= 10; ++i) s.run(loop, i < 10, 1);
  }
  for (int i = 1; i <= 3; ++i) s.run(loop + (uint64_t(i) << 16), 0, 1);
  unsigned set = LpModel::set_of(loop);
  for (int i = 1; i < 10; ++i) s.run(loop, 1, 1);
  LpRecord rec;
  rec.slot[0] = cond(loop, 0);
  rec.slot[1] = cond(loop + (uint64_t(4) << 16), 0);
  rec.meta = s.lp.lookup(rec.slot, s.cfg);
  rec.cbp_taken = 3;
  rec.predicted = s.lp.predict(rec.slot, rec.meta, rec.cbp_taken);
  check(rec.meta[0].over && (rec.predicted & 1) == 0 && !rec.meta[1].hit, "override at the exit, slot 1 misses");
  s.lp.update(rec, s.cfg);
  s.lp.train(rec, s.cfg);
  unsigned way = rec.meta[0].way;
  check(s.lp.counts().refused == 1, "the allocation of slot 1 finds no way");
  for (unsigned w = 0; w < kLpWays; ++w) {
    unsigned want = w == way ? kLpAgeMax : kLpAgeMax - 1;
    check(s.lp.entry(set, w).age == want, "an age rise and a fall of one record cancel");
  }
}

}  // namespace

int main() {
  counted_loop();
  inverted_allocation();
  replacement();
  shared_entry();
  stale_training();
  saturation();
  same_record();
  if (failures) return 1;
  std::printf("PASS lp_model_check\n");
  return 0;
}
