#include "gm_tpf_model.h"

#include <algorithm>
#include <cstdio>

namespace gm {

namespace {

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "%llx", (unsigned long long)value);
  return text;
}

}  // namespace

void TpfModel::reset() {
  ring_.assign(kRecords, Record());
  head_ = 0;
  all_ = Index();
  certain_ = Index();
  log_.clear();
  recent_.clear();
  optional_total_ = 0;
  pending_.clear();
  candidates_.clear();
  window_.clear();
  ahead_ = 0;
  hints_.clear();
}

void TpfModel::configure(bool enable, bool partition, unsigned owner) {
  enable_ = enable;
  partition_ = partition;
  owner_ = owner;
}

void TpfModel::problem(const std::string &text) {
  if (problems_.size() < 64) problems_.push_back(text);
}

const TpfModel::Record *TpfModel::read(uint64_t position) const {
  const Record &record = ring_[position % kRecords];
  return record.written ? &record : nullptr;
}

void TpfModel::lookup(const Index &index, uint64_t line, std::vector<uint64_t> &hits, bool &misses) const {
  const Way *ways = index.ways[set_of(line)];
  for (unsigned way = 0; way < kWays; way++) {
    if (!ways[way].valid || ways[way].tag != tag_of(line)) continue;
    if (partition_ && ways[way].owner != owner_) continue;
    if (std::find(hits.begin(), hits.end(), ways[way].position) == hits.end()) hits.push_back(ways[way].position);
    return;
  }
  misses = true;
}

void TpfModel::lookup_both(uint64_t line, std::vector<uint64_t> &hits, bool &misses) const {
  lookup(all_, line, hits, misses);
  lookup(certain_, line, hits, misses);
}

void TpfModel::update(Index &index, const Record &record) {
  Way *ways = index.ways[set_of(record.line)];
  unsigned tag = tag_of(record.line);
  int chosen = -1;
  for (unsigned way = 0; way < kWays && chosen < 0; way++)
    if (ways[way].valid && ways[way].tag == tag) chosen = int(way);
  for (unsigned way = 0; way < kWays && chosen < 0; way++)
    if (!ways[way].valid) chosen = int(way);
  if (chosen < 0) {
    uint64_t oldest = 0;
    for (unsigned way = 0; way < kWays; way++) {
      uint64_t age = (record.position + 2 * kRecords - 1 - ways[way].position % kRecords) % kRecords;
      if (chosen < 0 || age > oldest) {
        chosen = int(way);
        oldest = age;
      }
    }
  }
  Way &way = ways[chosen];
  way.valid = true;
  way.tag = tag;
  way.owner = record.owner;
  way.position = record.position;
}

void TpfModel::rebuild_certain() {
  certain_ = Index();
  for (const Record &record : log_)
    if (!record.optional) update(certain_, record);
}

bool TpfModel::trigger(uint64_t cycle, uint64_t line, unsigned owner, bool in_change_cycle) {
  counts_.triggers++;
  if (!enable_) return false;
  for (size_t newer = 0; newer < window_.size(); newer++) {
    if (window_[newer] != line) continue;
    ahead_ = unsigned(newer);
    advance_cycle_ = cycle;
    advance_met_push_ = false;
    counts_.window_hits++;
    return true;
  }
  if (in_change_cycle) return false;

  // the trigger queue can hold at most the triggers not yet known to be looked up
  while (!pending_.empty() && pending_.front().cycle + lookup_bound < cycle) {
    const Trigger &old = pending_.front();
    std::vector<uint64_t> hits;
    bool misses = old.misses;
    lookup_both(old.line, hits, misses);
    if (!old.hits.empty() && !misses && !hits.empty() && !old.droppable && !old.maybe_served)
      problem("cycle " + std::to_string(cycle) + ": trigger of line " + hex(old.line) + " in cycle " +
           std::to_string(old.cycle) + " finds its line in the index but restarted no stream within " +
           std::to_string(lookup_bound) + " cycles");
    pending_.pop_front();
  }
  Trigger entry;
  entry.cycle = cycle;
  entry.line = line;
  entry.owner = owner;
  entry.head_before = head_;
  entry.droppable = pending_.size() >= kQueue;
  lookup_both(line, entry.hits, entry.misses);
  counts_.queued++;
  if (!entry.hits.empty() && !entry.misses) counts_.must_hit++;
  if (entry.droppable) counts_.drops_possible++;
  pending_.push_back(entry);
  return false;
}

