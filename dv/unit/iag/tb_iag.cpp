// gm_iag unit testbench: behavioural tables and queue around the unit, and a
// reference model of final selection and redirect repair written from the
// interface rules. Every output is compared in every cycle.
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>
#include <vector>

#include "Vtb_iag_top.h"
#include "verilated.h"

#ifndef FTQ_N
#define FTQ_N 32
#endif

typedef uint64_t u64;
typedef uint32_t u32;

static const u64 VA_MASK = (1ULL << 56) - 1;
static const int N = FTQ_N;

// encodings of the shared definitions
enum { T_COND = 0, T_JUMP = 1, T_CALL = 2, T_RET = 3, T_IJMP = 4, T_ICALL = 5 };
enum { X_FALL = 0, X_SLOT0 = 1, X_SLOT1 = 2 };
enum { R_FALL = 0, R_TAKEN = 1, R_RET = 2, R_RESTART = 3 };
enum { D_NONE = 0, D_OWN = 1, D_RET = 2, D_FTSUCC = 3, D_TWO = 4, D_REDIRECT = 5 };
enum { OP_NONE = 0, OP_PUSH = 1, OP_POP = 2 };
enum { K_SERIAL = 0, K_MISPRED = 1, K_REFETCH = 2, K_MISFETCH = 3 };
enum { RES_RESOLVED = 0, RES_MISPREDICT = 1, RES_REFETCH = 2 };
enum { MODE_BARE = 0, MODE_SV39 = 1, MODE_SV48 = 2 };
enum { EN_BIM = 0, EN_TAGE = 1, EN_BTB = 2, EN_IJP = 3, EN_RAS = 4, EN_DIP = 5, EN_IC = 6 };
enum { REGION_SAME = 0, REGION_UP = 1, REGION_DOWN = 2 };

// random source
struct Rng {
  u64 s;
  explicit Rng(u64 seed) : s(seed * 0x9E3779B97F4A7C15ULL + 1) {}
  u64 next() {
    u64 z = (s += 0x9E3779B97F4A7C15ULL);
    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ULL;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBULL;
    return z ^ (z >> 31);
  }
  u64 below(u64 n) { return next() % n; }
  bool chance(int num, int den) { return (int)below(den) < num; }
};

static u64 mix(u64 a, u64 b) {
  u64 z = a ^ (b * 0xD6E8FEB86659FD93ULL) ^ 0x5851F42D4C957F2DULL;
  z = (z ^ (z >> 32)) * 0xD6E8FEB86659FD93ULL;
  z = (z ^ (z >> 32)) * 0xD6E8FEB86659FD93ULL;
  return z ^ (z >> 32);
}

// decode information fields
static int slot_valid(u32 d, int s) { return (d >> (8 * s + 7)) & 1; }
static int slot_type(u32 d, int s) { return (d >> (8 * s + 4)) & 7; }
static int slot_off(u32 d, int s) { return (d >> (8 * s)) & 15; }
static int dinfo_end(u32 d) { return (d >> 16) & 15; }
static u32 make_slot(int v, int t, int off) { return (u32)((v << 7) | (t << 4) | off); }
static u32 make_dinfo(u32 s0, u32 s1, int end, int straddle) {
  return s0 | (s1 << 8) | ((u32)end << 16) | ((u32)straddle << 20);
}
static bool is_direct(int t) { return t == T_COND || t == T_JUMP || t == T_CALL; }
static bool is_ind(int t) { return t == T_IJMP || t == T_ICALL; }
static bool is_call(int t) { return t == T_CALL || t == T_ICALL; }

static int idx_inc(int i) { return (i + 1) % N; }
static int age_of(int i, int head) { return (i - head + N) % N; }

// true when canonical rules of the translation mode reject a 64-bit address
static bool non_canonical(u64 a, int mode, int priv) {
  if (priv == 3 || mode == MODE_BARE) return (a >> 56) != 0;
  int top = (mode == MODE_SV39) ? 38 : 47;
  u64 hi = a >> top;
  u64 ones = (1ULL << (64 - top)) - 1;
  return !(hi == 0 || hi == ones);
}

// one block selection as the interface describes it
struct SelIn {
  u64 pc;
  bool dv;
  u32 dinfo;
  int cond[2];
  int dirv[2];
  u64 tgt[2];
  bool rasv;
  u64 ras;
  bool ijv;
  u64 ijt;
  int ovr_v[2];
  int ovr_t[2];
  u64 ovr_tgt;
  // the direct target, computed over 64 bits, lies outside the 56-bit space
  bool tgt_end[2];
};
struct SelOut {
  int exit;
  u64 next;
  int rasop;
  u64 push;
  int hv[2];
  int ht[2];
  u32 deff;
  int exit_off;
  int exit_type;
  // the fall-through carries out of the 56 bits, or the taken direct target lies outside them
  bool past_end;
};

static SelOut select_block(const SelIn &in) {
  SelOut o;
  memset(&o, 0, sizeof(o));
  u64 line_end = (in.pc | 63) + 1;
  u64 limit = (in.pc + 32 < line_end) ? in.pc + 32 : line_end;
  int lim = (int)((limit - in.pc) / 2) - 1;
  int end = lim;
  if (in.dv && dinfo_end(in.dinfo) < lim) end = dinfo_end(in.dinfo);
  int sv[2], take[2];
  u64 st[2];
  for (int s = 0; s < 2; s++) {
    int t = slot_type(in.dinfo, s);
    sv[s] = in.dv && slot_valid(in.dinfo, s) && slot_off(in.dinfo, s) <= lim;
    int can;
    if (is_direct(t))
      can = in.dirv[s] && (t != T_COND || in.cond[s]);
    else if (t == T_RET)
      can = in.rasv;
    else
      can = is_ind(t) && in.ijv;
    take[s] = sv[s] && (in.ovr_v[s] ? in.ovr_t[s] : can);
    if (in.ovr_v[s])
      st[s] = in.ovr_tgt;
    else if (is_direct(t))
      st[s] = in.tgt[s];
    else if (t == T_RET)
      st[s] = in.ras;
    else
      st[s] = in.ijt;
  }
  int es = -1;
  if (take[0])
    es = 0;
  else if (take[1])
    es = 1;
  o.exit = (es == 0) ? X_SLOT0 : (es == 1) ? X_SLOT1 : X_FALL;
  o.next = (es >= 0) ? st[es] : ((in.pc + 2 * (u64)(end + 1)) & VA_MASK);
  if (es < 0)
    o.past_end = ((in.pc + 2 * (u64)(end + 1)) >> 56) != 0;
  else
    o.past_end = is_direct(slot_type(in.dinfo, es)) && !in.ovr_v[es] && in.tgt_end[es];
  o.exit_off = (es >= 0) ? slot_off(in.dinfo, es) : end;
  o.exit_type = (es >= 0) ? slot_type(in.dinfo, es) : slot_type(in.dinfo, 1);
  o.rasop = OP_NONE;
  if (es >= 0) {
    int t = slot_type(in.dinfo, es);
    if (is_call(t)) o.rasop = OP_PUSH;
    else if (t == T_RET) o.rasop = OP_POP;
    o.push = (in.pc + 2 * (u64)(slot_off(in.dinfo, es) + 1)) & VA_MASK;
  }
  o.hv[0] = sv[0] && slot_type(in.dinfo, 0) == T_COND;
  o.ht[0] = take[0];
  o.hv[1] = sv[1] && slot_type(in.dinfo, 1) == T_COND && !take[0];
  o.ht[1] = take[1];
  u32 keep = in.dv ? 0x7f : 0;
  o.deff = make_dinfo((u32)((sv[0] << 7) | (in.dinfo & keep)), (u32)((sv[1] << 7) | ((in.dinfo >> 8) & keep)),
                      end, in.dv ? (int)((in.dinfo >> 20) & 1) : 0);
  return o;
}

// the target over 64 bits, which runs past the top or below zero at either end of the space
static u64 expand_whole(u64 pc, u32 field) {
  u64 hi = pc >> 21;
  int region = (field >> 20) & 3;
  if (region == REGION_UP) hi += 1;
  if (region == REGION_DOWN) hi -= 1;
  return (hi << 21) | ((u64)(field & 0xFFFFF) << 1);
}

static u64 expand_target(u64 pc, u32 field) { return expand_whole(pc, field) & VA_MASK; }

// A direct offset reaches at most 1 MiB, so a 56-bit direct target in the first 2 MiB of a block in the last 2 MiB
// ran past the top, and one in the last 2 MiB of a block in the first 2 MiB ran below zero.
static bool direct_wrapped(u64 base, u64 target) {
  const u64 window = 1ULL << 21;
  bool base_top = base >= VA_MASK + 1 - window, base_bottom = base < window;
  return (base_top && target < window) || (base_bottom && target >= VA_MASK + 1 - window);
}

// the whole address that a wrapped 56-bit address stands for: past the top from the lower half, below zero from
// the upper half
static u64 whole_past_end(u64 a) { return ((a >> 55) & 1) ? (a | ~VA_MASK) : (a | (1ULL << 56)); }

static int way_for_exit(int ways, int exit) {
  return (exit == X_SLOT0) ? ((ways >> 1) & 1) : (exit == X_SLOT1) ? ((ways >> 2) & 1) : (ways & 1);
}

static void pack_hist(const int hv[2], const int ht[2], int &cnt, int &bits) {
  cnt = hv[0] + hv[1];
  if (hv[0])
    bits = ht[0] | ((hv[1] && ht[1]) << 1);
  else
    bits = hv[1] && ht[1];
}

// block record
struct Rec {
  u64 pc;
  u32 dinfo;
  int dsrc;
  int taken;
  u64 tgt[2];
  int tgtv;
  u64 ijp;
  int ijpv;
  u64 ras;
  int ways;
  int btbhit;
  u32 ftdi;
  int ftdiv;
  int exit;
  u64 next;
  int fault;
  int reach;
  u64 meta;
  u64 lpm;
};

// table outputs for one cycle
struct Tables {
  int cbp_taken;
  u32 w_dinfo[2], w_ftdi[2];
  int w_ftdiv[2];
  u32 w_tgt[2][2];
  int w_ways[2];
  int hit;
  int ijpv;
  u64 ijpt;
  int retv;
  u32 retd;
  int twov;
  u32 twod;
  int rasv;
  u64 ras;
  int rdr_rasv;
  int stall[4];
  // loop predictor lookups of way 0's and way 1's decode information
  int lp_hit[2], lp_ovr[2], lp_dir[2];
  u64 lp_meta[2];
  u64 lp_found;
  int lp_found_ovr, lp_found_dir;
};

struct Req {
  bool valid;
  int kind;
  int idx;
  int off;
  int slot;
  int taken;
  u64 target;
  u32 dinfo;
  u64 t0, t1;
  u64 pc;
  bool rest;
  bool fast;
  bool fast_entry;
  u64 fast_pc;
  // the instruction after a not-taken resolve lies past the end of Bare's 56 bits
  bool end;
};

struct Stats {
  long adv = 0, ties = 0, noent = 0, rdr[4] = {0, 0, 0, 0}, live = 0, live_fault = 0, wait = 0, fault = 0, cold = 0, rest = 0;
  long resets = 0, warm_cycles = 0, warm_adv = 0;
  long past_drop = 0, stale = 0, ser_drop = 0, ser_over_req = 0, restore_live = 0, full_redirect = 0;
  long lp_held = 0, lp_steer = 0, lp_load = 0, lp_live_fix = 0, lp_rest_slot1 = 0, lp_moved = 0, lp_moved_reach = 0, lp_look = 0, lp_ser_fix = 0;
  long mf_inner = 0, mf_own_lane[2] = {0, 0};
  long lp_wait_kept = 0, lp_wait_masked = 0;
  long end = 0;
  // not-taken resolves whose next instruction carries out of the 56 bits, past the end of Bare's
  // space or wrapping at the top of a translated one
  long end_resolve = 0, top_wrap = 0;
  long target_above = 0, target_below = 0, target_end_fix = 0;
};

