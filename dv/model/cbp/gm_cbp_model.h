#ifndef GM_CBP_MODEL_H
#define GM_CBP_MODEL_H

#include <array>
#include <cstdint>
#include <deque>
#include <vector>

namespace gm {

// layout constants shared with rtl/include/gm_cbp_defs.vh and gm_defs.vh
constexpr int kTables = 4;
constexpr int kRows = 512;
constexpr int kCols = 8;
constexpr int kBimRows = 256;
constexpr int kBimCols = 64;
constexpr int kFoldIdxW = 10;
constexpr int kFoldTag1W = 12;
constexpr int kFoldTag2W = 11;
constexpr int kMetaW = 144;
constexpr int kCands = 4;
constexpr int kAllocTables = 2;
constexpr int kMetaWords = (kMetaW + 31) / 32;
constexpr int kEnBim = 0;
constexpr int kEnTage = 1;
constexpr int kFlBim = 0;
constexpr int kFlTage = 1;
constexpr int kRdrSerial = 0;
constexpr int kTypeCond = 0;

// indexing choices of the ahead lookup; the defaults are the ones the RTL implements
struct CbpIndexing {
  unsigned fly_terms = 1;    // address bits xored into each in-flight bit
  int fly_shift = 0;         // added to every in-flight bit position
  unsigned path3_bits = 12;  // bits of the B(k-3) start hash xored into the partial tag
  unsigned path2_bits = 2;   // bits of the B(k-2) start hash xored into the partial tag
  unsigned cur_terms = 2;    // address bits xored into each of the two bits of B(k)
  unsigned cur0_pos = 3;     // first address bit of the column bit of B(k)
  unsigned cur1_pos = 2;     // first address bit of the tag bit of B(k)
  unsigned cur_step = 3;     // distance between the address bits of one B(k) bit
  std::array<int, 4> length_offset{{-4, 0, 0, 0}};  // history length change of the ahead lookup
  std::array<int, 4> reference_length{{8, 32, 128, 512}};  // history lengths of the reference lookup
  std::array<unsigned, 3> fold_w{{kFoldIdxW, kFoldTag1W, kFoldTag2W}};  // fold widths
  // a hash of the whole start of B(k) in the tag of the functional lookup, which keeps the
  // successors of one block apart; the stages cannot add it, so the cycle interface ignores it
  bool cur_whole = false;
};

CbpIndexing& cbp_indexing();

struct CbpFold {
  uint32_t idx = 0;
  uint32_t tag1 = 0;
  uint32_t tag2 = 0;
};

struct CbpMetaTable {
  unsigned row = 0;
  unsigned col = 0;
  unsigned tag = 0;
  unsigned u = 0;
};

struct CbpMeta {
  bool valid = false;
  std::array<CbpMetaTable, kTables> t{};
  unsigned brow = 0;
  unsigned bcol = 0;
  bool bok = false;
  unsigned bctr = 0;
  unsigned prov = 0;
  unsigned alt = 0;
  unsigned pctr = 0;
  unsigned actr = 0;
  unsigned taken = 0;

  std::array<uint32_t, kMetaWords> pack() const;
  static CbpMeta unpack(const uint32_t* words);
};

struct CbpRecord {
  unsigned owner = 0;
  uint32_t pdi = 0;
  bool pdiv = false;
  unsigned rvalid = 0;
  unsigned rtaken = 0;
  CbpMeta meta;
};

struct CbpConfig {
  unsigned enable = 0x7f;
  bool part_en = false;
  unsigned owner = 0;
};

// stage registers
// hit is indexed by {cur1, bit of B(k-1)}
struct CbpCand {
  unsigned hit = 0;
  unsigned ctr0 = 0;
  unsigned ctr1 = 0;
  unsigned u = 0;
};

struct CbpTableStages {
  unsigned s3_row = 0, s3_tag = 0, s3_colx = 0;
  std::array<CbpCand, 4> s2_cand{};
  std::array<unsigned, 4> s2_late{};  // stored tag bits against the tag, at the B(k-2) hash bits
  unsigned s2_half = 0, s2_colx = 0, s2_tag = 0, s2_row = 0;
  std::array<CbpCand, 2> s1_cand{};
  unsigned s1_c2 = 0, s1_c3 = 0, s1_colx0 = 0, s1_tag = 0, s1_row = 0;
};

struct CbpBimStages {
  unsigned s3_row = 0, s3_colp = 0;
  std::array<unsigned, 8> s2_ent{};
  unsigned s2_ok = 0, s2_b3 = 0, s2_colp = 0, s2_row = 0;
  std::array<unsigned, 4> s1_ent{};
  unsigned s1_ok = 0, s1_b2 = 0, s1_b3 = 0, s1_colp = 0, s1_row = 0;
};

struct CbpPick {
  unsigned u = 0;
  unsigned bctr = 0;
  unsigned prov = 0;
  unsigned alt = 0;
  unsigned pctr = 0;
  unsigned actr = 0;
  unsigned taken = 0;
};

struct CbpLast {
  struct Common {
    unsigned row = 0, colx0 = 0, c3 = 0, c2 = 0, tag = 0;
  };
  std::array<Common, kTables> t{};
  unsigned brow = 0, bcolp = 0, bb3 = 0, bb2 = 0, bb1 = 0, bok = 0;
  std::array<CbpPick, kCands> pick{};
};

struct CbpSnap {
  std::array<CbpTableStages, kTables> t{};
  CbpBimStages b;
  CbpLast s0;
  unsigned valid = 0;
};

struct CbpInputs {
  bool adv = false;
  bool valid = false;
  uint64_t pc = 0;
  bool rdr_valid = false;
  unsigned rdr_kind = 0;
  bool rdr_cold = false;
  CbpConfig cfg;
  unsigned flush = 0;
  std::array<CbpFold, kTables> fold{};
  bool ahead = false;  // the read stages of the restored row, presented in the arbitration cycle
  CbpSnap ahead_snap;
  bool restore = false;
  bool live = false;  // the redirected block is the one in the final-selection register
  CbpSnap restore_snap;
  bool trn_valid = false;
  CbpRecord rec;
  bool urgent = false;
};

struct CbpOutputs {
  unsigned taken = 0;
  bool stall = false;
  bool trn_ready = false;
  CbpMeta meta;
};

struct CbpEntry {
  unsigned tag = 0, ctr0 = 0, ctr1 = 0, u = 0, owner = 0;
  bool valid = false;
};

using CbpRow = std::array<CbpEntry, kCols>;
using CbpBimRow = std::array<unsigned, kBimCols>;
using CbpBimHalf = std::array<unsigned, kBimCols / 2>;

// one training operation of a tagged table
struct CbpOp {
  unsigned row = 0, col = 0, kind = 0, tag = 0, owner = 0, en = 0, dir = 0, uop = 0;
};

struct CbpBimOp {
  unsigned row = 0, col = 0, owner = 0, en = 0, dir = 0;
};

struct CbpDecoded {
  std::array<bool, kTables> need{};
  std::array<CbpOp, kTables> op{};
  bool bneed = false;
  CbpBimOp bop;
  bool alloc = false;
  bool found = false;
};

// folds of a global history (newest outcome first), over the reference lengths, or for the ahead
// lookup over 8, 32, 128 and 512 outcomes changed by the length offsets
std::array<CbpFold, kTables> cbp_fold_history(const std::deque<uint8_t>& newest_first, bool ahead = true);

class CbpModel {
 public:
  // ahead = true indexes as the hardware does; false indexes from B(k) and history up to B(k-1)
  explicit CbpModel(bool ahead = true);