bool TpfModel::fill(uint64_t cycle, uint64_t line, unsigned owner, bool hinted, bool record_enable, bool l2_miss) {
  counts_.fills++;
  if (!enable_ || !record_enable || !(l2_miss || hinted)) return false;
  Record record;
  record.line = line;
  record.owner = owner;
  record.position = head_++;
  record.written = true;
  ring_[record.position % kRecords] = record;
  update(all_, record);
  update(certain_, record);
  log_.push_back(record);
  recent_.push_back({cycle, record.position});
  while (!recent_.empty() && recent_.front().first + 10 < cycle) recent_.pop_front();
  counts_.records++;
  if (hinted) {
    counts_.hinted_records++;
    if (std::find(window_.begin(), window_.end(), line) == window_.end()) counts_.late_hinted_records++;
  }
  return true;
}

void TpfModel::change(uint64_t cycle, const Change &change, bool hint_presented_unsent) {
  bool disable = enable_ && !change.enable;
  bool clears = change.flush || disable || change.owner != owner_ || change.partition != partition_;
  if (clears) {
    counts_.changes++;
    candidates_.clear();
    window_.clear();
    ahead_ = 0;
    pending_.clear();
    size_t before = hints_.size();
    if (hint_presented_unsent && !hints_.empty()) {
      hints_.erase(hints_.begin() + 1, hints_.end());
      counts_.kept_hints++;
    } else {
      hints_.clear();
    }
    counts_.cleared_hints += before - hints_.size();
  }

  // records of fills reported shortly before may have been dropped with the record queue
  while (!recent_.empty() && recent_.front().first + 10 < cycle) recent_.pop_front();
  if ((change.flush || disable) && !recent_.empty()) {
    for (const auto &entry : recent_) {
      Record &record = ring_[entry.second % kRecords];
      if (record.position != entry.second) continue;
      record.optional = true;
      optional_total_++;
      counts_.optional_records++;
      for (Record &logged : log_)
        if (logged.position == entry.second) logged.optional = true;
    }
    recent_.clear();
    if (!change.flush) rebuild_certain();
  }
  if (change.flush) {
    all_ = Index();
    certain_ = Index();
    log_.clear();
  }
  enable_ = change.enable;
  partition_ = change.partition;
  owner_ = change.owner;
}

std::string TpfModel::restart(uint64_t cycle) {
  counts_.lookups_hit++;
  last_restart_ = cycle;
  if (!enable_) return "a lookup restarted the stream while TPF_EN is clear";
  // the lookup belongs to the oldest trigger that can hit, or to a younger one when every trigger before it
  // could have been dropped or missed
  size_t chosen = pending_.size();
  std::vector<std::pair<uint64_t, const Trigger *>> positions;
  for (size_t i = 0; i < pending_.size(); i++) {
    const Trigger &entry = pending_[i];
    std::vector<uint64_t> hits = entry.hits;
    bool misses = entry.misses;
    lookup_both(entry.line, hits, misses);
    if (hits.empty()) continue;
    if (chosen == pending_.size()) chosen = i;
    for (uint64_t position : hits) positions.push_back({position, &entry});
    if (!misses && !entry.droppable && !entry.maybe_served) break;
  }
  if (chosen == pending_.size()) {
    std::string lines;
    for (const Trigger &entry : pending_) lines += " " + hex(entry.line);
    return "a lookup restarted the stream, but no queued trigger finds its line in the index (queued:" +
           (lines.empty() ? std::string(" none") : lines) + ")";
  }
  counts_.restarts++;
  stream_pushes_ = 0;
  window_.clear();
  ahead_ = 0;
  candidates_.clear();
  bool any_reading = false;
  bool shared = false;
  for (const auto &candidate : positions) {
    uint64_t position = candidate.first;
    const Trigger &entry = *candidate.second;
    shared = shared || (shared_line && entry.line == shared_line);
    Stream stream;
    stream.trigger_cycle = entry.cycle;
    const Record *first = read(position);
    if (first && first->line == entry.line && (!partition_ || first->owner == owner_)) {
      stream.reading = true;
      stream.next = first->position + 1;
      stream.end_low = std::max(stream.next, entry.head_before > optional_total_ ? entry.head_before - optional_total_ : 0);
      stream.end_high = head_;
      any_reading = true;
    } else if (first && first->position % kRecords == position % kRecords && first->position != position) {
      counts_.stale_first_record++;
    }
    candidates_.push_back(stream);
  }
  last_restart_text_ = "restart taken for";
  for (const auto &candidate : positions)
    last_restart_text_ += " line " + hex(candidate.second->line) + " (cycle " + std::to_string(candidate.second->cycle) +
                          ") at position " + std::to_string(candidate.first);
  last_restart_text_ += ", " + std::to_string(pending_.size()) + " queued";
  // the younger triggers that could have been this lookup's are settled by the first push
  for (const auto &candidate : positions) const_cast<Trigger *>(candidate.second)->maybe_served = true;
  pending_.erase(pending_.begin(), pending_.begin() + chosen + 1);
  if (!any_reading) counts_.first_record_failed++;
  if (shared) counts_.shared_line_streams++;
  return "";
}