// reference state of gm_iag
struct Model {
  bool boot;
  bool valid, wait, fault, stop, check, ftdiv;
  // the block in the register lies past the end of the address space
  bool end;
  int way;
  u64 pc;
  int idx;
  int reach, dsrc;
  u32 ftdi;
  int epoch;
  u64 bad_pc;
  Req req;
  Req mf;
  bool guard;
  int guard_idx, guard_off;
  // the head has moved over the entry of the held point, or of the redirect applied now
  bool guard_past, req_past;
  u64 rowval[64][5];
  bool row_written[64];
  bool row_pend;
  int row_prev;
  bool restore_live;
  int quiet;
  // cycles an urgent training record has been held back in a row
  int held;
  // the request in req loaded the corrected block at the arbitration edge
  bool early;
  // loop predictor result kept from the first cycle of the block in the register
  bool lp_fresh;
  int lp_ovr_q, lp_dir_q;
  u64 lp_meta_q;
};

struct Expect {
  bool valid, entry, adv, tbl_adv, wr, rdr, ser_accept, restore;
  bool sq, fast, urgent;
  int sq_kind, sq_idx;
  u64 fast_pc;
  u64 pc;
  int idx, epoch, alloc;
  int hist_cnt, hist_bits, ras_op;
  u64 ras_push;
  int wr_idx;
  Rec rec;
  bool rec_full;
  bool meta_live;
  int rdr_kind, rdr_idx, rdr_slot, rdr_off, rdr_cold, rdr_hcnt, rdr_hbits, rdr_rasop;
  u64 rdr_push;
  int fetch_idx, fetch_off;
  u64 bad_pc;
  u64 rs[4];
  bool lp_adv, lp_load, lp_fix;
  int lp_reach, lp_taken, lp_fix_reach, lp_fix_taken;
  int lp_dv, lp_sel;
  u32 lp_dinfo[2];
  u64 lp_counts, lp_fix_meta;
  int lp_look, lp_look_off, lp_look_reach, lp_look_taken;
  u64 lp_lpm, lp_fix_pc;
  int lp_m_dir;
  bool fix;
  int fix_idx, fix_exit;
  u64 fix_next;
};

static bool older(int ai, int ao, int bi, int bo, int head) {
  int a = age_of(ai, head) * 16 + ao;
  int b = age_of(bi, head) * 16 + bo;
  return a < b;
}

class Bench {
 public:
  Vtb_iag_top *top;
  Rng rng;
  Model m;
  Stats st;
  long errors = 0;
  long cycle = 0;
  std::string name;
  bool trace = getenv("TB_TRACE") != nullptr;
  long trace_from = getenv("TB_FROM") ? atol(getenv("TB_FROM")) : 0;
  long trace_to = getenv("TB_TO") ? atol(getenv("TB_TO")) : 1L << 40;

  // queue stand-in
  int head = 0;
  bool written[64];
  Rec ftq[64];
  int pdi_valid[64];
  u32 pdi[64];
  u64 pd_t[64][2];
  int res_valid[64], res_taken[64];

  // table stand-ins
  // seeds of the four table snapshots, and the loop predictor's counts at index 4
  u64 seed[5];
  u64 ras_seed;
  int stall_next[4];
  Tables tab;

  // configuration
  int enable = 0x7f, policy = 0, owner = 0x30, mode = MODE_BARE;
  int next_enable = 0x7f, next_owner = 0x30, next_mode = MODE_BARE;
  // owner and mode on the ports in this cycle, before a serializing commit changes them at the edge
  int port_owner = 0x30, port_mode = MODE_BARE;
  // final selection registers the enables, so they act one cycle after the port
  int enable_late = 0;

  // stimulus knobs
  int rdr_rate;
  bool warm = false;
  // half of the redirect targets lie in the last line of the space
  bool end_targets = false;
  bool commit_hold = false;
  int phase_left = 0;
  bool ser_pending = false;
  Req ser;
  int ser_cold = 0, ser_warm = 1;
  Req ser_q;
  int ser_q_cold = 0;
  bool dec_fire = false;
  bool urgent_in = false;
  u64 reset_pc;
  // restarts return to the page of the reset half of the time, so code at an end of the space
  // runs there again
  bool home = false;

  Bench(u64 s, const char *n, int rate) : rng(s), rdr_rate(rate), name(n) {
    Verilated::threadContextp()->time(0);
    top = new Vtb_iag_top;
    memset(written, 0, sizeof(written));
    memset(pdi_valid, 0, sizeof(pdi_valid));
    memset(res_valid, 0, sizeof(res_valid));
    memset(res_taken, 0, sizeof(res_taken));
    memset(ftq, 0, sizeof(ftq));
    for (int t = 0; t < 4; t++) seed[t] = 0, stall_next[t] = 0;
    seed[4] = 0;
    ras_seed = rng.next();
    reset_pc = (rng.next() & 0xFFFFFFFEULL) | 0x80000000ULL;
  }
  ~Bench() { delete top; }

  void fail(const char *what, u64 got, u64 exp) {
    if (errors < 20)
      printf("  [%s] cycle %ld: %s got 0x%llx expected 0x%llx\n", name.c_str(), cycle, what, (unsigned long long)got,
             (unsigned long long)exp);
    errors++;
  }
  void check(const char *what, u64 got, u64 exp) {
    if (got != exp) fail(what, got, exp);
  }

  int count_in_use(int alloc) {
    int c = (alloc - head + N) % N;
    return c == 0 ? N : c;
  }

  // ---- table stand-ins ----
  u32 rand_dinfo(u64 h, bool legal_pc, u64 pc) {
    Rng r(h);
    int lim = 15;
    if (legal_pc) {
      u64 line_end = (pc | 63) + 1;
      u64 limit = (pc + 32 < line_end) ? pc + 32 : line_end;
      lim = (int)((limit - pc) / 2) - 1;
    }
    int o0 = (int)r.below(lim + 1);
    int o1 = o0 + (int)r.below(lim + 1 - o0);
    if (r.chance(1, 8)) o1 = (int)r.below(16);
    int v0 = r.chance(1, 2), v1 = r.chance(2, 3);
    int t0 = r.chance(3, 4) ? T_COND : (int)r.below(6);
    int t1 = (int)r.below(6);
    int end = v1 ? o1 : (int)r.below(16);
    return make_dinfo(make_slot(v0, t0, o0), make_slot(v1, t1, o1), end, r.chance(1, 16));
  }

  void make_tables(u64 pc) {
    Tables &t = tab;
    u64 sc = seed[0], sb = seed[1], si = seed[2], sd = seed[3];
    t.cbp_taken = sc ? (int)(mix(sc, 1) & 3) : 0;
    for (int w = 0; w < 2; w++) {
      u64 h = mix(sb, 10 + w);
      t.w_dinfo[w] = rand_dinfo(h, (h & 0x700) != 0, pc);
      t.w_ftdi[w] = rand_dinfo(mix(h, 3), true, pc);
      t.w_ftdiv[w] = (int)((h >> 20) & 1);
      for (int k = 0; k < 2; k++) {
        u64 g = mix(h, 5 + k);
        int region = (int)((g >> 40) % 4);
        t.w_tgt[w][k] = (u32)((g & 0xFFFFF) | ((u64)region << 20));
      }
      t.w_ways[w] = (int)((h >> 30) & 7);
    }
    u64 hh = mix(sb, 77);
    t.hit = sb ? (int)(hh & 3) : 0;
    if (sb && (hh & 0x30) == 0) t.hit = 3;
    t.ijpv = si ? (int)(mix(si, 2) & 1) : 0;
    t.ijpt = (mix(si, 3) & VA_MASK & ~1ULL) & 0xFFFFFFFFFFULL;
    t.retv = sd ? (int)(mix(sd, 4) & 1) : 0;
    t.retd = rand_dinfo(mix(sd, 5), true, pc);
    t.twov = sd ? (int)((mix(sd, 6) & 3) != 0) : 0;
    t.twod = rand_dinfo(mix(sd, 7), (mix(sd, 8) & 7) != 0, pc);
    t.rasv = (int)((ras_seed & 7) != 0);
    t.ras = (mix(ras_seed, 9) & 0xFFFFFFFFFEULL);
    t.rdr_rasv = (int)((mix(ras_seed, 10) & 3) != 0);
    for (int k = 0; k < 4; k++) t.stall[k] = warm ? 0 : stall_next[k];
    if (warm) t.hit = 3;
  }

  void drive_tables() {
    const Tables &t = tab;
    top->cbp_taken = t.cbp_taken;
    top->cbp_seed = seed[0];
    top->btb_seed = seed[1];
    top->ijp_seed = seed[2];
    top->dip_seed = seed[3];
    top->w0_dinfo = t.w_dinfo[0];
    top->w1_dinfo = t.w_dinfo[1];
    top->w0_ftdi = t.w_ftdi[0];
    top->w1_ftdi = t.w_ftdi[1];
    top->w0_ftdiv = t.w_ftdiv[0];
    top->w1_ftdiv = t.w_ftdiv[1];
    top->w0_tgt0 = t.w_tgt[0][0];
    top->w0_tgt1 = t.w_tgt[0][1];
    top->w1_tgt0 = t.w_tgt[1][0];
    top->w1_tgt1 = t.w_tgt[1][1];
    top->w0_ways = t.w_ways[0];
    top->w1_ways = t.w_ways[1];
    top->btb_hit = t.hit;
    top->ijp_valid = t.ijpv;
    top->ijp_target = t.ijpt;
    top->ret_valid = t.retv;
    top->ret_dinfo = t.retd;
    top->two_valid = t.twov;
    top->two_dinfo = t.twod;
    top->ras_valid = t.rasv;
    top->ras_top = t.ras;
    top->ras_rdr_valid = t.rdr_rasv;
    top->cbp_stall = t.stall[0];
    top->btb_stall = t.stall[1];
    top->ijp_stall = t.stall[2];
    top->dip_stall = t.stall[3];
    top->lp_hit = t.lp_hit[0] | (t.lp_hit[1] << 2);
    top->lp_ovr = t.lp_ovr[0] | (t.lp_ovr[1] << 2);
    top->lp_dir = t.lp_dir[0] | (t.lp_dir[1] << 2);
    top->lp_meta0 = t.lp_meta[0];
    top->lp_meta1 = t.lp_meta[1];
    top->lp_seed = seed[4];
    top->lp_found_meta = t.lp_found;
    top->lp_found_ovr = t.lp_found_ovr;
    top->lp_found_dir = t.lp_found_dir;
  }

  // loop predictor stand-in: hits only on conditional slots of the decode information each
  // lookup sees, mostly at their own offsets
  void make_lp() {
    Tables &t = tab;
    int ms_w = top->lp_ms_w, off_lsb = top->lp_ms_off_lsb;
    for (int l = 0; l < 2; l++) {
      bool dv;
      u32 d;
      lookup_dinfo(l, dv, d);
      t.lp_hit[l] = t.lp_ovr[l] = t.lp_dir[l] = 0;
      t.lp_meta[l] = 0;
      for (int s = 0; s < 2; s++) {
        bool cond = dv && slot_valid(d, s) && slot_type(d, s) == T_COND;
        int hit = cond && rng.chance(1, 2);
        int ovr = hit && rng.chance(2, 3);
        int dir = (int)rng.below(2);
        t.lp_hit[l] |= hit << s;
        t.lp_ovr[l] |= ovr << s;
        t.lp_dir[l] |= dir << s;
        u64 field = rng.next() & ((1ULL << ms_w) - 1);
        field &= ~3ULL;
        field |= (u64)hit | ((u64)ovr << 1);
        int off = rng.chance(7, 8) ? slot_off(d, s) : (int)rng.below(16);
        field &= ~(15ULL << off_lsb);
        field |= (u64)off << off_lsb;
        // slot 1 misses when it would hit slot 0's entry, as the loop predictor does
        if (s == 1 && hit && (t.lp_hit[l] & 1) && off == lp_meta_off(t.lp_meta[l], 0)) {
          t.lp_hit[l] &= 1;
          t.lp_ovr[l] &= 1;
          field &= ~3ULL;
        }
        t.lp_meta[l] |= field << (s * ms_w);
      }
    }
    // misfetch lookup stand-in: any metadata, hit or not
    t.lp_found = 0;
    for (int s = 0; s < 2; s++) {
      u64 field = rng.next() & ((1ULL << ms_w) - 1);
      if (rng.chance(1, 2)) field &= ~1ULL;
      t.lp_found |= field << (s * ms_w);
    }
    t.lp_found_ovr = (int)rng.below(4);
    t.lp_found_dir = (int)rng.below(4);
  }

  int lp_meta_off(u64 meta, int s) {
    return (int)((meta >> (s * (int)top->lp_ms_w + (int)top->lp_ms_off_lsb)) & 15);
  }

