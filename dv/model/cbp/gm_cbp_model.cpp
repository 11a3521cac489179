#include "gm_cbp_model.h"

#include <algorithm>

namespace gm {

namespace {

enum { kIdle = 0, kRead = 1, kCapture = 2, kWrite = 3 };
enum { kOpUpdate = 0, kOpAlloc = 1, kOpUdec = 2 };
enum { kUKeep = 0, kUInc = 1, kUDec = 2 };

constexpr unsigned kBimInit = 0x5;
constexpr unsigned kTagMask = 0xfff;
constexpr unsigned kFly[5][3] = {{1, 3, 5}, {2, 4, 1}, {3, 5, 2}, {4, 1, 3}, {5, 2, 4}};
constexpr unsigned kTagX[kTables] = {0, 3, 6, 9};
constexpr unsigned kTagY[kTables] = {1, 4, 7, 10};

unsigned bits(uint64_t v, int hi, int lo) {
  return static_cast<unsigned>((v >> lo) & ((1ull << (hi - lo + 1)) - 1));
}

unsigned bit(uint64_t v, unsigned pos) { return static_cast<unsigned>((v >> pos) & 1); }

void put(std::array<uint32_t, kMetaWords>& w, int lsb, int width, unsigned value) {
  for (int i = 0; i < width; ++i) {
    if ((value >> i) & 1) w[(lsb + i) / 32] |= 1u << ((lsb + i) % 32);
  }
}

unsigned get(const uint32_t* w, int lsb, int width) {
  unsigned v = 0;
  for (int i = 0; i < width; ++i) v |= ((w[(lsb + i) / 32] >> ((lsb + i) % 32)) & 1u) << i;
  return v;
}

// extra address bits of the in-flight and current bits, as offsets from the first bit
constexpr unsigned kFlyStep[5] = {0, 6, 11, 17, 23};

unsigned fly_bit(uint64_t pc, int structure, int stage) {
  unsigned v = 0;
  for (unsigned j = 0; j < cbp_indexing().fly_terms; ++j)
    v ^= bit(pc, kFly[structure][stage] + cbp_indexing().fly_shift + kFlyStep[j]);
  return v;
}

constexpr unsigned kPath3Rotate = 5;
constexpr unsigned kPath2Rotate = 9;
constexpr unsigned kCurRotate = 2;

unsigned path_hash(uint64_t pc, unsigned rotate) {
  unsigned h = (bits(pc, 12, 1) ^ bits(pc, 24, 13) ^ bits(pc, 36, 25)) & kTagMask;
  return ((h << rotate) | (h >> (12 - rotate))) & kTagMask;
}

// tag bits that the B(k-2) hash may use, those not taken by the two candidate bits
unsigned path2_mask(int t) {
  unsigned m = 0;
  unsigned n = 0;
  for (unsigned b = 0; b < 12 && n < cbp_indexing().path2_bits; ++b) {
    if (b == kTagX[t] || b == kTagY[t]) continue;
    m |= 1u << b;
    ++n;
  }
  return m;
}

unsigned path3_tag(uint64_t pc) {
  unsigned bits3 = cbp_indexing().path3_bits;
  return path_hash(pc, kPath3Rotate) & (bits3 >= 12 ? kTagMask : ((1u << bits3) - 1));
}

// the B(k-3) hash covers the low path3_bits of the tag, the B(k-2) hash the bits of path2_mask
unsigned path_tag(uint64_t pc3, uint64_t pc2, int t) {
  return path3_tag(pc3) ^ (path_hash(pc2, kPath2Rotate) & path2_mask(t));
}

unsigned step3(unsigned c, bool up) { return up ? (c == 7 ? c : c + 1) : (c == 0 ? c : c - 1); }
unsigned step2(unsigned c, bool up) { return up ? (c == 3 ? c : c + 1) : (c == 0 ? c : c - 1); }

// each bit of the second tag fold goes to three tag bits, so that a short run of not-taken
// outcomes that moves along a long history changes the tag (with the fold shifted by one bit, a
// pair of them could give the tag of another place); GM_CBP_TAG2_SPREAD in gm_cbp_defs.vh
constexpr unsigned kTag2Spread[kFoldTag2W] = {0x910, 0x148, 0x2c0, 0x640, 0x821, 0x301,
                                              0x0a4, 0x061, 0x007, 0x822, 0x444};

unsigned tag2_spread(unsigned fold) {
  unsigned v = 0;
  for (int j = 0; j < kFoldTag2W; ++j) {
    if ((fold >> j) & 1) v ^= kTag2Spread[j];
  }
  return v;
}

struct TableIndex {
  unsigned row, tag, colx;
};

TableIndex table_index(uint64_t pc, const CbpFold& f) {
  unsigned idx = bits(pc, 10, 1) ^ bits(pc, 20, 11) ^ f.idx;
  TableIndex x;
  x.row = idx & 0x1ff;
  x.colx = (((idx >> 9) & 1) << 2) | (bits(pc, 22, 21) ^ (f.tag2 & 3));
  x.tag = (bits(pc, 12, 1) ^ bits(pc, 24, 13) ^ f.tag1 ^ tag2_spread(f.tag2)) & kTagMask;
  return x;
}

unsigned bim_row(uint64_t pc) { return bits(pc, 8, 1) ^ bits(pc, 16, 9); }
unsigned bim_colp(uint64_t pc) {
  return ((bit(pc, 18) ^ bit(pc, 2)) << 1) | (bit(pc, 17) ^ bit(pc, 4));
}

bool same_row(const CbpRow& a, const CbpRow& b) {
  for (int c = 0; c < kCols; ++c) {
    const CbpEntry& x = a[c];
    const CbpEntry& y = b[c];
    if (x.tag != y.tag || x.ctr0 != y.ctr0 || x.ctr1 != y.ctr1 || x.u != y.u || x.owner != y.owner ||
        x.valid != y.valid)
      return false;
  }
  return true;
}

CbpPick choose(const std::array<CbpCand, kTables>& c, unsigned hits, unsigned bctr, bool bok) {
  CbpPick p;
  unsigned pu = 0;
  for (int t = 0; t < kTables; ++t) {
    p.u |= c[t].u << (2 * t);
    if ((hits >> t) & 1) {
      p.alt = p.prov;
      p.actr = p.pctr;
      p.prov = t + 1;
      p.pctr = c[t].ctr0 | (c[t].ctr1 << 3);
      pu = c[t].u;
    }
  }
  p.bctr = bctr;
  unsigned bpred = (bok && (bctr & 2) ? 1 : 0) | (bok && (bctr & 8) ? 2 : 0);
  unsigned apred = p.alt ? (((p.actr >> 2) & 1) | (((p.actr >> 5) & 1) << 1)) : bpred;
  for (int s = 0; s < 2; ++s) {
    unsigned ctr = (p.pctr >> (3 * s)) & 7;
    bool weak = ctr == 3 || ctr == 4;
    unsigned v;
    if (p.prov == 0) v = (bpred >> s) & 1;
    else if (pu == 0 && weak) v = (apred >> s) & 1;
    else v = ctr >> 2;
    p.taken |= v << s;
  }
  return p;
}

// hits of one stored tag against the four tag variants {cur1, b1}, ignoring the bits in skip
unsigned tag_hits(unsigned stored, unsigned tag, int t, bool ok, unsigned skip = 0) {
  unsigned h = 0;
  for (unsigned v = 0; v < 4; ++v) {
    unsigned want = tag ^ ((v & 1) << kTagX[t]) ^ (((v >> 1) & 1) << kTagY[t]);
    if (ok && ((stored ^ want) & ~skip) == 0) h |= 1u << v;
  }
  return h;
}

}  // namespace

CbpIndexing& cbp_indexing() {
  static CbpIndexing ix;
  return ix;
}

std::array<CbpFold, kTables> cbp_fold_history(const std::deque<uint8_t>& newest_first, bool ahead) {
  static constexpr int kLength[kTables] = {8, 32, 128, 512};
  const CbpIndexing& ix = cbp_indexing();
  std::array<CbpFold, kTables> f{};
  for (int t = 0; t < kTables; ++t) {
    int length = std::max(0, ahead ? kLength[t] + ix.length_offset[t] : ix.reference_length[t]);
    int n = std::min<int>(length, int(newest_first.size()));
    for (int i = 0; i < n; ++i) {
      if (!newest_first[i]) continue;
      f[t].idx ^= 1u << (i % ix.fold_w[0]);
      f[t].tag1 ^= 1u << (i % ix.fold_w[1]);
      f[t].tag2 ^= 1u << (i % ix.fold_w[2]);
    }
  }
  return f;
}

std::array<uint32_t, kMetaWords> CbpMeta::pack() const {
  std::array<uint32_t, kMetaWords> w{};
  put(w, 0, 1, valid);
  for (int t = 0; t < kTables; ++t) {
    int b = 1 + 26 * t;
    put(w, b + 0, 9, this->t[t].row);
    put(w, b + 9, 3, this->t[t].col);
    put(w, b + 12, 12, this->t[t].tag);
    put(w, b + 24, 2, this->t[t].u);
  }
  put(w, 105, 8, brow);
  put(w, 113, 6, bcol);
  put(w, 119, 1, bok);
  put(w, 120, 4, bctr);
  put(w, 124, 3, prov);
  put(w, 127, 3, alt);
  put(w, 130, 6, pctr);
  put(w, 136, 6, actr);
  put(w, 142, 2, taken);
  return w;
}

CbpMeta CbpMeta::unpack(const uint32_t* w) {
  CbpMeta m;
  m.valid = get(w, 0, 1);
  for (int t = 0; t < kTables; ++t) {
    int b = 1 + 26 * t;
    m.t[t].row = get(w, b + 0, 9);
    m.t[t].col = get(w, b + 9, 3);
    m.t[t].tag = get(w, b + 12, 12);
    m.t[t].u = get(w, b + 24, 2);
  }
  m.brow = get(w, 105, 8);
  m.bcol = get(w, 113, 6);
  m.bok = get(w, 119, 1);
  m.bctr = get(w, 120, 4);
  m.prov = get(w, 124, 3);
  m.alt = get(w, 127, 3);
  m.pctr = get(w, 130, 6);
  m.actr = get(w, 136, 6);
  m.taken = get(w, 142, 2);
  return m;
}

CbpModel::CbpModel(bool ahead) : ahead_(ahead) { reset(); }

unsigned CbpModel::fly_pos(int structure, int stage) { return kFly[structure][stage]; }

unsigned CbpModel::cur_bit(uint64_t pc) {
  unsigned v = 0;
  for (unsigned j = 0; j < cbp_indexing().cur_terms; ++j)
    v ^= bit(pc, cbp_indexing().cur0_pos + j * cbp_indexing().cur_step);
  return v;
}

unsigned CbpModel::cur1_bit(uint64_t pc) {
  unsigned v = 0;
  for (unsigned j = 0; j < cbp_indexing().cur_terms; ++j)
    v ^= bit(pc, cbp_indexing().cur1_pos + j * cbp_indexing().cur_step);
  return v;
}

void CbpModel::reset() {
  for (int t = 0; t < kTables; ++t) {
    tab_[t].assign(kRows, CbpRow{});
    row_valid_[t].assign(kRows, false);
    row_uvalid_[t].assign(kRows, false);
    eng_[t] = Engine{};
  }
  CbpBimRow init;
  init.fill(kBimInit);
  bim_.assign(kBimRows, init);
  bhalf_valid_.assign(2 * kBimRows, false);
  brow_owner_.assign(kBimRows, 0);
  beng_ = BimEngine{};
  st_ = CbpSnap{};
  cold_q_ = false;
  steal_q_ = false;
  rec_valid_ = false;
  rec_ = CbpRecord{};
  age_ = 0;
  ++writes_;
}

CbpSnap CbpModel::snapshot() const { return st_; }

CbpDecoded CbpModel::decode(const CbpRecord& rec, const CbpConfig& cfg) {
  CbpDecoded d;
  const CbpMeta& m = rec.meta;
  bool tage_en = (cfg.enable >> kEnTage) & 1;
  bool bim_en = (cfg.enable >> kEnBim) & 1;
  unsigned trn = 0;
  for (int s = 0; s < 2; ++s) {
    unsigned slot = (rec.pdi >> (8 * s)) & 0xff;
    bool c = m.valid && rec.pdiv && ((slot >> 7) & 1) && ((rec.rvalid >> s) & 1) &&
             ((slot >> 4) & 7) == kTypeCond;
    trn |= unsigned(c) << s;
  }
  unsigned out = rec.rtaken & 3;
  unsigned bpred = (m.bok && (m.bctr & 2) ? 1 : 0) | (m.bok && (m.bctr & 8) ? 2 : 0);
  unsigned ppred = m.prov ? (((m.pctr >> 2) & 1) | (((m.pctr >> 5) & 1) << 1)) : bpred;
  unsigned apred = m.alt ? (((m.actr >> 2) & 1) | (((m.actr >> 5) & 1) << 1)) : bpred;
  bool misp = (trn & (m.taken ^ out)) != 0;
  bool prov_ok = (trn & (ppred ^ out)) == 0;
  bool alt_ok = (trn & (apred ^ out)) == 0;
  unsigned pu = m.prov ? m.t[m.prov - 1].u : 0;
  auto moves3 = [&](unsigned ctr) {
    unsigned mv = 0;
    for (int s = 0; s < 2; ++s) {
      unsigned c = (ctr >> (3 * s)) & 7;
      bool o = (out >> s) & 1;
      if (((trn >> s) & 1) && (o ? c != 7 : c != 0)) mv |= 1u << s;
    }
    return mv;
  };
  unsigned pmove = moves3(m.pctr);
  unsigned amove = moves3(m.actr);
  unsigned uop = prov_ok == alt_ok ? kUKeep : (prov_ok ? kUInc : kUDec);
  bool umove = (uop == kUInc && pu != 3) || (uop == kUDec && pu != 0);
  unsigned bmove = 0;
  for (int s = 0; s < 2; ++s) {
    unsigned c = (m.bctr >> (2 * s)) & 3;
    bool o = (out >> s) & 1;
    if (((trn >> s) & 1) && (o ? c != 3 : c != 0)) bmove |= 1u << s;
  }
  d.alloc = misp && tage_en && m.prov != 4;
  bool pick[kTables] = {};
  bool longer[kTables] = {};
  unsigned picked = 0;
  for (int t = 0; t < kTables; ++t) {
    longer[t] = unsigned(t) >= m.prov;
    bool fr = longer[t] && m.t[t].u == 0;
    pick[t] = fr && picked < kAllocTables;
    picked += pick[t];
    d.found = d.found || fr;
  }
  for (int t = 0; t < kTables; ++t) {
    CbpOp& op = d.op[t];
    op.row = m.t[t].row;
    op.col = m.t[t].col;
    op.tag = m.t[t].tag;
    op.owner = rec.owner;
    op.en = trn;
    op.dir = out;
    if (!(tage_en && trn)) continue;
    if (m.prov == unsigned(t + 1)) {
      op.kind = kOpUpdate;
      op.uop = uop;
      d.need[t] = pmove || umove;
    } else if (m.alt == unsigned(t + 1)) {
      op.kind = kOpUpdate;
      d.need[t] = pu == 0 && amove;
    } else if (d.alloc && pick[t]) {
      op.kind = kOpAlloc;
      d.need[t] = true;
    } else if (d.alloc && !d.found && longer[t]) {
      op.kind = kOpUdec;
      d.need[t] = true;
    }
  }
  bool bim_use = m.prov == 0 || (m.alt == 0 && pu == 0);
  d.bneed = bim_en && trn && bim_use && (!m.bok || bmove);
  d.bop.row = m.brow;
  d.bop.col = m.bcol;
  d.bop.owner = rec.owner;
  d.bop.en = trn;
  d.bop.dir = out;
  return d;
}

CbpRow CbpModel::merge(const CbpRow& row, const CbpOp& op, bool uvalid, bool part_en) {
  CbpRow r = row;
  for (int c = 0; c < kCols; ++c) {
    CbpEntry e = row[c];
    unsigned u = uvalid ? e.u : 0;
    bool match = e.valid && e.tag == op.tag && (!part_en || e.owner == op.owner);
    if (unsigned(c) == op.col) {
      if (op.kind == kOpAlloc) {
        e = CbpEntry{};
        e.tag = op.tag;
        e.ctr0 = ((op.en & 1) && (op.dir & 1)) ? 4 : 3;
        e.ctr1 = ((op.en & 2) && (op.dir & 2)) ? 4 : 3;
        e.valid = true;
        e.owner = op.owner;
        u = 0;
      } else if (op.kind == kOpUpdate) {
        if (match) {
          if (op.en & 1) e.ctr0 = step3(e.ctr0, op.dir & 1);
          if (op.en & 2) e.ctr1 = step3(e.ctr1, op.dir & 2);
          if (op.uop == kUInc && u != 3) ++u;
          if (op.uop == kUDec && u != 0) --u;
        }
      } else if (e.valid && u != 0) {
        --u;
      }
    }
    e.u = u;
    r[c] = e;
  }
  return r;
}

CbpMeta CbpModel::predict(uint64_t pc, const std::array<CbpFold, kTables>& fold,
                          const uint64_t fly_pc[4], const CbpConfig& cfg) const {
  bool tage_en = (cfg.enable >> kEnTage) & 1;
  bool bim_en = (cfg.enable >> kEnBim) & 1;
  unsigned cur0 = cur_bit(fly_pc[3]);
  unsigned cur1 = cur1_bit(fly_pc[3]);
  CbpMeta m;
  m.valid = true;
  std::array<CbpCand, kTables> cand{};
  unsigned hits = 0;
  for (int t = 0; t < kTables; ++t) {
    TableIndex x = table_index(pc, fold[t]);
    x.tag ^= path_tag(fly_pc[0], fly_pc[1], t);
    if (cbp_indexing().cur_whole) x.tag ^= path_hash(fly_pc[3], kCurRotate);
    unsigned c3 = fly_bit(fly_pc[0], t + 1, 0) ^ (x.colx >> 2);
    unsigned c2 = fly_bit(fly_pc[1], t + 1, 1) ^ ((x.colx >> 1) & 1);
    unsigned c0 = cur0 ^ (x.colx & 1);
    unsigned b1 = fly_bit(fly_pc[2], t + 1, 2);
    unsigned col = (c3 << 2) | (c2 << 1) | c0;
    const CbpEntry& e = tab_[t][x.row][col];
    bool ok = tage_en && row_valid_[t][x.row] && e.valid && (!cfg.part_en || e.owner == cfg.owner);
    unsigned h = tag_hits(e.tag, x.tag, t, ok);
    hits |= ((h >> ((cur1 << 1) | b1)) & 1) << t;
    cand[t].ctr0 = e.ctr0;
    cand[t].ctr1 = e.ctr1;
    cand[t].u = (ok && row_uvalid_[t][x.row]) ? e.u : 0;
    m.t[t].row = x.row;
    m.t[t].col = col;
    m.t[t].tag = x.tag ^ (b1 << kTagX[t]) ^ (cur1 << kTagY[t]);
  }
  unsigned brow = bim_row(pc);
  unsigned bcol = (bim_colp(pc) << 4) | (fly_bit(fly_pc[0], 0, 0) << 3) |
                  (fly_bit(fly_pc[1], 0, 1) << 2) | (fly_bit(fly_pc[2], 0, 2) << 1) | cur0;
  bool bok = bim_en && bhalf_valid_[brow * 2 + (bcol >> 5)] &&
             (!cfg.part_en || brow_owner_[brow] == cfg.owner);
  unsigned bctr = bok ? bim_[brow][bcol] : kBimInit;
  CbpPick p = choose(cand, hits, bctr, bok);
  for (int t = 0; t < kTables; ++t) m.t[t].u = (p.u >> (2 * t)) & 3;
  m.brow = brow;
  m.bcol = bcol;
  m.bok = bok;
  m.bctr = bctr;
  m.prov = p.prov;
  m.alt = p.alt;
  m.pctr = p.pctr;
  m.actr = p.actr;
  m.taken = p.taken;
  return m;
}

CbpMeta CbpModel::predict_plain(uint64_t pc, const std::array<CbpFold, kTables>& fold,
                                const CbpConfig& cfg) const {
  const uint64_t fly[4] = {pc, pc, pc, pc};
  return predict(pc, fold, fly, cfg);
}

void CbpModel::train_now(const CbpRecord& rec, const CbpConfig& cfg) {
  CbpDecoded d = decode(rec, cfg);
  for (int t = 0; t < kTables; ++t) {
    if (!d.need[t]) continue;
    const CbpOp& op = d.op[t];
    CbpRow base = row_valid_[t][op.row] ? tab_[t][op.row] : CbpRow{};
    tab_[t][op.row] = merge(base, op, row_uvalid_[t][op.row], cfg.part_en);
    row_valid_[t][op.row] = true;
    row_uvalid_[t][op.row] = true;
  }
  if (d.bneed) {
    const CbpBimOp& op = d.bop;
    unsigned bank = op.col >> 5;
    bool foreign = cfg.part_en && brow_owner_[op.row] != op.owner;
    CbpBimRow& row = bim_[op.row];
    if (!bhalf_valid_[op.row * 2 + bank] || foreign) {
      for (int i = 0; i < kBimCols / 2; ++i) row[bank * 32 + i] = kBimInit;
    }
    for (int s = 0; s < 2; ++s) {
      if (!((op.en >> s) & 1)) continue;
      unsigned c = (row[op.col] >> (2 * s)) & 3;
      c = step2(c, (op.dir >> s) & 1);
      row[op.col] = (row[op.col] & ~(3u << (2 * s))) | (c << (2 * s));
    }
    bhalf_valid_[op.row * 2 + bank] = true;
    if (foreign) bhalf_valid_[op.row * 2 + (bank ^ 1)] = false;
    brow_owner_[op.row] = op.owner;
  }
  if (d.alloc && !d.found) {
    if (age_ == 254) {
      age_ = 0;
      ++agings_;
      for (int t = 0; t < kTables; ++t) row_uvalid_[t].assign(kRows, false);
    } else {
      ++age_;
    }
  } else if (d.alloc && age_ != 0) {
    --age_;
  }
}

bool CbpModel::dispatch(const CbpInputs& in, CbpDecoded* dec) const {
  bool flush_any = (in.flush & ((1u << kFlTage) | (1u << kFlBim))) != 0;
  *dec = decode(rec_, in.cfg);
  if (!rec_valid_ || flush_any) return false;
  for (int t = 0; t < kTables; ++t) {
    if (dec->need[t] && eng_[t].pend_valid) return false;
  }
  if (dec->bneed && beng_.pend_valid) return false;
  return true;
}

CbpMeta CbpModel::meta_out(const CbpLast& s0, unsigned cur0, unsigned cur1) const {
  CbpMeta m;
  const CbpPick& p = s0.pick[cur1 * 2 + cur0];
  m.valid = true;
  for (int t = 0; t < kTables; ++t) {
    m.t[t].row = s0.t[t].row;
    m.t[t].col = (s0.t[t].c3 << 2) | (s0.t[t].c2 << 1) | (s0.t[t].colx0 ^ cur0);
    m.t[t].tag = s0.t[t].tag ^ (cur1 << kTagY[t]);
    m.t[t].u = (p.u >> (2 * t)) & 3;
  }
  m.brow = s0.brow;
  m.bcol = (s0.bcolp << 4) | (s0.bb3 << 3) | (s0.bb2 << 2) | (s0.bb1 << 1) | cur0;
  m.bok = s0.bok;
  m.bctr = p.bctr;
  m.prov = p.prov;
  m.alt = p.alt;
  m.pctr = p.pctr;
  m.actr = p.actr;
  m.taken = p.taken;
  return m;
}

CbpOutputs CbpModel::eval(const CbpInputs& in) const {
  CbpOutputs o;
  unsigned cur0 = cur_bit(in.pc);
  unsigned cur1 = cur1_bit(in.pc);
  // the repair cycle predicts from the output stage of the checkpoint row
  bool from_row = in.restore && !in.live;
  const CbpLast& s0 = from_row ? in.restore_snap.s0 : st_.s0;
  unsigned valid = from_row ? (cold_q_ ? 0 : in.restore_snap.valid) : st_.valid;
  bool v0 = (valid >> 3) & 1;
  o.taken = v0 ? s0.pick[cur1 * 2 + cur0].taken : 0;
  if (v0) o.meta = meta_out(s0, cur0, cur1);
  o.stall = steal_q_ || beng_.miss;
  for (int t = 0; t < kTables; ++t) o.stall = o.stall || eng_[t].miss;
  CbpDecoded dec;
  o.trn_ready = !rec_valid_ || dispatch(in, &dec);
  return o;
}

void CbpModel::step(const CbpInputs& given) {
  // Row m of a block still in the register was never written, and its stages hold B(m)'s own
  // lookup, so the repair cycle advances from B(m) as a normal advance would.
  CbpInputs in = given;
  // a steal waits while a checkpoint row is presented or loaded, but not when the redirected
  // block is still in the register, because no row is read for it
  bool no_steal = in.ahead || (in.restore && !in.live);
  if (in.restore && in.live) {
    in.restore = false;
    in.adv = true;
  }
  const CbpConfig& cfg = in.cfg;
  bool tage_en = (cfg.enable >> kEnTage) & 1;
  bool bim_en = (cfg.enable >> kEnBim) & 1;
  bool flush_tage = (in.flush >> kFlTage) & 1;
  bool flush_bim = (in.flush >> kFlBim) & 1;
  bool cold = in.rdr_valid && in.rdr_cold && in.rdr_kind == kRdrSerial;
  unsigned restore_valid = cold_q_ ? 0 : (in.restore_snap.valid & 0xf);
  unsigned ahead_valid = cold_q_ ? 0 : (in.ahead_snap.valid & 1);
  bool s3_valid = st_.valid & 1;
  bool lost = beng_.miss;
  for (int t = 0; t < kTables; ++t) lost = lost || eng_[t].miss;
  uint64_t pc = in.pc;
  CbpSnap nx = st_;

  // ahead stages
  std::array<CbpCand, kTables> cand[kCands];
  unsigned hits[kCands] = {};
  for (int t = 0; t < kTables; ++t) {
    const CbpTableStages& s = st_.t[t];
    CbpTableStages& n = nx.t[t];
    TableIndex x = table_index(pc, in.fold[t]);
    n.s3_row = x.row;
    n.s3_tag = x.tag;
    n.s3_colx = x.colx;

    // k-3: the B(k-3) hash completes the tag except for the bits that B(k-2) adds
    unsigned half = fly_bit(pc, t + 1, 0) ^ (s.s3_colx >> 2);
    unsigned tag3 = s.s3_tag ^ path3_tag(pc);
    unsigned later = path2_mask(t);
    bool rv = row_valid_[t][s.s3_row];
    bool uv = row_uvalid_[t][s.s3_row];
    for (int i = 0; i < 4; ++i) {
      const CbpEntry& e = tab_[t][s.s3_row][half * 4 + i];
      bool ok = tage_en && rv && e.valid && (!cfg.part_en || e.owner == cfg.owner);
      CbpCand& c = n.s2_cand[i];
      c.hit = tag_hits(e.tag, tag3, t, ok, later);
      c.ctr0 = e.ctr0;
      c.ctr1 = e.ctr1;
      c.u = (ok && uv) ? e.u : 0;
      n.s2_late[i] = (e.tag ^ tag3) & later;
    }
    n.s2_half = half;
    n.s2_colx = s.s3_colx & 3;
    n.s2_tag = tag3;
    n.s2_row = s.s3_row;

    // k-2: the B(k-2) hash bits
    unsigned c2 = fly_bit(pc, t + 1, 1) ^ ((s.s2_colx >> 1) & 1);
    unsigned late = path_hash(pc, kPath2Rotate) & later;
    for (int j = 0; j < 2; ++j) {
      n.s1_cand[j] = s.s2_cand[c2 * 2 + j];
      if (s.s2_late[c2 * 2 + j] != late) n.s1_cand[j].hit = 0;
    }
    n.s1_c2 = c2;
    n.s1_c3 = s.s2_half;
    n.s1_colx0 = s.s2_colx & 1;
    n.s1_tag = s.s2_tag ^ late;
    n.s1_row = s.s2_row;

    unsigned b1 = fly_bit(pc, t + 1, 2);
    for (int c = 0; c < kCands; ++c) {
      cand[c][t] = s.s1_cand[(c & 1) ^ s.s1_colx0];
      hits[c] |= ((cand[c][t].hit >> (((c >> 1) << 1) | b1)) & 1) << t;
    }
    CbpLast::Common& cm = nx.s0.t[t];
    cm.row = s.s1_row;
    cm.colx0 = s.s1_colx0;
    cm.c3 = s.s1_c3;
    cm.c2 = s.s1_c2;
    cm.tag = s.s1_tag ^ (b1 << kTagX[t]);
  }
  {
    const CbpBimStages& s = st_.b;
    CbpBimStages& n = nx.b;
    n.s3_row = bim_row(pc);
    n.s3_colp = bim_colp(pc);

    unsigned b3 = fly_bit(pc, 0, 0);
    bool ok = bim_en && bhalf_valid_[s.s3_row * 2 + (s.s3_colp >> 1)] &&
              (!cfg.part_en || brow_owner_[s.s3_row] == cfg.owner);
    for (int i = 0; i < 8; ++i) n.s2_ent[i] = ok ? bim_[s.s3_row][(s.s3_colp * 2 + b3) * 8 + i] : kBimInit;
    n.s2_ok = ok;
    n.s2_b3 = b3;
    n.s2_colp = s.s3_colp;
    n.s2_row = s.s3_row;

    unsigned b2 = fly_bit(pc, 0, 1);
    for (int j = 0; j < 4; ++j) n.s1_ent[j] = s.s2_ent[b2 * 4 + j];
    n.s1_ok = s.s2_ok;
    n.s1_b2 = b2;
    n.s1_b3 = s.s2_b3;
    n.s1_colp = s.s2_colp;
    n.s1_row = s.s2_row;

    unsigned bb1 = fly_bit(pc, 0, 2);
    nx.s0.brow = s.s1_row;
    nx.s0.bcolp = s.s1_colp;
    nx.s0.bb3 = s.s1_b3;
    nx.s0.bb2 = s.s1_b2;
    nx.s0.bb1 = bb1;
    nx.s0.bok = s.s1_ok;
    for (int c = 0; c < kCands; ++c) {
      nx.s0.pick[c] = choose(cand[c], hits[c], s.s1_ent[bb1 * 2 + (c & 1)], s.s1_ok);
    }
  }

  // training decode and dispatch
  CbpDecoded dec;
  bool disp = dispatch(in, &dec);
  bool flush_any = flush_tage || flush_bim;
  bool ready = !rec_valid_ || disp;
  bool fail = disp && dec.alloc && !dec.found;
  bool age = fail && age_ == 254;
  bool any_wait = false;

  // tagged engines: read, then merge and write, with one operation waiting behind
  for (int t = 0; t < kTables; ++t) {
    Engine& e = eng_[t];
    bool op_valid = disp && dec.need[t];
    const CbpOp& nop = dec.op[t];
    bool pred_read = tage_en && (in.ahead     ? (ahead_valid & 1)
                                 : in.restore ? (restore_valid & 1)
                                              : (in.adv || s3_valid));
    unsigned pred_row = in.ahead     ? in.ahead_snap.t[t].s3_row
                        : in.restore ? in.restore_snap.t[t].s3_row
                                     : (in.adv ? nx.t[t].s3_row : st_.t[t].s3_row);
    bool writing = e.state == kCapture || e.state == kWrite;
    const CbpRow& base = e.state == kCapture ? tab_[t][e.op.row] : e.buf;
    CbpRow merged = merge(base, e.op, row_uvalid_[t][e.op.row], cfg.part_en);
    bool same = writing && same_row(merged, base);
    bool port_need = e.state == kRead || (writing && !same);
    bool conflict = pred_read && ((pred_row >> 8) & 1) == ((e.op.row >> 8) & 1);
    bool grant = !conflict || (steal_q_ && !no_steal);
    bool go = port_need && grant && !flush_tage;
    bool wr = go && writing;
    bool done = writing && (same || grant) && !flush_tage;
    any_wait = any_wait || (port_need && !grant && !flush_tage);

    // the waiting operation starts first, a new one starts at once when nothing waits
    bool from_wait = e.pend_valid;
    const CbpOp sop = from_wait ? e.pend : nop;
    bool start = (e.state == kIdle || done) && (from_wait || op_valid) && !flush_tage;
    bool match = done ? sop.row == e.op.row : (e.buf_valid && e.buf_row == sop.row);
    bool fresh = !match && !row_valid_[t][sop.row];
    if (start && done && match) ++events_.chained;
    if (done && same) ++events_.skipped;
    if (flush_tage && e.pend_valid) ++events_.flushed_wait;
    if (flush_tage && port_need && writing) ++events_.flushed_write;
    unsigned next = e.state;
    switch (e.state) {
      case kIdle:
        break;
      case kRead:
        if (grant) next = kCapture;
        break;
      default:
        next = done ? kIdle : kWrite;
    }
    if (start) next = (match || fresh) ? kWrite : kRead;
    if (flush_tage) next = kIdle;

    CbpRow new_buf = e.buf;
    if (start && fresh) new_buf = CbpRow{};
    else if (done) new_buf = merged;
    else if (e.state == kCapture) new_buf = base;
    unsigned op_row = e.op.row;

    if (flush_tage || age || wr) ++writes_;
    if (wr) tab_[t][op_row] = merged;
    if (flush_tage) {
      e.buf_valid = false;
      e.pend_valid = false;
      row_valid_[t].assign(kRows, false);
    } else {
      if (start && fresh) {
        e.buf_row = sop.row;
        e.buf_valid = true;
      } else if (done || e.state == kCapture) {
        e.buf_row = op_row;
        e.buf_valid = true;
      }
      if (wr) row_valid_[t][op_row] = true;
      if (start && from_wait) e.pend_valid = false;
      if (op_valid && !(start && !from_wait)) {
        e.pend = nop;
        e.pend_valid = true;
      }
      if (start) e.op = sop;
    }
    if (age) row_uvalid_[t].assign(kRows, false);
    else if (wr) row_uvalid_[t][op_row] = true;
    e.buf = new_buf;
    e.state = next;
    e.miss = go && conflict;
  }

  // bimodal engine, the same scheme on half rows
  {
    BimEngine& e = beng_;
    bool op_valid = disp && dec.bneed;
    const CbpBimOp& nop = dec.bop;
    unsigned op_bank = e.op.col >> 5;
    unsigned op_half = e.op.row * 2 + op_bank;
    bool pred_read = bim_en && (in.ahead     ? (ahead_valid & 1)
                                : in.restore ? (restore_valid & 1)
                                             : (in.adv || s3_valid));
    unsigned pred_bank = in.ahead     ? (in.ahead_snap.b.s3_colp >> 1)
                         : in.restore ? (in.restore_snap.b.s3_colp >> 1)
                                      : (in.adv ? (nx.b.s3_colp >> 1) : (st_.b.s3_colp >> 1));
    bool foreign = cfg.part_en && brow_owner_[e.op.row] != e.op.owner;
    bool writing = e.state == kCapture || e.state == kWrite;
    CbpBimHalf base = e.buf;
    if (e.state == kCapture) {
      for (int i = 0; i < kBimCols / 2; ++i) base[i] = bim_[e.op.row][op_bank * 32 + i];
    }
    CbpBimHalf merged = base;
    unsigned col = e.op.col & 31;
    for (int s = 0; s < 2; ++s) {
      if (!((e.op.en >> s) & 1)) continue;
      unsigned c = (base[col] >> (2 * s)) & 3;
      c = step2(c, (e.op.dir >> s) & 1);
      merged[col] = (merged[col] & ~(3u << (2 * s))) | (c << (2 * s));
    }
    bool same = writing && merged == base;
    bool port_need = e.state == kRead || (writing && !same);
    bool conflict = pred_read && pred_bank == op_bank;
    bool grant = !conflict || (steal_q_ && !no_steal);
    bool go = port_need && grant && !flush_bim;
    bool wr = go && writing;
    bool done = writing && (same || grant) && !flush_bim;
    any_wait = any_wait || (port_need && !grant && !flush_bim);

    // an operation on the row just written waits a cycle unless it continues the same half and owner,
    // because the write may take the row for another owner
    bool from_wait = e.pend_valid;
    const CbpBimOp sop = from_wait ? e.pend : nop;
    unsigned s_half = sop.row * 2 + (sop.col >> 5);
    bool follow = s_half == op_half && sop.owner == e.op.owner;
    bool clash = done && sop.row == e.op.row && !follow;
    bool start = (e.state == kIdle || done) && (from_wait || op_valid) && !clash && !flush_bim;
    bool fresh = !(done && follow) &&
                 (!bhalf_valid_[s_half] || (cfg.part_en && brow_owner_[sop.row] != sop.owner));
    bool match = done ? follow : (e.buf_valid && e.buf_half == s_half);
    if (start && done && match) ++events_.chained;
    if (done && same) ++events_.skipped;
    if (clash && (from_wait || op_valid) && !flush_bim) ++events_.row_waits;
    if (flush_bim && e.pend_valid) ++events_.flushed_wait;
    if (flush_bim && port_need && writing) ++events_.flushed_write;
    unsigned next = e.state;
    switch (e.state) {
      case kIdle:
        break;
      case kRead:
        if (grant) next = kCapture;
        break;
      default:
        next = done ? kIdle : kWrite;
    }
    if (start) next = (fresh || match) ? kWrite : kRead;
    if (flush_bim) next = kIdle;

    CbpBimHalf new_buf = e.buf;
    if (start && fresh) new_buf.fill(kBimInit);
    else if (done) new_buf = merged;
    else if (e.state == kCapture) new_buf = base;
    CbpBimOp op = e.op;

    if (flush_bim || wr) ++writes_;
    if (wr) {
      brow_owner_[op.row] = op.owner;
      for (int i = 0; i < kBimCols / 2; ++i) bim_[op.row][op_bank * 32 + i] = merged[i];
    }
    if (flush_bim) {
      e.buf_valid = false;
      e.pend_valid = false;
      bhalf_valid_.assign(2 * kBimRows, false);
    } else {
      if (start && fresh) {
        e.buf_half = s_half;
        e.buf_valid = true;
      } else if (done || e.state == kCapture) {
        e.buf_half = op_half;
        e.buf_valid = true;
      }
      if (wr) {
        bhalf_valid_[op_half] = true;
        if (foreign) bhalf_valid_[op_half ^ 1] = false;
      }
      if (start && from_wait) e.pend_valid = false;
      if (op_valid && !(start && !from_wait)) {
        e.pend = nop;
        e.pend_valid = true;
      }
      if (start) e.op = sop;
    }
    e.buf = new_buf;
    e.state = next;
    e.miss = go && conflict;
  }

  // record register, aging, steal
  if (flush_any) {
    rec_valid_ = false;
  } else if (ready) {
    rec_valid_ = in.trn_valid;
    if (in.trn_valid) rec_ = in.rec;
  }
  if (age) {
    age_ = 0;
    ++agings_;
  } else if (fail) {
    ++age_;
  }
  else if (disp && dec.alloc && age_ != 0) --age_;
  steal_q_ = in.urgent && any_wait;

  // stage registers and valids
  unsigned valid = st_.valid;
  if (cold) valid = 0;
  else if (in.restore) valid = restore_valid;
  else if (in.adv) valid = ((st_.valid << 1) | (in.valid ? 1 : 0)) & (lost ? 0xdu : 0xfu);
  if (in.restore) st_ = in.restore_snap;
  else if (in.adv) st_ = nx;
  st_.valid = valid;
  cold_q_ = cold;
}

}  // namespace gm