bool TpfModel::pushable(const Stream &stream, const Record *&record, std::string &why) const {
  record = nullptr;
  if (!stream.reading) {
    why = "the stream stopped";
    return false;
  }
  if (stream.next >= stream.end_high) {
    why = "the stream reached its end";
    return false;
  }
  record = read(stream.next);
  if (!record) {
    why = "position " + std::to_string(stream.next) + " was never written";
    return false;
  }
  if (partition_ && record->owner != owner_) {
    why = "the record at position " + std::to_string(stream.next) + " belongs to owner " + hex(record->owner);
    return false;
  }
  return true;
}

bool TpfModel::stream_active() const {
  for (const Stream &stream : candidates_)
    if (stream.reading) return true;
  return false;
}

std::string TpfModel::push(uint64_t cycle, uint64_t line, unsigned sends_this_cycle) {
  if (!enable_) return "line " + hex(line) + " pushed while TPF_EN is clear";
  // the rules of room are reported after the push is taken, so that the model stays in step
  std::string room;
  if (ahead_ >= kWindow)
    room = "line " + hex(line) + " pushed with 8 lines already pushed after the newest window line a trigger found" +
           (advance_met_push_ ? " (that trigger, in cycle " + std::to_string(advance_cycle_) + ", met a push in its cycle)"
                              : std::string());
  if (hints_.size() >= kHintQueue + sends_this_cycle) room = "line " + hex(line) + " pushed into a full hint queue";
  if (advance_cycle_ == cycle) advance_met_push_ = true;
  std::vector<Stream> matched;
  std::string expected;
  for (const Stream &stream : candidates_) {
    Stream next = stream;
    for (int tries = 0; tries < 4; tries++) {
      const Record *record = nullptr;
      std::string why;
      if (!pushable(next, record, why)) {
        expected += (expected.empty() ? "" : ", or ") + why;
        break;
      }
      if (record->line == line) {
        next.next++;
        next.end_low = std::max(next.end_low, next.next);
        matched.push_back(next);
        break;
      }
      expected += (expected.empty() ? "line " : ", or line ") + hex(record->line) + " at position " +
                  std::to_string(next.next);
      if (!record->optional) break;
      next.next++;
    }
  }
  if (matched.empty())
    return "line " + hex(line) + " pushed where the model expects " + (expected.empty() ? "no stream" : expected);
  candidates_ = matched;
  bool one_trigger = true;
  for (const Stream &stream : candidates_) one_trigger = one_trigger && stream.trigger_cycle == candidates_[0].trigger_cycle;
  while (one_trigger && !pending_.empty() && pending_.front().cycle <= candidates_[0].trigger_cycle) pending_.pop_front();
  window_.push_front(line);
  if (window_.size() > kWindow) window_.pop_back();
  ahead_++;
  hints_.push_back(line);
  if (hints_.size() >= kHintQueue) counts_.hint_queue_full++;
  counts_.pushes++;
  counts_.longest_stream = std::max(counts_.longest_stream, ++stream_pushes_);
  last_push_ = cycle;
  return room;
}

std::string TpfModel::send(uint64_t line) {
  counts_.sends++;
  if (hints_.empty()) return "hint " + hex(line) + " sent, but the model has no line in the hint queue";
  uint64_t expected = hints_.front();
  hints_.pop_front();
  if (expected != line) return "hint " + hex(line) + " sent where the hint queue's oldest line is " + hex(expected);
  return "";
}

std::string TpfModel::presented(uint64_t line) const {
  if (hints_.empty()) return "hint " + hex(line) + " presented, but the model has no line in the hint queue";
  if (hints_.front() != line) return "hint " + hex(line) + " presented where the oldest line is " + hex(hints_.front());
  return "";
}

std::string TpfModel::idle_check(uint64_t cycle) {
  bool owed = enable_ && !candidates_.empty() && ahead_ < kWindow && hints_.size() < kHintQueue;
  for (const Stream &stream : candidates_) {
    const Record *record = nullptr;
    std::string why;
    owed = owed && pushable(stream, record, why) && stream.next < stream.end_low;
  }
  if (!owed || last_push_ == cycle || last_restart_ == cycle) {
    owed_cycles_ = 0;
    return "";
  }
  if (++owed_cycles_ != stall_bound) return "";
  const Stream &stream = candidates_.front();
  return "the stream has line " + hex(read(stream.next)->line) + " at position " + std::to_string(stream.next) +
         " to push, room in the window and the hint queue, and pushed nothing for " + std::to_string(stall_bound) +
         " cycles";
}

}  // namespace gm