  // values the queue keeps per entry for an early restart, read at the port's index
  void drive_pre(int i) {
    const Rec &r = ftq[i];
    u32 d = pdi_valid[i] ? pdi[i] : r.dinfo;
    top->pre_slot0 = d & 0xff;
    top->pre_slot1 = (d >> 8) & 0xff;
    top->pre_ways = r.ways;
    top->pre_ftdiv = r.ftdiv;
    top->pre_ftdi = r.ftdi;
  }

  void drive_rd(int i) {
    const Rec &r = ftq[i];
    top->rd_pc = r.pc;
    top->rd_dinfo = r.dinfo;
    top->rd_dsrc = r.dsrc;
    top->rd_taken = r.taken;
    top->rd_tgt0 = r.tgt[0];
    top->rd_tgt1 = r.tgt[1];
    top->rd_tgtv = r.tgtv;
    top->rd_ijp = r.ijp;
    top->rd_ijpv = r.ijpv;
    top->rd_ras = r.ras;
    top->rd_ways = r.ways;
    top->rd_btbhit = r.btbhit;
    top->rd_ftdi = r.ftdi;
    top->rd_ftdiv = r.ftdiv;
    top->rd_exit = r.exit;
    top->rd_next = r.next;
    top->rd_reach = r.reach;
    top->rd_fault = r.fault;
    top->rd_meta = r.meta;
    top->rd_lpm = r.lpm;
    top->pdi_valid = pdi_valid[i];
    top->pdi = pdi[i];
    top->pd_target0 = pd_t[i][0];
    top->pd_target1 = pd_t[i][1];
    top->rd_res_valid = res_valid[i];
    top->rd_res_taken = res_taken[i];
  }

  // ---- reference model ----
  bool has_entry() const { return m.valid && !m.wait; }

  void reset_model() {
    memset(&m, 0, sizeof(m));
    m.boot = true;
    m.valid = false;
    m.pc = 0;
    m.idx = 0;
    m.reach = R_RESTART;
    m.dsrc = D_NONE;
    m.lp_fresh = true;
    for (int i = 0; i < 64; i++) {
      m.row_written[i] = false;
      for (int t = 0; t < 5; t++) m.rowval[i][t] = 0;
    }
  }

  // block record and selection of the block in the register
  Rec cur_rec;
  SelOut cur_sel;
  bool cur_entry_valid = false;
  bool cur_dv = false;
  int cur_pick = 0;
  int cur_lp_sel = 0;
  int cur_cbp_cond = 0;
  int cur_lp_ovr = 0, cur_lp_dir = 0;
  u64 cur_lp_meta = 0;

  bool own() const { return m.dsrc == D_OWN; }

  // decode information of the block in the register from any source but its own entry
  void source_dinfo(bool &dv, u32 &d) {
    const Tables &t = tab;
    dv = false;
    d = 0;
    switch (m.dsrc) {
      case D_RET: dv = t.retv && ((enable_late >> EN_DIP) & 1); d = t.retd; break;
      case D_FTSUCC: dv = m.ftdiv; d = m.ftdi; break;
      case D_TWO: dv = t.twov && ((enable_late >> EN_DIP) & 1); d = t.twod; break;
      default: dv = false;
    }
  }

  // decode information that the loop lookup of way l sees
  void lookup_dinfo(int l, bool &dv, u32 &d) {
    if (own()) {
      dv = (enable_late >> EN_BTB) & 1;
      d = tab.w_dinfo[l];
    } else {
      source_dinfo(dv, d);
    }
  }

  // candidate c (way 0, way 1, or 2 for no entry), selected as if its way were the one that hits
  void select_candidate(int c, int cond_en, SelIn &in, SelOut &out, int &lp_ovr, int &lp_dir, u64 &lp_meta) {
    const Tables &t = tab;
    bool btb_en = (enable_late >> EN_BTB) & 1;
    bool entry = c != 2 && btb_en;
    int w = c == 1 ? 1 : 0;
    memset(&in, 0, sizeof(in));
    in.pc = m.pc;
    if (own()) {
      in.dv = entry;
      in.dinfo = t.w_dinfo[w];
    } else {
      bool dv;
      u32 d;
      source_dinfo(dv, d);
      in.dv = dv;
      in.dinfo = d;
    }
    // a loop override replaces the conditional predictor's direction of its slot; a block that
    // waits in the register keeps the result of its first lookup
    bool none = c == 2 && own() && m.lp_fresh;
    lp_ovr = none ? 0 : m.lp_fresh ? t.lp_ovr[w] : m.lp_ovr_q;
    lp_dir = none ? 0 : m.lp_fresh ? t.lp_dir[w] : m.lp_dir_q;
    lp_meta = none ? 0 : m.lp_fresh ? t.lp_meta[w] : m.lp_meta_q;
    // the corrected block selected in the repair cycle takes no override
    if (lp_hold) {
      int ms_w = top->lp_ms_w;
      lp_ovr = 0;
      for (int s = 0; s < 2; s++) lp_meta &= ~(2ULL << (s * ms_w));
    }
    for (int s = 0; s < 2; s++) {
      in.cond[s] = cond_en && ((t.cbp_taken >> s) & 1);
      if ((lp_ovr >> s) & 1) in.cond[s] = (lp_dir >> s) & 1;
    }
    in.dirv[0] = in.dirv[1] = entry;
    for (int k = 0; k < 2; k++) {
      in.tgt[k] = expand_target(m.pc, t.w_tgt[w][k]);
      in.tgt_end[k] = (expand_whole(m.pc, t.w_tgt[w][k]) >> 56) != 0;
    }
    in.rasv = t.rasv && ((enable_late >> EN_RAS) & 1);
    in.ras = t.ras;
    in.ijv = t.ijpv && ((enable_late >> EN_IJP) & 1);
    in.ijt = t.ijpt;
    out = select_block(in);
  }

  void select_current(int cond_en) {
    const Tables &t = tab;
    bool btb_en = (enable_late >> EN_BTB) & 1;
    // the partial-tag compares pick a candidate, and the predicted way breaks a tie
    int hits = btb_en ? t.hit : 0;
    cur_pick = hits == 3 ? m.way : hits == 2 ? 1 : hits == 1 ? 0 : 2;
    cur_lp_sel = cur_pick == 1 ? 2 : (cur_pick == 0 || !own()) ? 1 : 0;
    int c = cur_pick;
    int w = c == 1 ? 1 : 0;
    SelIn in;
    select_candidate(c, cond_en, in, cur_sel, cur_lp_ovr, cur_lp_dir, cur_lp_meta);
    cur_entry_valid = c != 2;
    cur_dv = in.dv;
    cur_cbp_cond = (cond_en ? t.cbp_taken : 0) & 3;
    Rec &r = cur_rec;
    memset(&r, 0, sizeof(r));
    r.pc = m.pc;
    r.dinfo = cur_sel.deff;
    // a conditional slot taken without the block's entry is left out, to force a misfetch
    for (int s = 0; s < 2; s++)
      if (btb_en && c == 2 && cur_sel.hv[s] && in.cond[s]) r.dinfo &= ~(1u << (7 + 8 * s));
    r.dsrc = in.dv ? m.dsrc : D_NONE;
    r.taken = in.cond[0] | (in.cond[1] << 1);
    r.tgt[0] = in.tgt[0];
    r.tgt[1] = in.tgt[1];
    r.tgtv = cur_entry_valid ? 3 : 0;
    r.ijp = t.ijpt;
    r.ijpv = in.ijv;
    r.ras = t.ras;
    r.ways = cur_entry_valid ? t.w_ways[w] : 0;
    r.btbhit = hits;
    r.ftdi = t.w_ftdi[w];
    r.ftdiv = cur_entry_valid && t.w_ftdiv[w];
    r.exit = cur_sel.exit;
    r.next = cur_sel.next;
    r.fault = 0;
    r.reach = m.reach;
    r.lpm = cur_lp_meta;
  }

  // one cycle of the model; port requests and serializing commit are this cycle's inputs
  Expect ex;
  Req port_win;
  bool port_win_valid;
  int x_idx_applied = -1;
  bool rdr_restart = false, rdr_any = false, ser_wins = false, adv = false;
  bool x_free = true, x_check = false, x_end = false, live_sel = false, live_fault = false, fault_write = false,
       bad_now = false;
  Rec fix_rec;
  u64 x_pc, x_bad;
  int x_reach, x_dsrc, x_way;
  bool cold_now = false;
  bool catch_up = false;
  bool ckpt_read = false;
  // corrected block loaded at the arbitration edge, from the port and the entry's own values
  bool x_early = false, lp_hold = false, trn_masked = false, trn_force = false;
  struct Early {
    u64 pc;
    int reach, dsrc, way, idx;
    bool wait, ftdiv;
    u32 ftdi;
    int hcnt, hbits;
  } xe;
  int m_idx = 0;
  Req pending_mf;

