#pragma once
#include <cstdint>
#include <deque>
#include <map>
#include <string>
#include <vector>

namespace gm {

// the temporal prefetcher as doc/interface.rst gives it, driven by its triggers, fills, lookups that hit,
// pushes and sent hints; where the order or cycle is free it keeps every outcome the specification allows
class TpfModel {
 public:
  static constexpr unsigned kRecords = 2048;
  static constexpr unsigned kSets = 256;
  static constexpr unsigned kWays = 8;
  static constexpr unsigned kWindow = 8;
  static constexpr unsigned kQueue = 4;
  static constexpr unsigned kHintQueue = 4;

  struct Record {
    uint64_t line = 0;
    unsigned owner = 0;
    uint64_t position = 0;
    bool written = false;
    // reported within the cycles before a flush or disable that may drop it
    bool optional = false;
  };

  struct Way {
    bool valid = false;
    unsigned tag = 0;
    unsigned owner = 0;
    uint64_t position = 0;
  };

  struct Change {
    bool flush = false;
    bool enable = true;
    bool partition = false;
    unsigned owner = 0;
  };

  struct Counts {
    uint64_t triggers = 0;
    uint64_t window_hits = 0;
    uint64_t queued = 0;
    // queued triggers that find their line in the index as it stands at the trigger
    uint64_t must_hit = 0;
    uint64_t drops_possible = 0;
    uint64_t lookups_hit = 0;
    uint64_t restarts = 0;
    uint64_t first_record_failed = 0;
    uint64_t stale_first_record = 0;
    uint64_t pushes = 0;
    uint64_t sends = 0;
    uint64_t fills = 0;
    uint64_t records = 0;
    uint64_t hinted_records = 0;
    uint64_t optional_records = 0;
    uint64_t kept_hints = 0;
    uint64_t cleared_hints = 0;
    uint64_t changes = 0;
    uint64_t hint_queue_full = 0;
    uint64_t shared_line_streams = 0;
    uint64_t late_hinted_records = 0;
    uint64_t longest_stream = 0;
  };

  static unsigned set_of(uint64_t line) { return unsigned((line ^ (line >> 8)) & 0xff); }
  static unsigned tag_of(uint64_t line) { return unsigned((line >> 8) & 0x7fff); }

  void reset();
  void configure(bool enable, bool partition, unsigned owner);

  // window check of a trigger; returns the hinted answer
  bool trigger(uint64_t cycle, uint64_t line, unsigned owner, bool in_change_cycle);
  // a reported fill; returns whether it is recorded (optional ones count as recorded)
  bool fill(uint64_t cycle, uint64_t line, unsigned owner, bool hinted, bool record_enable, bool l2_miss);
  void change(uint64_t cycle, const Change &change, bool hint_presented_unsent);
  std::string restart(uint64_t cycle);
  std::string push(uint64_t cycle, uint64_t line, unsigned sends_this_cycle);
  std::string send(uint64_t line);
  std::string presented(uint64_t line) const;
  std::string idle_check(uint64_t cycle);

  const Counts &counts() const { return counts_; }
  size_t hint_queue() const { return hints_.size(); }
  bool stream_active() const;
  uint64_t record_count() const { return head_; }
  std::vector<std::string> take_problems() {
    std::vector<std::string> taken;
    taken.swap(problems_);
    return taken;
  }
  uint64_t shared_line = 0;
  std::string last_restart_text_;
  unsigned stall_bound = 64;
  unsigned lookup_bound = 64;

 private:
  struct Trigger {
    uint64_t cycle = 0;
    uint64_t line = 0;
    unsigned owner = 0;
    uint64_t head_before = 0;
    bool droppable = false;
    // an earlier restart may have been this trigger's
    bool maybe_served = false;
    // lookups on the index as it stood at the trigger, with and without the optional records
    std::vector<uint64_t> hits;
    bool misses = false;
  };

  struct Stream {
    bool reading = false;
    uint64_t next = 0;
    uint64_t end_low = 0;
    uint64_t end_high = 0;
    uint64_t trigger_cycle = 0;
  };

  struct Index {
    Way ways[kSets][kWays];
  };

  void lookup(const Index &index, uint64_t line, std::vector<uint64_t> &hits, bool &misses) const;
  void lookup_both(uint64_t line, std::vector<uint64_t> &hits, bool &misses) const;
  void update(Index &index, const Record &record);
  void rebuild_certain();
  const Record *read(uint64_t position) const;
  bool pushable(const Stream &stream, const Record *&record, std::string &why) const;
  void problem(const std::string &text);

  bool enable_ = true;
  bool partition_ = false;
  unsigned owner_ = 0;

  std::vector<Record> ring_ = std::vector<Record>(kRecords);
  uint64_t head_ = 0;
  Index all_;
  Index certain_;
  // records since the last flush, to rebuild the index without the optional ones
  std::vector<Record> log_;
  std::deque<std::pair<uint64_t, uint64_t>> recent_;
  uint64_t optional_total_ = 0;
  uint64_t last_restart_ = 0;

  std::deque<Trigger> pending_;
  std::vector<Stream> candidates_;
  std::deque<uint64_t> window_;
  unsigned ahead_ = 0;
  std::deque<uint64_t> hints_;
  uint64_t last_push_ = 0;
  unsigned owed_cycles_ = 0;
  uint64_t stream_pushes_ = 0;
  uint64_t advance_cycle_ = ~0ull;
  bool advance_met_push_ = false;
  Counts counts_;
  std::vector<std::string> problems_;
};

}  // namespace gm