  void reset();

  // cycle interface (ahead mode)
  CbpOutputs eval(const CbpInputs& in) const;
  void step(const CbpInputs& in);
  CbpSnap snapshot() const;
  // count of table and row-flag updates, to tell when a lookup could have seen other contents
  uint64_t writes() const { return writes_; }
  // training events, for the coverage of the engine cases
  struct Events {
    uint64_t chained = 0;       // an operation started from the row its predecessor just merged
    uint64_t skipped = 0;       // a merged row equal to the row read, not written
    uint64_t row_waits = 0;     // a bimodal operation held a cycle behind a write to its row
    uint64_t flushed_wait = 0;  // a flush that dropped a waiting operation
    uint64_t flushed_write = 0;  // a flush that blocked the write of an operation
  };
  const Events& events() const { return events_; }
  uint64_t agings() const { return agings_; }

  // functional interface (either mode): prediction for one block, immediate training
  CbpMeta predict(uint64_t pc, const std::array<CbpFold, kTables>& fold, const uint64_t fly_pc[4],
                  const CbpConfig& cfg) const;
  CbpMeta predict_plain(uint64_t pc, const std::array<CbpFold, kTables>& fold,
                        const CbpConfig& cfg) const;
  void train_now(const CbpRecord& rec, const CbpConfig& cfg);

  static unsigned fly_pos(int structure, int stage);
  static unsigned cur_bit(uint64_t pc);
  static unsigned cur1_bit(uint64_t pc);
  static CbpDecoded decode(const CbpRecord& rec, const CbpConfig& cfg);
  static CbpRow merge(const CbpRow& row, const CbpOp& op, bool uvalid, bool part_en);

 private:
  struct Engine {
    unsigned state = 0;
    CbpOp op;
    CbpOp pend;
    bool pend_valid = false;
    CbpRow buf{};
    unsigned buf_row = 0;
    bool buf_valid = false;
    bool miss = false;
  };
  struct BimEngine {
    unsigned state = 0;
    CbpBimOp op;
    CbpBimOp pend;
    bool pend_valid = false;
    CbpBimHalf buf{};
    unsigned buf_half = 0;
    bool buf_valid = false;
    bool miss = false;
  };

  bool ahead_;
  std::vector<CbpRow> tab_[kTables];
  std::vector<bool> row_valid_[kTables];
  std::vector<bool> row_uvalid_[kTables];
  std::vector<CbpBimRow> bim_;
  std::vector<bool> bhalf_valid_;
  std::vector<unsigned> brow_owner_;

  CbpSnap st_;
  bool cold_q_ = false;
  Engine eng_[kTables];
  BimEngine beng_;
  bool steal_q_ = false;
  bool rec_valid_ = false;
  CbpRecord rec_;
  unsigned age_ = 0;
  uint64_t writes_ = 0;
  Events events_;
  uint64_t agings_ = 0;

  bool dispatch(const CbpInputs& in, CbpDecoded* dec) const;
  CbpMeta meta_out(const CbpLast& s0, unsigned cur0, unsigned cur1) const;
};

}  // namespace gm

#endif