  void model_cycle(const Req lanes[2], const Req &mf, bool room, int head_now) {
    Expect &e = ex;
    memset(&e, 0, sizeof(e));
    int priv = (owner >> 4) & 3;
    bad_now = m.check && (m.end || non_canonical(m.bad_pc, mode, priv));
    lp_hold = m.req.valid && !m.boot && m.early;
    bool valid_p0 = has_entry() && !m.fault && !m.stop && !bad_now;
    int cond_en = ((enable_late >> EN_BIM) & 1) || ((enable_late >> EN_TAGE) & 1);
    select_current(cond_en);
    bool ready = has_entry() && !m.fault && !m.stop && !m.check;
    bool stall = tab.stall[0] || tab.stall[1] || tab.stall[2] || tab.stall[3];

    // the request registered in the previous cycle is applied
    rdr_any = m.req.valid && !m.boot;
    int kind = m.req.kind;
    ser_wins = rdr_any && kind == K_SERIAL;
    rdr_restart = rdr_any && kind != K_REFETCH;
    m_idx = m.req.idx;
    bool port_req = lanes[0].valid || lanes[1].valid || m.mf.valid || ser_pending;
    bool early_now = rdr_any && m.early;
    adv = ready && room && !stall && !(m.req.valid && !m.early) && !port_req;
    fault_write = has_entry() && m.fault && !m.stop && !rdr_restart;
    cold_now = ser_wins && ser_q_cold;

    e.valid = valid_p0;
    e.entry = has_entry();
    for (int l = 0; l < 2; l++) {
      bool dv;
      u32 d;
      lookup_dinfo(l, dv, d);
      e.lp_dv |= (int)dv << l;
      e.lp_dinfo[l] = d;
    }
    e.lp_sel = cur_lp_sel;
    // a block that waited updates only an entry that its first lookup hit and the live lookup
    // still hits in the same way
    int lp_still = 0;
    for (int sl = 0; sl < 2; sl++) {
      int ms_w = top->lp_ms_w, way_lsb = top->lp_ms_way_lsb, way_w = (int)top->lp_ms_off_lsb - way_lsb;
      int lw = cur_pick == 1 ? 1 : 0;
      u64 held = m.lp_meta_q >> (sl * ms_w), live = tab.lp_meta[lw] >> (sl * ms_w);
      u64 way_mask = (1ULL << way_w) - 1;
      bool same = (held & 1) && ((tab.lp_hit[lw] >> sl) & 1) &&
                  ((held >> way_lsb) & way_mask) == ((live >> way_lsb) & way_mask);
      lp_still |= (int)(m.lp_fresh || same) << sl;
      if (adv && cur_sel.hv[sl] && !m.lp_fresh) (same ? st.lp_wait_kept : st.lp_wait_masked)++;
    }
    e.lp_reach = (cur_sel.hv[0] | (cur_sel.hv[1] << 1)) & lp_still;
    e.lp_taken = cur_sel.ht[0] | (cur_sel.ht[1] << 1);
    e.pc = m.pc;
    e.idx = m.idx;
    e.epoch = m.epoch;
    e.adv = adv;
    e.lp_adv = adv;
    e.bad_pc = m.bad_pc;
    // the tables load row m in the repair cycle, or advance past B(m) when it never left the
    // final-selection register
    catch_up = rdr_restart && !cold_now && m_idx == m.idx && m.valid && !m.wait && !m.stop &&
               valid_p0 && !stall;
    e.tbl_adv = adv || catch_up;
    e.restore = rdr_restart && !cold_now && !catch_up;
    if (e.restore) {
      for (int t = 0; t < 4; t++) e.rs[t] = m.restore_live ? seeds_now[t] : m.rowval[m_idx][t];
    }
    if (adv) {
      for (int sl = 0; sl < 2; sl++)
        if (cur_sel.hv[sl] && ((cur_lp_ovr >> sl) & 1) && ((cur_lp_dir ^ cur_cbp_cond) >> sl & 1)) st.lp_steer++;
      pack_hist(cur_sel.hv, cur_sel.ht, e.hist_cnt, e.hist_bits);
      e.ras_op = cur_sel.rasop;
      e.ras_push = cur_sel.push;
    }

    // redirect repair
    e.rdr = rdr_any;
    e.ser_accept = ser_wins;
    // the repair cycle offers the corrected block to F0 when its entry is free
    if (rdr_any) {
      x_free = idx_inc(m.req.idx) != head_now;
      e.fast = m.req.fast && !cold_now && (m.req.fast_entry || x_free);
      e.fast_pc = m.req.fast_entry ? ftq[m.req.idx].pc : m.req.fast_pc;
    }
    live_sel = false;
    live_fault = false;
    if (rdr_any) {
      int mi = m_idx;
      e.rdr_kind = kind;
      e.rdr_idx = mi;
      // a fault block in the register, stopped or not, has no row and restores its live state
      live_sel = mi == m.idx && has_entry();
      live_fault = live_sel && (m.fault || m.stop || bad_now);
      // a block still in the register wrote its record in the arbitration cycle
      Rec r = ftq[mi];
      bool is_mp = kind == K_MISPRED, is_mf = kind == K_MISFETCH;
      bool use_pdi = (is_mp || kind == K_SERIAL) && pdi_valid[mi];
      SelIn in;
      memset(&in, 0, sizeof(in));
      in.pc = r.pc;
      in.dv = true;
      in.dinfo = is_mf ? m.req.dinfo : use_pdi ? pdi[mi] : r.dinfo;
      in.tgt[0] = is_mf ? m.req.t0 : use_pdi ? pd_t[mi][0] : r.tgt[0];
      in.tgt[1] = is_mf ? m.req.t1 : use_pdi ? pd_t[mi][1] : r.tgt[1];
      for (int k = 0; k < 2; k++) in.tgt_end[k] = direct_wrapped(r.pc, in.tgt[k]);
      in.dirv[0] = (is_mf || use_pdi) ? 1 : (r.tgtv & 1);
      in.dirv[1] = (is_mf || use_pdi) ? 1 : ((r.tgtv >> 1) & 1);
      // a misfetch takes the override of an entry that its loop lookup found
      int m_dir = r.taken;
      if (is_mf) m_dir = (tab.lp_found_ovr & tab.lp_found_dir) | (~tab.lp_found_ovr & r.taken & 3);
      for (int s = 0; s < 2; s++) {
        in.cond[s] = (m_dir >> s) & 1;
        if ((res_valid[mi] >> s) & 1) in.cond[s] = (res_taken[mi] >> s) & 1;
      }
      if (is_mf) e.lp_m_dir = m_dir;
      // the stack reports whether its state before B(m) holds a target, and RAS_EN clear
      // leaves a return without one
      in.rasv = ((enable_late >> EN_RAS) & 1) && tab.rdr_rasv;
      in.ras = r.ras;
      in.ijv = r.ijpv;
      in.ijt = r.ijp;
      if (is_mp) {
        in.ovr_v[m.req.slot] = 1;
        in.ovr_t[m.req.slot] = m.req.taken;
        if (m.req.slot == 1) in.ovr_v[0] = 1, in.ovr_t[0] = 0;
        in.ovr_tgt = m.req.target & VA_MASK;
      }
      SelOut so = select_block(in);
      int hv[2] = {so.hv[0], so.hv[1]}, ht[2] = {so.ht[0], so.ht[1]};

      // loop predictor correction: each looked-up branch takes the reach and direction of the
      // corrected slot that holds a conditional at its lookup offset, which a misfetch can move,
      // and a serializing commit runs in the recorded directions up to its instruction
      if (kind != K_REFETCH) {
        e.lp_fix = true;
        e.lp_load = !live_sel;
        e.lp_counts = m.restore_live ? seeds_now[4] : m.rowval[mi][4];
        e.lp_fix_meta = r.lpm;
        e.lp_fix_reach = e.lp_fix_taken = 0;
        int slot_reach[2], slot_taken[2];
        for (int c = 0; c < 2; c++) {
          if (kind == K_SERIAL) {
            slot_reach[c] = slot_valid(in.dinfo, c) && slot_type(in.dinfo, c) == T_COND &&
                            slot_off(in.dinfo, c) < ser_q.off;
            slot_taken[c] = in.cond[c];
          } else {
            slot_reach[c] = so.hv[c];
            slot_taken[c] = so.ht[c];
          }
        }
        int held_at[2] = {-1, -1};
        for (int sl = 0; sl < 2; sl++) {
          bool hit = (r.lpm >> (sl * (int)top->lp_ms_w)) & 1;
          for (int c = 0; c < 2 && hit && held_at[sl] < 0; c++) {
            int cc = c == 0 ? sl : 1 - sl;
            if (slot_valid(so.deff, cc) && slot_type(so.deff, cc) == T_COND &&
                slot_off(so.deff, cc) == lp_meta_off(r.lpm, sl))
              held_at[sl] = cc;
          }
        }
        // two lookups at one offset follow one branch: the one in its own slot keeps it
        for (int sl = 0; sl < 2; sl++)
          if (held_at[sl] == 1 - sl && held_at[1 - sl] == 1 - sl) held_at[sl] = -1;
        for (int sl = 0; sl < 2; sl++) {
          int held = held_at[sl];
          int reach = held >= 0 && slot_reach[held];
          int taken = held >= 0 && slot_taken[held];
          if (held >= 0 && held != sl) {
            st.lp_moved++;
            if (reach) st.lp_moved_reach++;
          }
          e.lp_fix_reach |= reach << sl;
          e.lp_fix_taken |= (reach && taken) << sl;
        }
        // a misfetch looks up the corrected conditional slots that no hit slot followed, and
        // the record takes the corrected block's loop metadata
        int ms_w = top->lp_ms_w;
        u64 slot_mask = (1ULL << ms_w) - 1;
        e.lp_look = 0;
        e.lp_look_off = 0;
        e.lp_look_reach = slot_reach[0] | (slot_reach[1] << 1);
        e.lp_look_taken = (slot_reach[0] && slot_taken[0]) | ((slot_reach[1] && slot_taken[1]) << 1);
        e.lp_fix_pc = r.pc & VA_MASK;
        e.lp_lpm = r.lpm;
        if (is_mf) {
          u64 lpm = 0;
          for (int c = 0; c < 2; c++) {
            int from = held_at[c] == c ? c : held_at[1 - c] == c ? 1 - c : -1;
            bool cond = slot_valid(so.deff, c) && slot_type(so.deff, c) == T_COND;
            if (cond && from < 0) e.lp_look |= 1 << c;
            e.lp_look_off |= slot_off(so.deff, c) << (4 * c);
            u64 field;
            u64 found = (tab.lp_found >> (c * ms_w)) & slot_mask;
            if (from >= 0) {
              field = (r.lpm >> (from * ms_w)) & slot_mask;
              if (from != c) field &= ~2ULL;
            } else if (found & 1) {
              field = found;
            } else if (held_at[c] < 0) {
              field = (r.lpm >> (c * ms_w)) & slot_mask;
            } else {
              field = 0;
            }
            lpm |= field << (c * ms_w);
          }
          e.lp_lpm = lpm;
          if (e.lp_look) st.lp_look++;
        }
        if (live_sel) st.lp_live_fix++;
        if (kind == K_SERIAL && e.lp_fix_reach) st.lp_ser_fix++;
        if (is_mp && m.req.rest && ((e.lp_fix_reach >> 1) & 1)) st.lp_rest_slot1++;
      }
      e.rdr_slot = 0;
      e.rdr_off = 0;
      e.rdr_rasop = so.rasop;
      e.rdr_push = so.push;
      int exit = so.exit;
      u64 next = so.next;
      e.fetch_idx = idx_inc(mi);
      e.fetch_off = 0;
      if (kind == K_SERIAL) {
        exit = X_FALL;
        next = ser_q.target & VA_MASK;
        e.rdr_off = ser_q.off;
        e.rdr_rasop = OP_NONE;
        for (int s = 0; s < 2; s++) {
          hv[s] = slot_valid(in.dinfo, s) && slot_type(in.dinfo, s) == T_COND && slot_off(in.dinfo, s) < ser_q.off;
          ht[s] = 0;
        }
      } else if (is_mp) {
        // the rest of the block is decided at the port from the block start and the offset
        e.rdr_slot = m.req.slot;
        e.rdr_off = m.req.off;
        if (m.req.slot == 1) hv[0] = 0, ht[0] = 0;
        if (m.req.rest) {
          e.fetch_idx = mi;
          e.fetch_off = (m.req.off + 1) & 15;
          st.rest++;
        }
      } else if (is_mf) {
        int pred_off = (r.exit == X_SLOT0) ? slot_off(r.dinfo, 0) : (r.exit == X_SLOT1) ? slot_off(r.dinfo, 1)
                                                                                        : dinfo_end(r.dinfo);
        // everything after the last halfword both blocks agree on is squashed
        e.rdr_off = so.exit_off < pred_off ? so.exit_off : pred_off;
        if (so.exit_off > pred_off) {
          e.fetch_idx = mi;
          e.fetch_off = (pred_off + 1) & 15;
          st.rest++;
        }
      } else {
        e.rdr_off = m.req.off;
        e.fetch_idx = mi;
        e.fetch_off = m.req.off;
      }
      pack_hist(hv, ht, e.rdr_hcnt, e.rdr_hbits);
      if (early_now) e.rdr_hcnt = xe.hcnt, e.rdr_hbits = xe.hbits;
      e.rdr_cold = cold_now;

      // corrected block
      x_pc = (kind == K_SERIAL) ? (ser_q.target & VA_MASK) : so.next;
      x_check = kind == K_SERIAL || (is_mp && m.req.taken);
      x_end = (priv == 3 || mode == MODE_BARE) && kind != K_SERIAL && so.past_end;
      if (x_end && exit != X_FALL) st.target_end_fix++;
      x_bad = (kind == K_SERIAL) ? ser_q.target : m.req.target;
      if (kind == K_SERIAL)
        x_reach = R_RESTART;
      else if (exit == X_FALL)
        x_reach = R_FALL;
      else
        x_reach = (so.exit_type == T_RET) ? R_RET : R_TAKEN;
      x_dsrc = (x_reach == R_TAKEN) ? D_OWN : (x_reach == R_RET) ? D_RET : (x_reach == R_FALL) ? (r.ftdiv ? D_FTSUCC : D_TWO)
                                                                                           : (cold_now ? D_NONE : D_OWN);
      x_way = (kind == K_SERIAL) ? 0 : way_for_exit(r.ways, exit);
      x_free = idx_inc(mi) != head_now;
      fix_rec = r;
      if (is_mf) {
        fix_rec.dinfo = so.deff;
        fix_rec.dsrc = D_REDIRECT;
        fix_rec.tgt[0] = m.req.t0;
        fix_rec.tgt[1] = m.req.t1;
        fix_rec.tgtv = 3;
        fix_rec.lpm = e.lp_lpm;
        fix_rec.taken = e.lp_m_dir;
      }
      fix_rec.exit = exit;
      fix_rec.next = next;
    }

    // queue write
    // after an early load the corrected block writes its own record through the main port, and
    // entry m takes its new exit and next address through the second one
    bool rdr_late = rdr_restart && !early_now;
    e.fix = rdr_restart && early_now;
    if (e.fix) {
      e.fix_idx = m_idx;
      e.fix_exit = fix_rec.exit;
      e.fix_next = fix_rec.next;
    }
    e.wr = rdr_late || fault_write || e.valid;
    e.meta_live = true;
    if (rdr_late) {
      e.wr_idx = m_idx;
      e.rec = fix_rec;
      e.rec_full = true;
      e.meta_live = false;
    } else if (fault_write) {
      e.wr_idx = m.idx;
      memset(&e.rec, 0, sizeof(e.rec));
      e.rec.pc = m.pc;
      e.rec.next = m.pc;
      e.rec.exit = X_FALL;
      e.rec.fault = 1;
      e.rec.reach = m.reach;
      e.rec_full = false;
    } else if (e.valid) {
      // a waiting block rewrites its record each cycle; only the advancing write is final
      e.wr_idx = m.idx;
      e.rec = cur_rec;
      e.rec_full = adv;
    }

    // allocation
    if (rdr_restart)
      e.alloc = x_free ? idx_inc(idx_inc(m_idx)) : idx_inc(m_idx);
    else
      e.alloc = has_entry() ? idx_inc(m.idx) : m.idx;

    // arbitration as the requests arrive
    // Resolve and serializing requests strictly behind the point of the redirect applied in this
    // cycle, or behind the oldest point applied since the decode port last took an instruction,
    // are dropped. The pending misfetch is checked against the redirect of this cycle only.
    // A point whose entry was committed is older than every entry in use.
    auto behind = [&](int idx, int off) {
      return (m.guard && (m.guard_past || older(m.guard_idx, m.guard_off, idx, off, head_now))) ||
             (m.req.valid && (m.req_past || older(m.req.idx, m.req.off, idx, off, head_now)));
    };
    auto behind_by_index = [&](int idx, int off) {
      return (m.guard && older(m.guard_idx, m.guard_off, idx, off, head_now)) ||
             (m.req.valid && older(m.req.idx, m.req.off, idx, off, head_now));
    };
    bool lreq[2];
    for (int l = 0; l < 2; l++) {
      lreq[l] = lanes[l].valid && !behind(lanes[l].idx, lanes[l].off);
      if (lanes[l].valid && !lreq[l]) st.stale++;
      if (lanes[l].valid && !lreq[l] && !behind_by_index(lanes[l].idx, lanes[l].off)) st.past_drop++;
    }
    int bl = (lreq[1] && (!lreq[0] || older(lanes[1].idx, lanes[1].off, lanes[0].idx, lanes[0].off, head_now))) ? 1 : 0;
    bool lane_any = lreq[0] || lreq[1];
    const Req &best = lanes[bl];
    // a misfetch names the first halfword of the block it corrects, and must be strictly older
    bool mf_req =
        m.mf.valid && (!m.req.valid || (!m.req_past && older(m.mf.idx, m.mf.off, m.req.idx, m.req.off, head_now)));
    bool mf_wins = mf_req && (!lane_any || older(m.mf.idx, m.mf.off, best.idx, best.off, head_now));
    bool rm_valid = lane_any || mf_req;
    int rm_idx = mf_wins ? m.mf.idx : best.idx;
    int rm_off = mf_wins ? m.mf.off : best.off;
    if (mf_req && lane_any && best.idx == m.mf.idx) st.mf_own_lane[mf_wins ? 1 : 0]++;
    bool ser_req = ser_pending && !behind(ser.idx, ser.off);
    bool ser_port_wins = ser_req && (!rm_valid || !older(rm_idx, rm_off, ser.idx, ser.off, head_now));
    port_win_valid = rm_valid || ser_req;
    memset(&port_win, 0, sizeof(port_win));
    if (port_win_valid) {
      Req &w = port_win;
      w.valid = true;
      if (ser_port_wins) {
        w.kind = K_SERIAL;
        w.idx = ser.idx;
        w.off = ser.off;
        w.fast_pc = ser.target & VA_MASK;
        w.fast = ser_warm && !non_canonical(ser.target, mode, priv);
      } else if (mf_wins) {
        w = m.mf;
        w.valid = true;
        w.kind = K_MISFETCH;
        w.slot = w.taken = 0;
        w.rest = w.fast = w.fast_entry = false;
      } else {
        w = best;
        w.valid = true;
        // the address after the instruction, and whether the block goes on past it
        int sum = (int)((best.pc >> 1) & 31) + best.off + 1;
        u64 line = best.pc >> 6;
        u64 after = ((sum >= 32 ? line + 1 : line) << 6) | ((u64)(sum & 31) << 1);
        w.rest = best.kind == K_MISPRED && !best.taken && best.slot == 0 && sum < 32 && best.off != 15;
        w.fast_entry = best.kind == K_REFETCH || w.rest;
        w.fast = w.fast_entry || (best.kind == K_MISPRED && (!best.taken || !non_canonical(best.target, mode, priv)));
        w.end = best.kind == K_MISPRED && !best.taken && (priv == 3 || mode == MODE_BARE) && (after >> 56) != 0;
        if (best.kind == K_MISPRED && !best.taken && (after >> 56) != 0) ++(w.end ? st.end_resolve : st.top_wrap);
        w.fast = w.fast && !w.end;
        w.fast_pc = best.taken ? (best.target & VA_MASK) : (after & VA_MASK);
      }
      if (!ser_port_wins) w.dinfo = m.mf.dinfo, w.t0 = m.mf.t0, w.t1 = m.mf.t1;
      if (ser_req && !ser_port_wins) st.ser_drop++;
      if (ser_port_wins && rm_valid) st.ser_over_req++;
    } else if (ser_pending) {
      st.ser_drop++;
    }
    // an urgent training record waits while a request is on the ports and for five cycles after
    // any redirect is arbitrated, but one held back for eight cycles in a row takes the last two
    trn_masked = m.quiet != 0 || port_req;
    trn_force = m.held == 8 && !port_req && m.quiet <= 2;
    e.urgent = urgent_in && (!trn_masked || trn_force);

    // an early restart loads the corrected block at this edge, unless B(m) is still in the
    // register, a fault block included
    bool win_held = has_entry() && port_win.idx == m.idx;
    x_early = port_win_valid && !m.boot && !win_held && (port_win.fast || port_win.end) && !port_win.fast_entry &&
              (port_win.kind == K_MISPRED || port_win.kind == K_SERIAL);
    if (x_early) {
      int wi = port_win.idx;
      const Rec &pr = ftq[wi];
      u32 fd = pdi_valid[wi] ? pdi[wi] : pr.dinfo;
      bool ser_x = port_win.kind == K_SERIAL;
      int slot = port_win.slot, tk = port_win.taken;
      bool cond1 = slot_valid(fd, 1) && slot_type(fd, 1) == T_COND;
      bool ret_taken = !ser_x && tk && slot == 1 && slot_valid(fd, 1) && slot_type(fd, 1) == T_RET;
      int ex_exit = (ser_x || !tk) ? X_FALL : slot ? X_SLOT1 : X_SLOT0;
      xe.pc = port_win.fast_pc;
      xe.reach = ser_x ? R_RESTART : ret_taken ? R_RET : tk ? R_TAKEN : R_FALL;
      xe.dsrc = ret_taken ? D_RET : (ser_x || tk) ? D_OWN : pr.ftdiv ? D_FTSUCC : D_TWO;
      xe.way = way_for_exit(pr.ways, ex_exit);
      xe.ftdi = pr.ftdi;
      xe.ftdiv = pr.ftdiv;
      xe.idx = idx_inc(wi);
      xe.wait = idx_inc(wi) == head_now;
      if (ser_x) {
        int c0 = slot_valid(fd, 0) && slot_type(fd, 0) == T_COND && slot_off(fd, 0) < port_win.off;
        int c1 = cond1 && slot_off(fd, 1) < port_win.off;
        xe.hcnt = c0 + c1;
        xe.hbits = 0;
      } else {
        bool bit = !slot || cond1;
        xe.hcnt = bit ? 1 : 0;
        xe.hbits = tk && bit;
      }
    }
    e.sq = port_win_valid;
    e.sq_kind = port_win.kind;
    e.sq_idx = port_win.idx;
    ckpt_read = port_win_valid && port_win.kind != K_REFETCH;
  }

  u64 seeds_now[5];

  void model_edge(int head_now) {
    bool rdr_late = rdr_restart && !m.early;
    bool lp_fresh_next = m.boot || rdr_late || adv || x_early;
    int lw = cur_pick == 1 ? 1 : 0;
    if (m.lp_fresh) {
      m.lp_ovr_q = cur_lp_ovr;
      m.lp_dir_q = cur_lp_dir;
      m.lp_meta_q = cur_lp_meta;
    } else if (ex.valid && cur_lp_sel && (tab.lp_ovr[lw] != m.lp_ovr_q || tab.lp_dir[lw] != m.lp_dir_q)) {
      st.lp_held++;
    }
    m.lp_fresh = lp_fresh_next;
    // the checkpoint row of the previous block is written in a cycle without a row read, and
    // a write displaced by a read stays pending
    bool row_write = m.row_pend && !ckpt_read;
    if (row_write) {
      m.row_written[m.row_prev] = true;
      for (int t = 0; t < 5; t++) m.rowval[m.row_prev][t] = seeds_now[t];
    }
    if (ckpt_read) m.restore_live = !m.row_written[port_win.idx];
    // a row is unwritten from the allocation of its entry to a new block, and a corrected block
    // that waits for the head's entry takes it only once the head has committed
    if (rdr_restart && x_free) m.row_written[idx_inc(m_idx)] = false;
    if (m.wait && head_now != m.idx) m.row_written[m.idx] = false;
    if (x_early) {
      // only a write of row m that is still pending survives the early load
      m.row_pend = m.row_pend && !row_write && m.row_prev == port_win.idx;
      m.row_prev = port_win.idx;
    } else if (rdr_late) {
      // row m is written again only when B(m) never left final selection, or when its write was
      // still pending
      m.row_pend = catch_up || (m.row_pend && !row_write && m.row_prev == m_idx);
      m.row_prev = m_idx;
    } else if (adv) {
      m.row_pend = true;
      m.row_prev = m.idx;
      m.row_written[idx_inc(m.idx)] = false;
    } else if (row_write) {
      m.row_pend = false;
    }
    if (port_win_valid) m.epoch = (m.epoch + 1) & 15;
    if (port_win_valid)
      m.quiet = 5;
    else if (m.quiet)
      m.quiet--;
    if (!urgent_in || !trn_masked || trn_force)
      m.held = 0;
    else if (m.held != 8)
      m.held++;
    // every restart with a checked target records it, and a block past the end its own address
    if (rdr_restart && x_check)
      m.bad_pc = x_bad;
    else if (m.check && m.end)
      m.bad_pc = whole_past_end(m.pc);
    if (m.boot) {
      // B(0) enters from the reset address one cycle after reset
      m.boot = false;
      m.valid = true;
      m.pc = reset_pc;
    } else if (x_early) {
      m.valid = true;
      m.wait = xe.wait;
      m.fault = m.stop = false;
      m.check = m.end = port_win.end;
      m.way = xe.way;
      m.ftdi = xe.ftdi;
      m.ftdiv = xe.ftdiv;
      m.pc = xe.pc;
      m.idx = xe.idx;
      m.reach = xe.reach;
      m.dsrc = xe.dsrc;
    } else if (rdr_late) {
      m.valid = true;
      m.wait = !x_free;
      m.fault = m.stop = false;
      m.check = (x_check && !m.req.fast) || x_end;
      m.end = x_end;
      m.way = x_way;
      m.ftdi = fix_rec.ftdi;
      m.ftdiv = fix_rec.ftdiv;
      m.pc = x_pc;
      m.idx = idx_inc(m_idx);
      m.reach = x_reach;
      m.dsrc = x_dsrc;
    } else if (adv) {
      m.check = m.end = (((port_owner >> 4) & 3) == 3 || port_mode == MODE_BARE) && cur_sel.past_end;
      if (m.end) st.end++;
      if (m.end && cur_sel.exit != X_FALL && (cur_sel.next >> 55)) st.target_below++;
      if (m.end && cur_sel.exit != X_FALL && !(cur_sel.next >> 55)) st.target_above++;
      m.way = way_for_exit(cur_rec.ways, cur_sel.exit);
      m.ftdiv = cur_rec.ftdiv;
      m.ftdi = cur_rec.ftdi;
      m.pc = cur_sel.next;
      m.idx = idx_inc(m.idx);
      m.reach = (cur_sel.exit == X_FALL) ? R_FALL : (cur_sel.exit_type == T_RET) ? R_RET : R_TAKEN;
      m.dsrc = (m.reach == R_TAKEN) ? D_OWN : (m.reach == R_RET) ? D_RET : (m.ftdiv ? D_FTSUCC : D_TWO);
    } else {
      m.check = false;
      m.fault = m.fault || bad_now;
      m.stop = m.stop || fault_write;
      if (m.wait && head_now != m.idx) m.wait = false;
    }
    // the guard holds the last applied point until the decode port takes something
    // an entry counts as committed once the head has moved over it at this edge
    auto passed = [&](int i) { return age_of(i, head_now) < age_of(head, head_now); };
    if (m.req.valid) {
      if (!(m.guard && !dec_fire &&
            (m.guard_past || older(m.guard_idx, m.guard_off, m.req.idx, m.req.off, head_now)))) {
        m.guard_idx = m.req.idx;
        m.guard_off = m.req.off;
        m.guard_past = m.req_past;
      }
      m.guard = true;
    } else if (dec_fire) {
      m.guard = false;
      m.guard_past = false;
    }
    m.guard_past = m.guard && (m.guard_past || passed(m.guard_idx));
    m.req = port_win;
    m.req.valid = port_win_valid;
    m.early = x_early;
    m.req_past = port_win_valid && passed(port_win.idx);
    m.mf = pending_mf;
  }

  // ---- comparison ----
  void compare() {
    const Expect &e = ex;
    check("valid", top->valid, e.valid);
    check("entry", top->entry, e.entry);
    check("pc", top->pc, e.pc);
    check("idx", top->idx, e.idx);
    check("epoch", top->epoch, e.epoch);
    check("adv", top->adv, e.adv);
    check("tbl_adv", top->tbl_adv, e.tbl_adv);
    check("alloc_idx", top->alloc_idx, e.alloc);
    check("bad_pc", top->bad_pc, e.bad_pc);
    if (e.adv) {
      check("hist_cnt", top->hist_cnt, e.hist_cnt);
      check("hist_bits", top->hist_bits, e.hist_bits);
      check("ras_op", top->ras_op, e.ras_op);
      if (e.ras_op == OP_PUSH) check("ras_push", top->ras_push, e.ras_push);
    }
    check("ftq_wr", top->wr, e.wr);
    if (e.wr && top->wr) {
      const Rec &r = e.rec;
      check("wr_idx", top->wr_idx, e.wr_idx);
      check("rec.pc", top->w_pc, r.pc);
      check("rec.exit", top->w_exit, r.exit);
      check("rec.next", top->w_next, r.next);
      check("rec.fault", top->w_fault, r.fault);
      check("rec.reach", top->w_reach, r.reach);
      check("rec.owner", top->w_owner, owner);
      check("rec.policy", top->w_policy, policy);
      if (e.rec_full) {
        check("rec.dinfo", top->w_dinfo, r.dinfo);
        check("rec.dsrc", top->w_dsrc, r.dsrc);
        check("rec.taken", top->w_taken, r.taken);
        check("rec.tgt0", top->w_tgt0, r.tgt[0]);
        check("rec.tgt1", top->w_tgt1, r.tgt[1]);
        check("rec.tgtv", top->w_tgtv, r.tgtv);
        check("rec.ijp", top->w_ijp, r.ijp);
        check("rec.ijpv", top->w_ijpv, r.ijpv);
        check("rec.ras", top->w_ras, r.ras);
        check("rec.ways", top->w_ways, r.ways);
        check("rec.btbhit", top->w_btbhit, r.btbhit);
        check("rec.ftdi", top->w_ftdi, r.ftdi);
        check("rec.ftdiv", top->w_ftdiv, r.ftdiv);
        check("rec.lpm", top->w_lpm, r.lpm & ((1ULL << (2 * (int)top->lp_ms_w)) - 1));
        if (e.meta_live)
          check("rec.meta(live)", top->w_meta_live, 1);
        else
          check("rec.meta(queue)", top->w_meta_rd, 1);
      }
    }
    check("fix_wr", top->fix_wr, e.fix);
    if (e.fix && top->fix_wr) {
      check("fix_idx", top->fix_idx, e.fix_idx);
      check("fix_exit", top->fix_exit, e.fix_exit);
      check("fix_next", top->fix_next, e.fix_next);
    }
    check("trn_urgent", top->trn_urgent, e.urgent);
    check("sq_valid", top->sq_valid, e.sq);
    if (e.sq && top->sq_valid) {
      check("sq_kind", top->sq_kind, e.sq_kind);
      check("sq_idx", top->sq_idx, e.sq_idx);
    }
    check("fast_valid", top->fast_valid, e.fast);
    if (e.fast && top->fast_valid) check("fast_pc", top->fast_pc, e.fast_pc);
    check("rdr_valid", top->rdr_valid, e.rdr);
    check("ser_accept", top->ser_accept, e.ser_accept);
    if (e.rdr && top->rdr_valid) {
      check("rdr_kind", top->rdr_kind, e.rdr_kind);
      check("rdr_idx", top->rdr_idx, e.rdr_idx);
      check("ftq_rd_idx", top->rd_idx, e.rdr_idx);
      check("rdr_slot", top->rdr_slot, e.rdr_slot);
      check("rdr_offset", top->rdr_offset, e.rdr_off);
      check("rdr_cold", top->rdr_cold, e.rdr_cold);
      check("rdr_fetch_idx", top->rdr_fetch_idx, e.fetch_idx);
      check("rdr_fetch_off", top->rdr_fetch_off, e.fetch_off);
      if (e.rdr_kind != K_REFETCH) {
        check("rdr_hist_cnt", top->rdr_hist_cnt, e.rdr_hcnt);
        check("rdr_hist_bits", top->rdr_hist_bits, e.rdr_hbits);
        check("rdr_ras_op", top->rdr_ras_op, e.rdr_rasop);
        if (e.rdr_rasop == OP_PUSH) check("rdr_ras_push", top->rdr_ras_push, e.rdr_push);
      }
    }
    // loop predictor lookup, speculative update and correction
    check("lp_pc", top->lp_pc, e.pc);
    check("lp_dinfo_valid", top->lp_dinfo_valid, e.lp_dv);
    if (e.lp_dv & 1) check("lp_dinfo0", top->lp_dinfo0, e.lp_dinfo[0]);
    if (e.lp_dv & 2) check("lp_dinfo1", top->lp_dinfo1, e.lp_dinfo[1]);
    check("lp_sel", top->lp_sel, e.lp_sel);
    check("lp_adv", top->lp_adv, e.lp_adv);
    check("lp_reach", top->lp_reach, e.lp_reach);
    check("lp_taken", top->lp_taken & top->lp_reach, e.lp_taken & e.lp_reach);
    check("lp_load", top->lp_load, e.lp_load);
    check("lp_fix", top->lp_fix, e.lp_fix);
    if (e.lp_load && top->lp_load) {
      check("lp_counts", top->lp_counts, e.lp_counts);
      check("lp_counts.whole", top->lp_counts_whole, 1);
    }
    if (e.lp_fix && top->lp_fix) {
      u64 meta_mask = (1ULL << (2 * (int)top->lp_ms_w)) - 1;
      check("lp_fix_meta", top->lp_fix_meta, e.lp_fix_meta & meta_mask);
      check("lp_fix_owner", top->lp_fix_owner, owner);
      check("lp_fix_reach", top->lp_fix_reach, e.lp_fix_reach);
      check("lp_fix_taken", top->lp_fix_taken & top->lp_fix_reach, e.lp_fix_taken);
      check("lp_fix_look", top->lp_fix_look, e.lp_look);
      for (int c = 0; c < 2; c++) {
        if (!((e.lp_look >> c) & 1)) continue;
        check("lp_fix_look_off", (top->lp_fix_look_off >> (4 * c)) & 15, (e.lp_look_off >> (4 * c)) & 15);
        check("lp_fix_pc", top->lp_fix_pc, e.lp_fix_pc);
        check("lp_fix_look_reach", (top->lp_fix_look_reach >> c) & 1, (e.lp_look_reach >> c) & 1);
        if ((e.lp_look_reach >> c) & 1)
          check("lp_fix_look_taken", (top->lp_fix_look_taken >> c) & 1, (e.lp_look_taken >> c) & 1);
      }
    }
    check("restore", top->restore, e.restore);
    if (e.restore && top->restore) {
      int width[4] = {top->snap_w_cbp, top->snap_w_btb, top->snap_w_ijp, top->snap_w_dip};
      u64 mask[4];
      for (int t = 0; t < 4; t++) mask[t] = width[t] >= 64 ? ~0ULL : ((1ULL << width[t]) - 1);
      check("restore.cbp", top->rs_cbp, e.rs[0] & mask[0]);
      check("restore.btb", top->rs_btb, e.rs[1] & mask[1]);
      check("restore.ijp", top->rs_ijp, e.rs[2] & mask[2]);
      check("restore.dip", top->rs_dip, e.rs[3] & mask[3]);
      check("restore.whole", top->rs_whole, 1);
    }
  }

  // ---- stimulus ----
  u64 rand_target() {
    // a block at the last halfword has its slots there, so a not-taken one carries out of the line
    if (end_targets && rng.chance(1, 2)) {
      bool bare = ((owner >> 4) & 3) == 3 || mode == MODE_BARE;
      u64 low = rng.chance(1, 2) ? 0x3EULL : (rng.next() & 0x3EULL);
      return (bare ? 0x00FFFFFFFFFFFFC0ULL : 0xFFFFFFFFFFFFFFC0ULL) | low;
    }
    if (home && rng.chance(1, 2)) return (reset_pc & ~0xFFFULL) | (rng.next() & 0xFFEULL);
    u64 t = rng.next() & 0xFFFFFFFFFEULL;
    int k = (int)rng.below(24);
    if (k == 0) t = 0x0100000080000000ULL;
    if (k == 1) t = 0x0080000000000000ULL;
    if (k == 2) t = 0xFFFFFFC000001000ULL;
    if (k == 3) t = 0x0000004000000100ULL;
    if (k == 4) t = 0xFFFF800000002000ULL;
    return t;
  }

  // a predecoded direct target, within 1 MiB of its block and wrapped to 56 bits, or an unrelated address
  u64 rand_direct(u64 base) {
    if (rng.chance(1, 2)) return rng.next() & 0xFFFFFFFFFEULL;
    u64 offset = rng.below(1ULL << 21) - (1ULL << 20);
    return (base + offset) & VA_MASK & ~1ULL;
  }

  // entries a request may name: in use and holding a record, or the block in the register
  int pick_entry(int alloc, bool newest) {
    int cnt = count_in_use(alloc);
    std::vector<int> c;
    for (int a = 0; a < cnt; a++) {
      int i = (head + a) % N;
      bool live = (i == m.idx) && has_entry() && !m.stop && !m.fault;
      if ((written[i] && !ftq[i].fault) || live) c.push_back(i);
    }
    if (c.empty()) return -1;
    if (newest) return c.back();
    return c[rng.below(c.size())];
  }

  // an entry a request may name whose block lies in the last line of the 56 bits
  int pick_last_line(int alloc) {
    int cnt = count_in_use(alloc);
    for (int a = cnt - 1; a >= 0; a--) {
      int i = (head + a) % N;
      if (can_name(i, alloc) && ((view_of(i).pc & VA_MASK) >> 6) == (VA_MASK >> 6)) return i;
    }
    return -1;
  }

  bool can_name(int i, int alloc) {
    int cnt = count_in_use(alloc);
    for (int a = 0; a < cnt; a++) {
      if ((head + a) % N != i) continue;
      bool live = (i == m.idx) && has_entry() && !m.stop && !m.fault;
      return (written[i] && !ftq[i].fault) || live;
    }
    return false;
  }

  Rec view_of(int i) {
    bool live = (i == m.idx) && has_entry();
    return live ? cur_rec : ftq[i];
  }

  void gen_requests(Req lanes[2], Req &mf, int alloc) {
    memset(lanes, 0, 2 * sizeof(Req));
    memset(&mf, 0, sizeof(mf));
    if (!rng.chance(rdr_rate, 100)) return;
    bool newest = commit_hold && rng.chance(1, 2);
    int nreq = 1 + (int)rng.below(3);
    for (int q = 0; q < nreq; q++) {
      int i = pick_entry(alloc, newest);
      if (i < 0) return;
      if (end_targets && rng.chance(1, 2)) {
        int last = pick_last_line(alloc);
        if (last >= 0) i = last;
      }
      // now and then the entry of the pending misfetch, at offsets on both sides of its block
      if (m.mf.valid && rng.chance(1, 3) && can_name(m.mf.idx, alloc)) i = m.mf.idx;
      // a serializing commit in this cycle has retired everything up to its own entry
      if (ser_pending && age_of(i, head) <= age_of(ser.idx, head)) continue;
      // and one registered in the last cycle is applied now
      if (m.req.valid && m.req.kind == K_SERIAL && age_of(i, head) <= age_of(m.req.idx, head)) continue;
      int what = (int)rng.below(10);
      if (what < 5) {
        // mispredict on a valid slot of the dinfo in use
        Rec r = view_of(i);
        u32 d = pdi_valid[i] ? pdi[i] : r.dinfo;
        int s = (int)rng.below(2);
        if (!slot_valid(d, s)) s ^= 1;
        if (!slot_valid(d, s)) continue;
        int l = lanes[0].valid ? 1 : 0;
        if (lanes[l].valid) continue;
        Req &x = lanes[l];
        x.valid = true;
        x.kind = RES_MISPREDICT;
        x.idx = i;
        x.slot = s;
        x.off = slot_off(d, s);
        int t = slot_type(d, s);
        x.taken = (t == T_COND) ? (int)rng.below(2) : 1;
        x.target = rand_target();
      } else if (what < 7) {
        int l = lanes[0].valid ? 1 : 0;
        if (lanes[l].valid) continue;
        Req &x = lanes[l];
        x.valid = true;
        x.kind = rng.chance(1, 2) ? RES_REFETCH : RES_RESOLVED;
        x.idx = i;
        x.slot = (int)rng.below(2);
        x.off = (int)rng.below(16);
        x.taken = (int)rng.below(2);
        x.target = rand_target();
      } else if (!mf.valid && !m.req.valid) {
        // the check stage was squashed in the last cycle, so it raises nothing in this one
        Rec r = view_of(i);
        mf.valid = true;
        mf.kind = K_MISFETCH;
        mf.idx = i;
        mf.off = rng.chance(1, 2) ? 0 : (int)rng.below(16);
        if (mf.off) st.mf_inner++;
        mf.dinfo = rand_dinfo(rng.next(), true, r.pc);
        mf.t0 = rand_direct(r.pc);
        mf.t1 = rand_direct(r.pc);
      }
    }
  }

  void drive_requests(const Req lanes[2], const Req &mf) {
    top->res_valid = (lanes[0].valid ? 1 : 0) | (lanes[1].valid ? 2 : 0);
    top->res_idx0 = lanes[0].idx;
    top->res_idx1 = lanes[1].idx;
    top->res_off0 = lanes[0].off;
    top->res_off1 = lanes[1].off;
    top->res_slot = lanes[0].slot | (lanes[1].slot << 1);
    top->res_kind0 = lanes[0].kind;
    top->res_kind1 = lanes[1].kind;
    top->res_taken = lanes[0].taken | (lanes[1].taken << 1);
    top->res_target0 = lanes[0].target;
    top->res_target1 = lanes[1].target;
    top->res_pc0 = ftq[lanes[0].idx].pc;
    top->res_pc1 = ftq[lanes[1].idx].pc;
    top->dec_valid = dec_fire || rng.chance(1, 4);
    top->dec_ready = dec_fire;
    urgent_in = rng.chance(1, 3);
    top->urgent = urgent_in;
    top->mf_valid = mf.valid;
    top->mf_idx = mf.idx;
    top->mf_offset = mf.off;
    top->mf_dinfo = mf.dinfo;
    top->mf_target0 = mf.t0;
    top->mf_target1 = mf.t1;
    top->ser_req = ser_pending;
    top->ser_idx = ser.idx;
    top->ser_off = ser.off;
    top->ser_pc = ser.target;
    top->ser_warm = ser_warm;
    top->ser_cold = ser_q_cold;
    top->ser_q_off = ser_q.off;
    top->ser_q_pc = ser_q.target;
    top->cfg_enable = enable;
    top->cfg_policy = policy;
    top->cfg_owner = port_owner = owner;
    top->cfg_mode = port_mode = mode;
    top->head = head;
  }

  void tick() {
    int sampled = top->rst_n ? (int)top->cfg_enable : 0;
    top->clk = 0;
    top->eval();
    Verilated::timeInc(1);
    top->clk = 1;
    top->eval();
    Verilated::timeInc(1);
    enable_late = sampled;
  }

  // ---- one run ----
  bool run(long cycles) {
    top->clk = 0;
    top->rst_n = 0;
    top->reset_pc = reset_pc;
    Req none[2];
    memset(none, 0, sizeof(none));
    Req nmf;
    memset(&nmf, 0, sizeof(nmf));
    drive_requests(none, nmf);
    top->room = 0;
    top->eval();
    tick();
    tick();
    top->rst_n = 1;
    reset_model();
    ser_pending = false;

    for (cycle = 0; cycle < cycles; cycle++) {
      // a reset in the middle of traffic, then traffic again from the first cycle after it
      if (cycle == cycles / 2) {
        top->rst_n = 0;
        top->eval();
        tick();
        top->rst_n = 1;
        reset_model();
        head = 0;
        memset(written, 0, sizeof(written));
        memset(pdi_valid, 0, sizeof(pdi_valid));
        memset(res_valid, 0, sizeof(res_valid));
        for (int t = 0; t < 5; t++) seed[t] = 0;
        ser_pending = false;
        enable = next_enable = 0x7f;
        owner = next_owner = 0x30;
        mode = next_mode = MODE_BARE;
        st.resets++;
      }
      // phases: normal traffic or commits held so the queue fills
      if (phase_left-- <= 0) {
        commit_hold = !warm && rng.chance(1, 3);
        phase_left = 50 + (int)rng.below(150);
      }
      // the corrected block of an early restart is selected from the checkpoint output of row m
      if (m.req.valid && !m.boot && m.early && !m.restore_live)
        for (int t = 0; t < 4; t++) seed[t] = m.rowval[m.req.idx][t];
      make_tables(m.pc);
      make_lp();
      drive_tables();
      for (int t = 0; t < 5; t++) seeds_now[t] = seed[t];

      // model's view of allocation decides room
      int alloc_model = has_entry() ? idx_inc(m.idx) : m.idx;
      int free_entries = N - count_in_use(alloc_model);
      bool room = free_entries >= 2;
      top->room = room;

      Req lanes[2], mf;
      gen_requests(lanes, mf, alloc_model);
      drive_requests(lanes, mf);
      top->eval();
      drive_rd(top->rd_idx);
      drive_pre(top->pre_idx);
      top->eval();
      // the misfetch lookup finds an entry only for a slot it looked up, at the offset it used
      if (top->lp_fix) {
        int ms_w = top->lp_ms_w, off_lsb = top->lp_ms_off_lsb;
        for (int sl = 0; sl < 2; sl++) {
          if (!((top->lp_fix_look >> sl) & 1)) {
            tab.lp_found &= ~(1ULL << (sl * ms_w));
            continue;
          }
          u64 off = (top->lp_fix_look_off >> (4 * sl)) & 15;
          tab.lp_found &= ~(15ULL << (sl * ms_w + off_lsb));
          tab.lp_found |= off << (sl * ms_w + off_lsb);
        }
        top->lp_found_meta = tab.lp_found;
        top->eval();
      }

      Req mlanes[2];
      for (int l = 0; l < 2; l++) {
        mlanes[l] = lanes[l];
        mlanes[l].valid = lanes[l].valid && lanes[l].kind != RES_RESOLVED;
        mlanes[l].kind = lanes[l].kind == RES_REFETCH ? K_REFETCH : K_MISPRED;
      }
      for (int l = 0; l < 2; l++) mlanes[l].pc = ftq[lanes[l].idx].pc;
      pending_mf = mf;
      model_cycle(mlanes, mf, room, head);
      if (trace && cycle >= trace_from && cycle <= trace_to)
        printf("c%ld v%d pc%llx i%d adv%d rdr%d k%d m%d wr%d wi%d wf%d mst f%d s%d chk%d w%d p%d head%d alloc%d/%d req%d ser%d rs%d\n", cycle,
               (int)top->valid, (unsigned long long)top->pc, (int)top->idx, (int)top->adv, (int)top->rdr_valid, (int)top->rdr_kind,
               (int)top->rdr_idx, (int)top->wr, (int)top->wr_idx, (int)top->w_fault, m.fault, m.stop, m.check, m.wait, 0, head,
               (int)top->alloc_idx, ex.alloc, m.req.valid, ser_pending, (int)top->restore);
      compare();

      // statistics
      if (ex.adv) st.adv++;
      if (cycle % (cycles / 2) >= 8) {
        st.warm_cycles++;
        if (top->adv) st.warm_adv++;
      }
      if (has_entry() && ((enable_late >> EN_BTB) & 1) && tab.hit == 3) st.ties++;
      if (has_entry() && ((enable_late >> EN_BTB) & 1) && tab.hit == 0) st.noent++;
      if (ex.rdr) st.rdr[ex.rdr_kind]++;
      if (ex.rdr && live_sel) st.live++;
      if (ex.rdr && live_fault) st.live_fault++;
      if (ex.rdr && ex.rdr_cold) st.cold++;
      if (rdr_restart && !x_free) st.full_redirect++;
      if (m.wait) st.wait++;
      if (fault_write) st.fault++;
      if (ex.restore && m.restore_live) st.restore_live++;

      // queue and table reactions to the outputs of this cycle
      bool d_rdr = top->rdr_valid, d_restart = d_rdr && top->rdr_kind != K_REFETCH;
      int d_m = top->rdr_idx;
      bool d_restore = top->restore;
      u64 rs[4] = {top->rs_cbp, top->rs_btb, top->rs_ijp, top->rs_dip};
      bool d_adv = top->tbl_adv;
      u64 d_pc = top->pc;
      bool d_lp_load = top->lp_load, d_lp_fix = top->lp_fix, d_lp_adv = top->lp_adv;
      u64 d_lp_counts = top->lp_counts;
      if (ex.lp_load) st.lp_load++;
      for (int l = 0; l < 2; l++) {
        if (lanes[l].valid && lanes[l].kind != RES_REFETCH) {
          res_valid[lanes[l].idx] |= 1 << lanes[l].slot;
          res_taken[lanes[l].idx] &= ~(1 << lanes[l].slot);
          res_taken[lanes[l].idx] |= lanes[l].taken << lanes[l].slot;
        }
      }
      int head_before = head;
      if (d_restart) {
        int am = age_of(d_m, head);
        for (int a = am + 1; a < N; a++) {
          int i = (head + a) % N;
          written[i] = false;
          pdi_valid[i] = 0;
          res_valid[i] = 0;
        }
      }
      // records are written after the squash, which may free the corrected block's own entry
      if (top->wr) {
        int i = top->wr_idx;
        Rec &r = ftq[i];
        bool alloc_write = !d_restart || top->fix_wr;
        r.pc = top->w_pc;
        r.dinfo = top->w_dinfo;
        r.dsrc = top->w_dsrc;
        r.taken = top->w_taken;
        r.tgt[0] = top->w_tgt0;
        r.tgt[1] = top->w_tgt1;
        r.tgtv = top->w_tgtv;
        r.ijp = top->w_ijp;
        r.ijpv = top->w_ijpv;
        r.ras = top->w_ras;
        r.ways = top->w_ways;
        r.btbhit = top->w_btbhit;
        r.ftdi = top->w_ftdi;
        r.ftdiv = top->w_ftdiv;
        r.exit = top->w_exit;
        r.next = top->w_next;
        r.fault = top->w_fault;
        r.reach = top->w_reach;
        r.lpm = top->w_lpm;
        if (alloc_write) r.meta = rng.next();
        written[i] = true;
      }
      if (top->fix_wr) {
        ftq[top->fix_idx].exit = top->fix_exit;
        ftq[top->fix_idx].next = top->fix_next;
      }
      if (top->ser_accept) {
        // the serializing commit releases its own entry
        for (int a = 0; a <= age_of(ser_q.idx, head); a++) {
          int i = (head + a) % N;
          written[i] = false;
          pdi_valid[i] = res_valid[i] = 0;
        }
        head = idx_inc(ser_q.idx);
        enable = next_enable;
        owner = next_owner;
        mode = next_mode;
      } else if (!commit_hold && !lanes[0].valid && !lanes[1].valid && !mf.valid && !ser_pending && !m.req.valid &&
                 !port_win_valid && !m.mf.valid) {
        int n = warm ? 2 : (int)rng.below(3);
        for (int k = 0; k < n; k++) {
          int cnt = count_in_use(ex.alloc);
          if (age_of(head, head_before) >= 2) break;
          if (k >= cnt) break;
          bool live_head = head == m.idx && has_entry();
          if (live_head || !written[head] || ftq[head].fault) break;
          written[head] = false;
          pdi_valid[head] = res_valid[head] = 0;
          head = idx_inc(head);
        }
      }

      // predecode write-back for a random entry
      if (rng.chance(1, 4)) {
        int i = (int)rng.below(N);
        if (written[i] && !ftq[i].fault) {
          pdi_valid[i] = 1;
          pdi[i] = rng.chance(2, 3) ? ftq[i].dinfo : rand_dinfo(rng.next(), true, ftq[i].pc);
          pd_t[i][0] = rng.next() & 0xFFFFFFFFFEULL;
          pd_t[i][1] = rng.next() & 0xFFFFFFFFFEULL;
        }
      }

      // table stand-ins follow the unit's advance and restore
      if (d_restore) {
        for (int t = 0; t < 4; t++) seed[t] = rs[t];
      } else if (d_rdr && top->rdr_cold) {
        for (int t = 0; t < 4; t++) seed[t] = 0;
      }
      if (d_adv) {
        for (int t = 0; t < 4; t++) seed[t] = mix(seed[t] + t, d_pc) | 1;
      }
      if (d_adv || d_restart) ras_seed = rng.next();
      // the loop predictor loads the counts, then corrects them; only a standing selection counts
      if (d_lp_load) seed[4] = d_lp_counts;
      if (d_lp_fix) seed[4] = mix(seed[4], 55) | 1;
      if (d_lp_adv) seed[4] = mix(seed[4] + 4, d_pc) | 1;
      for (int t = 0; t < 4; t++) stall_next[t] = rng.chance(1, 40);

      model_edge(head_before);
      dec_fire = rng.chance(1, 3);
      // the configuration unit registers the commit on the port
      if (ser_pending) {
        ser_q = ser;
        ser_q_cold = ser_cold;
      }
      // next serializing commit on the port
      bool was_ser = ser_pending;
      ser_pending = false;
      if (!was_ser && rng.chance(rdr_rate, 900)) {
        int alloc = has_entry() ? idx_inc(m.idx) : m.idx;
        // a serializing commit is the oldest instruction, so it names the head entry
        int pick = head;
        bool live = pick == m.idx && has_entry() && !m.stop && !m.fault;
        if (pick >= 0 && age_of(pick, head) < count_in_use(alloc) && (written[pick] || live)) {
          ser_pending = true;
          ser.idx = pick;
          ser.off = (int)rng.below(16);
          ser.target = rand_target();
          ser_cold = rng.chance(1, 3);
          next_enable = rng.chance(1, 4) ? (int)(rng.next() & 0x7f) : enable;
          next_owner = rng.chance(1, 3) ? (int)(rng.next() & 0x3f) : owner;
          next_mode = rng.chance(1, 3) ? (int)rng.below(3) : mode;
          // as the configuration unit: a change of enables or owner refills the tables, and any
          // change, satp included, never restarts at once
          if (next_enable != enable || next_owner != owner) ser_cold = 1;
          ser_warm = !ser_cold && next_mode == mode;
        }
      }

      tick();
    }
    return errors == 0;
  }
};

struct Summary {
  int passed = 0, failed = 0;
};

// verdict line and totals of a run from a reset in the last line of the space
static void tally_end_run(const Bench &b, bool ok, const char *detail, Summary &sum, Stats &total) {
  printf("%s %s: %ld blocks past the end, %s, %ld errors\n", ok ? "PASS" : "FAIL", b.name.c_str(), b.st.end, detail,
         b.errors);
  if (ok)
    sum.passed++;
  else
    sum.failed++;
  total.end += b.st.end;
  total.end_resolve += b.st.end_resolve;
  total.top_wrap += b.st.top_wrap;
}

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  long cycles = 20000;
  int seeds = 6;
  int only = -1;
  for (int a = 1; a < argc; a++) {
    if (!strncmp(argv[a], "--cycles=", 9)) cycles = atol(argv[a] + 9);
    if (!strncmp(argv[a], "--seeds=", 8)) seeds = atoi(argv[a] + 8);
    if (!strncmp(argv[a], "--only=", 7)) only = atoi(argv[a] + 7);
  }
  Summary sum;
  Stats total;
  const int rates[3] = {3, 10, 25};
  for (int s = 0; s < seeds; s++) {
    if (only >= 0 && s != only) continue;
    char name[64];
    snprintf(name, sizeof(name), "ftq%d-seed%d-rate%d", N, s + 1, rates[s % 3]);
    Bench b((u64)(s + 1) * 7919 + N, name, rates[s % 3]);
    bool ok = b.run(cycles);
    printf("%s %s: %ld adv, %ld way ties, rdr ser/mp/rf/mf %ld/%ld/%ld/%ld, live %ld, full %ld, fault %ld, cold %ld,"
           " rest %ld, stale %ld, live restore %ld, %ld errors\n",
           ok ? "PASS" : "FAIL", name, b.st.adv, b.st.ties, b.st.rdr[0], b.st.rdr[1], b.st.rdr[2], b.st.rdr[3],
           b.st.live, b.st.full_redirect, b.st.fault, b.st.cold, b.st.rest, b.st.stale, b.st.restore_live, b.errors);
    if (ok)
      sum.passed++;
    else
      sum.failed++;
    total.adv += b.st.adv;
    total.ties += b.st.ties;
    total.noent += b.st.noent;
    for (int k = 0; k < 4; k++) total.rdr[k] += b.st.rdr[k];
    total.live += b.st.live;
    total.live_fault += b.st.live_fault;
    total.full_redirect += b.st.full_redirect;
    total.fault += b.st.fault;
    total.cold += b.st.cold;
    total.rest += b.st.rest;
    total.stale += b.st.stale;
    total.past_drop += b.st.past_drop;
    total.target_above += b.st.target_above;
    total.target_below += b.st.target_below;
    total.target_end_fix += b.st.target_end_fix;
    total.restore_live += b.st.restore_live;
    total.ser_drop += b.st.ser_drop;
    total.ser_over_req += b.st.ser_over_req;
    total.lp_steer += b.st.lp_steer;
    total.lp_held += b.st.lp_held;
    total.lp_load += b.st.lp_load;
    total.lp_live_fix += b.st.lp_live_fix;
    total.lp_rest_slot1 += b.st.lp_rest_slot1;
    total.lp_moved += b.st.lp_moved;
    total.lp_moved_reach += b.st.lp_moved_reach;
    total.lp_look += b.st.lp_look;
    total.lp_ser_fix += b.st.lp_ser_fix;
    total.mf_inner += b.st.mf_inner;
    for (int k = 0; k < 2; k++) total.mf_own_lane[k] += b.st.mf_own_lane[k];
    total.lp_wait_kept += b.st.lp_wait_kept;
    total.lp_wait_masked += b.st.lp_wait_masked;
    total.end_resolve += b.st.end_resolve;
    total.top_wrap += b.st.top_wrap;
  }
  // straight-line and taken-target blocks that hit the predicted way advance every cycle
  for (int s = 0; s < 2; s++) {
    char name[64];
    snprintf(name, sizeof(name), "ftq%d-warm%d", N, s + 1);
    Bench b((u64)(s + 101) * 7919 + N, name, 0);
    b.warm = true;
    bool ok = b.run(cycles / 4);
    double rate = b.st.warm_cycles ? (double)b.st.warm_adv / (double)b.st.warm_cycles : 0.0;
    ok = ok && rate >= 0.99;
    printf("%s %s: %.4f blocks per cycle over %ld cycles, %ld errors\n", ok ? "PASS" : "FAIL", name, rate,
           b.st.warm_cycles, b.errors);
    if (ok)
      sum.passed++;
    else
      sum.failed++;
  }

  // code from a reset in the last line of Bare's space falls through past its end
  for (int s = 0; s < 8; s++) {
    char name[64];
    snprintf(name, sizeof(name), "ftq%d-end%d", N, s + 1);
    Bench b((u64)(s + 201) * 7919 + N, name, 3);
    b.reset_pc = 0x00FFFFFFFFFFFFC0ULL | (b.rng.next() & 0x3EULL);
    b.home = true;
    bool ok = b.run(cycles / 4);
    char detail[64];
    snprintf(detail, sizeof(detail), "%ld fault blocks", b.st.fault);
    tally_end_run(b, ok, detail, sum, total);
    total.target_above += b.st.target_above;
    total.target_end_fix += b.st.target_end_fix;
  }

  // the same from the top line under Sv39 and Sv48 in supervisor mode, where the carry wraps to 0,
  // with redirects to the last line
  for (int s = 0; s < 8; s++) {
    char name[64];
    snprintf(name, sizeof(name), "ftq%d-top%d", N, s + 1);
    Bench b((u64)(s + 301) * 7919 + N, name, 10);
    b.reset_pc = 0x00FFFFFFFFFFFFC0ULL | (b.rng.next() & 0x3EULL);
    b.mode = b.next_mode = (s % 2) ? MODE_SV48 : MODE_SV39;
    b.owner = b.next_owner = 0x10;
    b.end_targets = true;
    bool ok = b.run(cycles / 4);
    char detail[128];
    snprintf(detail, sizeof(detail), "%ld not-taken resolves past the end, %ld at the top of a translated space",
             b.st.end_resolve, b.st.top_wrap);
    tally_end_run(b, ok, detail, sum, total);
  }

  // code from a reset in the first line, whose direct targets can run below zero
  for (int s = 0; s < 4; s++) {
    char name[64];
    snprintf(name, sizeof(name), "ftq%d-zero%d", N, s + 1);
    Bench b((u64)(s + 301) * 7919 + N, name, 3);
    b.reset_pc = b.rng.next() & 0x3EULL;
    b.home = true;
    bool ok = b.run(cycles / 4);
    printf("%s %s: %ld direct targets below zero, %ld fault blocks, %ld errors\n", ok ? "PASS" : "FAIL", name,
           b.st.target_below, b.st.fault, b.errors);
    if (ok)
      sum.passed++;
    else
      sum.failed++;
    total.target_below += b.st.target_below;
    total.target_end_fix += b.st.target_end_fix;
  }

  // every scenario the cases need must have occurred
  struct {
    const char *what;
    long n;
  } cover[] = {{"advance", total.adv},
               {"both btb ways match", total.ties},
               {"no btb way matches", total.noent},
               {"serializing redirect", total.rdr[K_SERIAL]},
               {"mispredict redirect", total.rdr[K_MISPRED]},
               {"refetch redirect", total.rdr[K_REFETCH]},
               {"misfetch redirect", total.rdr[K_MISFETCH]},
               {"redirect of the block in the register", total.live},
               {"redirect of a fault block in the register", total.live_fault},
               {"redirect with no free entry", total.full_redirect},
               {"fault block", total.fault},
               {"block past the end of the address space", total.end},
               {"not-taken resolve past the end of the address space", total.end_resolve},
               {"not-taken resolve that wraps at the top of a translated space", total.top_wrap},
               {"direct target past the top of the address space", total.target_above},
               {"direct target below zero", total.target_below},
               {"corrected direct target past the end", total.target_end_fix},
               {"cold restart", total.cold},
               {"rest of block first", total.rest},
               {"stale request dropped", total.stale},
               {"request dropped behind a committed point", total.past_drop},
               {"restore from live state", total.restore_live},
               {"serializing request dropped for an older redirect", total.ser_drop},
               {"serializing request beats a younger redirect", total.ser_over_req},
               {"loop override steers a reached slot", total.lp_steer},
               {"waiting block keeps its first loop result", total.lp_held},
               {"loop counts loaded", total.lp_load},
               {"loop correction of the block in the register", total.lp_live_fix},
               {"loop correction of slot 1 through the rest of the block", total.lp_rest_slot1},
               {"loop branch moved to the other slot", total.lp_moved},
               {"loop branch moved and reached", total.lp_moved_reach},
               {"misfetch lookup of a corrected slot", total.lp_look},
               {"loop correction of a serializing commit", total.lp_ser_fix},
               {"misfetch inside its entry", total.mf_inner},
               {"lane of the misfetch's entry ahead of its block wins", total.mf_own_lane[0]},
               {"misfetch beats a lane of its own entry", total.mf_own_lane[1]},
               {"waiting block updates the entry it still hits", total.lp_wait_kept},
               {"waiting block updates no entry it no longer hits", total.lp_wait_masked}};
  for (auto &c : cover) {
    bool ok = c.n > 0;
    printf("%s cover %s: %ld\n", ok ? "PASS" : "FAIL", c.what, c.n);
    if (ok)
      sum.passed++;
    else
      sum.failed++;
  }
  printf("tests: %d %d\n", sum.passed, sum.failed);
  return sum.failed ? 1 : 0;
}
