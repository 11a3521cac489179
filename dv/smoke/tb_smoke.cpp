#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <string>
#include <vector>

#include "Vgm_ifu.h"
#include "Vgm_ifu___024root.h"
#include "verilated.h"
#if VM_TRACE
#include "verilated_fst_c.h"
#endif

#ifndef FTQ_IDX_W
#define FTQ_IDX_W 5
#endif

typedef uint64_t u64;
typedef uint32_t u32;

static const u64 BASE = 0x40000000ULL;
static const u64 MEM_BYTES = 1 << 16;

enum { RDR_SERIAL = 0, RDR_MISPRED = 1, RDR_REFETCH = 2, RDR_MISFETCH = 3 };
enum { RES_RESOLVED = 0, RES_MISPREDICT = 1, RES_REFETCH = 2 };

struct Rng {
  u64 s;
  explicit Rng(u64 seed) : s(seed * 0x9E3779B97F4A7C15ULL + 7) {}
  u64 next() {
    u64 z = (s += 0x9E3779B97F4A7C15ULL);
    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ULL;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBULL;
    return z ^ (z >> 31);
  }
  u64 below(u64 n) { return next() % n; }
  u64 range(u64 lo, u64 hi) { return lo + below(hi - lo + 1); }
};

// bit access on verilated signals of any width
static u64 low_mask(int width) { return width >= 64 ? ~0ULL : ((1ULL << width) - 1); }

template <typename T>
static u64 get_bits(const T& value, int lsb, int width) {
  return ((u64)value >> lsb) & low_mask(width);
}

template <std::size_t N>
static u64 get_bits(const VlWide<N>& value, int lsb, int width) {
  u64 result = 0;
  for (int b = 0; b < width; b++) {
    int p = lsb + b;
    if ((value[p / 32] >> (p % 32)) & 1) result |= 1ULL << b;
  }
  return result;
}

template <typename T>
static void set_bits(T& target, int lsb, int width, u64 value) {
  u64 mask = low_mask(width) << lsb;
  target = (T)(((u64)target & ~mask) | ((value << lsb) & mask));
}

template <std::size_t N>
static void set_bits(VlWide<N>& target, int lsb, int width, u64 value) {
  for (int b = 0; b < width; b++) {
    int p = lsb + b;
    u32 bit = 1U << (p % 32);
    if ((value >> b) & 1)
      target[p / 32] |= bit;
    else
      target[p / 32] &= ~bit;
  }
}

// assembler for the subset the programs use
struct Asm {
  u64 base;
  std::vector<uint8_t> bytes;
  std::map<std::string, u64> labels;
  struct Fixup {
    u64 at;
    std::string label;
    int kind;
  };
  std::vector<Fixup> fixups;
  enum { FIX_B, FIX_JAL, FIX_CJ, FIX_CB };

  explicit Asm(u64 b) : base(b) {}
  u64 pc() const { return base + bytes.size(); }
  void label(const std::string& name) { labels[name] = pc(); }
  void align(int bytes_to) {
    while (pc() % bytes_to) c_nop();
  }
  void pad_to_line_offset(int offset) {
    while (pc() % 64 != (u64)offset) c_nop();
  }
  void put16(u32 h) {
    bytes.push_back(h & 0xff);
    bytes.push_back((h >> 8) & 0xff);
  }
  void put32(u32 w) {
    put16(w & 0xffff);
    put16(w >> 16);
  }

  static u32 itype(int imm, int rs1, int f3, int rd, int op) {
    return ((u32)(imm & 0xfff) << 20) | (rs1 << 15) | (f3 << 12) | (rd << 7) | op;
  }
  void addi(int rd, int rs1, int imm) { put32(itype(imm, rs1, 0, rd, 0x13)); }
  void add(int rd, int rs1, int rs2) { put32((rs2 << 20) | (rs1 << 15) | (rd << 7) | 0x33); }
  void lui(int rd, u32 imm20) { put32((imm20 << 12) | (rd << 7) | 0x37); }
  void jalr(int rd, int rs1, int imm) { put32(itype(imm, rs1, 0, rd, 0x67)); }
  void branch(int f3, int rs1, int rs2, const std::string& target) {
    fixups.push_back({pc(), target, FIX_B});
    put32((rs2 << 20) | (rs1 << 15) | (f3 << 12) | 0x63);
  }
  void beq(int a, int b, const std::string& t) { branch(0, a, b, t); }
  void bne(int a, int b, const std::string& t) { branch(1, a, b, t); }
  void blt(int a, int b, const std::string& t) { branch(4, a, b, t); }
  void bge(int a, int b, const std::string& t) { branch(5, a, b, t); }
  void jal(int rd, const std::string& target) {
    fixups.push_back({pc(), target, FIX_JAL});
    put32((rd << 7) | 0x6f);
  }
  void c_nop() { put16(0x0001); }
  void c_addi(int rd, int imm) { put16((((imm >> 5) & 1) << 12) | (rd << 7) | ((imm & 31) << 2) | 1); }
  void c_li(int rd, int imm) { put16(0x4000 | (((imm >> 5) & 1) << 12) | (rd << 7) | ((imm & 31) << 2) | 1); }
  void c_lui(int rd, int imm6) {
    put16(0x6000 | (((imm6 >> 5) & 1) << 12) | (rd << 7) | ((imm6 & 31) << 2) | 1);
  }
  void c_mv(int rd, int rs2) { put16(0x8000 | (rd << 7) | (rs2 << 2) | 2); }
  void c_add(int rd, int rs2) { put16(0x9000 | (rd << 7) | (rs2 << 2) | 2); }
  void c_jr(int rs1) { put16(0x8000 | (rs1 << 7) | 2); }
  void c_jalr(int rs1) { put16(0x9000 | (rs1 << 7) | 2); }
  void c_j(const std::string& target) {
    fixups.push_back({pc(), target, FIX_CJ});
    put16(0xa001);
  }
  void c_beqz(int rs1, const std::string& target) {
    fixups.push_back({pc(), target, FIX_CB});
    put16(0xc001 | ((rs1 - 8) << 7));
  }
  void c_bnez(int rs1, const std::string& target) {
    fixups.push_back({pc(), target, FIX_CB});
    put16(0xe001 | ((rs1 - 8) << 7));
  }

  u32 read16(u64 at) const { return bytes[at - base] | (bytes[at - base + 1] << 8); }
  void write16(u64 at, u32 h) {
    bytes[at - base] = h & 0xff;
    bytes[at - base + 1] = (h >> 8) & 0xff;
  }

  bool finish() {
    for (const Fixup& f : fixups) {
      if (!labels.count(f.label)) {
        printf("assembler: unknown label %s\n", f.label.c_str());
        return false;
      }
      long d = (long)(labels[f.label] - f.at);
      u32 w = read16(f.at) | (f.kind <= FIX_JAL ? read16(f.at + 2) << 16 : 0);
      u32 ud = (u32)d;
      switch (f.kind) {
        case FIX_B:
          w |= ((ud >> 12) & 1) << 31 | ((ud >> 5) & 63) << 25 | ((ud >> 1) & 15) << 8 | ((ud >> 11) & 1) << 7;
          break;
        case FIX_JAL:
          w |= ((ud >> 20) & 1) << 31 | ((ud >> 1) & 1023) << 21 | ((ud >> 11) & 1) << 20 | ((ud >> 12) & 255) << 12;
          break;
        case FIX_CJ:
          w |= ((ud >> 11) & 1) << 12 | ((ud >> 4) & 1) << 11 | ((ud >> 8) & 3) << 9 | ((ud >> 10) & 1) << 8 |
               ((ud >> 6) & 1) << 7 | ((ud >> 7) & 1) << 6 | ((ud >> 1) & 7) << 3 | ((ud >> 5) & 1) << 2;
          break;
        case FIX_CB:
          w |= ((ud >> 8) & 1) << 12 | ((ud >> 3) & 3) << 10 | ((ud >> 6) & 3) << 5 | ((ud >> 1) & 3) << 3 |
               ((ud >> 5) & 1) << 2;
          break;
      }
      write16(f.at, w & 0xffff);
      if (f.kind <= FIX_JAL) write16(f.at + 2, w >> 16);
    }
    return true;
  }
};

// architectural interpreter
struct Hart {
  u64 pc = 0;
  u64 x[32] = {0};
  u64 executed = 0;
  const Asm* image = nullptr;

  static long sext(u64 v, int bits) { return (long)(v << (64 - bits)) >> (64 - bits); }
  u32 fetch16(u64 at) const {
    if (at < image->base || at + 2 > image->base + image->bytes.size()) return 0;
    return image->read16(at);
  }

  struct Step {
    bool ok;
    bool rvc;
    bool control;
    bool needs_resolve;
    bool taken;
    u64 next;
  };

  void wr(int rd, u64 v) {
    if (rd) x[rd] = v;
  }

  Step step() {
    Step s = {true, false, false, false, false, 0};
    u32 lo = fetch16(pc);
    u64 seq;
    u64 next;
    if ((lo & 3) != 3) {
      s.rvc = true;
      seq = pc + 2;
      next = seq;
      u32 op = lo & 3, f3 = lo >> 13;
      int rd = (lo >> 7) & 31, rs2 = (lo >> 2) & 31, rsp = ((lo >> 7) & 7) + 8;
      long imm6 = sext(((lo >> 12) & 1) << 5 | ((lo >> 2) & 31), 6);
      if (op == 1 && f3 == 0) {
        wr(rd, x[rd] + imm6);
      } else if (op == 1 && f3 == 2) {
        wr(rd, imm6);
      } else if (op == 1 && f3 == 3 && rd != 2 && rd != 0) {
        wr(rd, (u64)(imm6 << 12));
      } else if (op == 1 && f3 == 5) {
        u64 d = ((lo >> 12) & 1) << 11 | ((lo >> 11) & 1) << 4 | ((lo >> 9) & 3) << 8 | ((lo >> 8) & 1) << 10 |
                ((lo >> 7) & 1) << 6 | ((lo >> 6) & 1) << 7 | ((lo >> 3) & 7) << 1 | ((lo >> 2) & 1) << 5;
        next = pc + sext(d, 12);
        s.control = true;
        s.taken = true;
      } else if (op == 1 && (f3 == 6 || f3 == 7)) {
        u64 d = ((lo >> 12) & 1) << 8 | ((lo >> 10) & 3) << 3 | ((lo >> 5) & 3) << 6 | ((lo >> 3) & 3) << 1 |
                ((lo >> 2) & 1) << 5;
        bool t = (f3 == 6) ? x[rsp] == 0 : x[rsp] != 0;
        s.control = s.needs_resolve = true;
        s.taken = t;
        if (t) next = pc + sext(d, 9);
      } else if (op == 2 && f3 == 4) {
        bool bit12 = (lo >> 12) & 1;
        if (!bit12 && rs2 == 0 && rd != 0) {
          next = x[rd] & ~1ULL;
          s.control = s.needs_resolve = s.taken = true;
        } else if (!bit12 && rs2 != 0) {
          wr(rd, x[rs2]);
        } else if (bit12 && rs2 == 0 && rd != 0) {
          next = x[rd] & ~1ULL;
          wr(1, seq);
          s.control = s.needs_resolve = s.taken = true;
        } else if (bit12 && rs2 != 0) {
          wr(rd, x[rd] + x[rs2]);
        } else {
          s.ok = false;
        }
      } else {
        s.ok = false;
      }
    } else {
      u32 w = lo | fetch16(pc + 2) << 16;
      seq = pc + 4;
      next = seq;
      u32 op = w & 127, f3 = (w >> 12) & 7;
      int rd = (w >> 7) & 31, rs1 = (w >> 15) & 31, rs2 = (w >> 20) & 31;
      long imm_i = sext(w >> 20, 12);
      if (op == 0x13 && f3 == 0) {
        wr(rd, x[rs1] + imm_i);
      } else if (op == 0x33 && f3 == 0 && (w >> 25) == 0) {
        wr(rd, x[rs1] + x[rs2]);
      } else if (op == 0x37) {
        wr(rd, (u64)sext(w & 0xfffff000, 32));
      } else if (op == 0x6f) {
        u64 d = ((w >> 31) & 1) << 20 | ((w >> 21) & 1023) << 1 | ((w >> 20) & 1) << 11 | ((w >> 12) & 255) << 12;
        next = pc + sext(d, 21);
        wr(rd, seq);
        s.control = s.taken = true;
      } else if (op == 0x67 && f3 == 0) {
        next = (x[rs1] + imm_i) & ~1ULL;
        wr(rd, seq);
        s.control = s.needs_resolve = s.taken = true;
      } else if (op == 0x63) {
        u64 d = ((w >> 31) & 1) << 12 | ((w >> 25) & 63) << 5 | ((w >> 8) & 15) << 1 | ((w >> 7) & 1) << 11;
        long a = (long)x[rs1], b = (long)x[rs2];
        bool t;
        switch (f3) {
          case 0: t = a == b; break;
          case 1: t = a != b; break;
          case 4: t = a < b; break;
          case 5: t = a >= b; break;
          case 6: t = (u64)a < (u64)b; break;
          case 7: t = (u64)a >= (u64)b; break;
          default: t = false; s.ok = false;
        }
        s.control = s.needs_resolve = true;
        s.taken = t;
        if (t) next = pc + sext(d, 13);
      } else {
        s.ok = false;
      }
    }
    s.next = next;
    pc = next;
    executed++;
    return s;
  }
};

// programs
struct Program {
  std::string name;
  Asm image{BASE};
  u64 halt = 0;
  int check_reg = 0;
  u64 check_value = 0;
  std::string loop_label;
};

static void emit_halt(Program& p) {
  p.image.align(4);
  p.image.label("halt");
  p.halt = p.image.pc();
  p.image.jal(0, "halt");
}

static void prog_straight(Program& p) {
  Asm& a = p.image;
  a.c_li(10, 0);
  for (int i = 0; i < 24; i++) {
    a.addi(10, 10, i + 1);
    if (i % 3 == 0) a.c_addi(11, 1);
    if (i % 4 == 1) a.add(12, 12, 10);
    if (i % 5 == 2) a.c_mv(13, 10);
    if (i % 7 == 3) a.lui(14, 0x12 + i);
    if (i % 6 == 5) a.c_add(15, 11);
  }
  emit_halt(p);
  p.check_reg = 10;
  p.check_value = 300;
}

static void prog_loop(Program& p) {
  Asm& a = p.image;
  a.addi(10, 0, 0);
  a.addi(11, 0, 600);
  a.c_li(12, 0);
  a.align(64);
  a.label("loop");
  a.addi(10, 10, 1);
  a.add(12, 12, 10);
  a.c_addi(11, -1);
  a.bne(11, 0, "loop");
  emit_halt(p);
  p.check_reg = 12;
  p.check_value = 600 * 601 / 2;
  p.loop_label = "loop";
}

static void prog_call(Program& p) {
  Asm& a = p.image;
  a.c_li(10, 0);
  a.addi(11, 0, 40);
  a.label("again");
  a.jal(1, "outer");
  a.c_addi(11, -1);
  a.bne(11, 0, "again");
  a.jal(0, "halt");
  a.c_nop();
  a.label("outer");
  a.addi(10, 10, 3);
  a.jal(5, "inner");
  a.c_addi(10, 1);
  a.jalr(0, 1, 0);
  a.label("inner");
  a.c_addi(10, 2);
  a.c_jr(5);
  emit_halt(p);
  p.check_reg = 10;
  p.check_value = 40 * 6;
}

static void prog_table(Program& p, u64 table) {
  Asm& a = p.image;
  a.lui(21, (u32)((table + 0x800) >> 12) & 0xfffff);
  a.addi(21, 21, (int)(table & 0xfff) - ((table & 0x800) ? 0x1000 : 0));
  a.c_li(10, 0);
  a.addi(11, 0, 48);
  a.c_li(12, 0);
  a.label("top");
  a.add(13, 12, 12);
  a.add(13, 13, 13);
  a.add(13, 13, 13);
  a.add(13, 13, 21);
  a.jalr(0, 13, 0);
  a.label("join");
  a.c_addi(12, 1);
  a.addi(14, 12, -4);
  a.bne(14, 0, "keep");
  a.c_li(12, 0);
  a.label("keep");
  a.c_addi(11, -1);
  a.bne(11, 0, "top");
  a.jal(0, "halt");
  a.align(8);
  a.label("table");
  for (int i = 0; i < 4; i++) {
    a.addi(10, 10, 1 << i);
    a.jal(0, "join");
  }
  emit_halt(p);
  p.check_reg = 10;
  p.check_value = 12 * 15;
}

// control transfers straddling line ends, compressed branches, and calls through jal and c.jalr
static void prog_mixed(Program& p, u64 helper) {
  Asm& a = p.image;
  a.lui(13, (u32)((helper + 0x800) >> 12) & 0xfffff);
  a.addi(13, 13, (int)(helper & 0xfff) - ((helper & 0x800) ? 0x1000 : 0));
  a.c_li(10, 0);
  a.addi(11, 0, 100);
  a.c_li(9, 0);
  a.align(64);
  a.label("loop");
  a.c_addi(10, 1);
  a.c_bnez(9, "odd");
  a.c_li(9, 1);
  a.c_j("join");
  a.label("odd");
  a.c_li(9, 0);
  a.label("join");
  a.pad_to_line_offset(62);
  a.bne(9, 0, "far");
  a.c_addi(10, 2);
  a.label("far");
  a.jal(1, "func");
  a.c_jalr(13);
  a.c_addi(11, -1);
  a.c_beqz(11, "out");
  a.pad_to_line_offset(62);
  a.jal(0, "loop");
  a.label("out");
  a.jal(0, "halt");
  a.label("func");
  a.c_addi(10, 3);
  a.c_jr(1);
  a.align(4);
  a.label("helper");
  a.c_addi(10, 5);
  a.c_jr(1);
  emit_halt(p);
  p.check_reg = 10;
  p.check_value = 100 * 9 + 50 * 2;
}

// a call chain ten deep, deeper than the smallest return stack, with the links kept in registers
static void prog_nest(Program& p) {
  Asm& a = p.image;
  const int depth = 10;
  a.c_li(10, 0);
  a.addi(11, 0, 30);
  a.label("again");
  a.jal(1, "f0");
  a.c_addi(11, -1);
  a.bne(11, 0, "again");
  a.jal(0, "halt");
  for (int level = 0; level < depth; level++) {
    a.label("f" + std::to_string(level));
    a.c_addi(10, 1);
    if (level + 1 < depth) {
      a.c_mv(18 + level, 1);
      a.jal(1, "f" + std::to_string(level + 1));
      a.c_mv(1, 18 + level);
    }
    a.c_jr(1);
  }
  emit_halt(p);
  p.check_reg = 10;
  p.check_value = 30 * depth;
}

static bool build_program(const std::string& name, Program& p) {
  p.name = name;
  if (name == "straight")
    prog_straight(p);
  else if (name == "loop")
    prog_loop(p);
  else if (name == "call")
    prog_call(p);
  else if (name == "nest")
    prog_nest(p);
  else if (name == "table") {
    // the first pass places the table, the second loads its address
    Program probe;
    prog_table(probe, 0);
    prog_table(p, probe.image.labels["table"]);
  } else if (name == "mixed") {
    Program probe;
    prog_mixed(probe, 0);
    prog_mixed(p, probe.image.labels["helper"]);
  } else {
    printf("unknown program %s\n", name.c_str());
    return false;
  }
  return p.image.finish();
}

// testbench
struct Burst {
  int id;
  u64 addr;
  u64 ready;
  int beat;
};

struct PendingResolve {
  u64 ready;
  u64 block;
  int idx;
  int offset;
  int slot;
  int kind;
  bool taken;
  u64 target;
};

struct Delivered {
  Hart before;
  u64 block;
  int idx;
  int offset;
  int slot;
};

struct Block {
  u64 serial;
  int idx;
  int count;
  int pending;
  bool closed;
  u64 last_cycle;
};

struct Bench {
  VerilatedContext* context;
  Vgm_ifu* top;
  Rng rng;
  Program& prog;
  bool random_mode;
  bool refetch_mode = false;
  Hart hart;

  u64 cycle = 0;
  int errors = 0;
  std::deque<Burst> bursts;
  std::deque<PendingResolve> resolves;
  std::deque<Block> blocks;
  u64 block_serial = 0;
  bool waiting = false;
  int wait_idx = 0;
  u64 wait_since = 0;
  bool wait_seen = false;
  int wait_kind = RDR_MISPRED;
  std::deque<Delivered> history;
  u64 refetches = 0;
  int ptw_countdown = -1;

  u64 delivered = 0;
  u64 discarded = 0;
  u64 committed_instr = 0;
  u64 committed_blocks = 0;
  u64 mispredicts = 0;
  u64 misfetches = 0;
  u64 walks = 0;
  u64 fetches = 0;
  u64 last_progress = 0;
  u64 halt_count = 0;
  u64 before_halt = 0;
  bool halted = false;
  std::vector<u64> loop_cycles;
  std::vector<u64> restart_cycles;
  std::vector<u64> fetch_cycles;

  Bench(VerilatedContext* c, Program& p, bool random, u64 seed)
      : context(c), top(new Vgm_ifu(c)), rng(seed), prog(p), random_mode(random) {
    hart.image = &prog.image;
    hart.pc = BASE;
  }
  ~Bench() {
#if VM_TRACE
    if (trace) trace->close();
#endif
    delete top;
  }

  void fail(const char* what) {
    errors++;
    if (errors <= 10) printf("  cycle %llu: %s\n", (unsigned long long)cycle, what);
  }

  uint8_t mem(u64 a) const {
    if (a < BASE || a >= BASE + prog.image.bytes.size()) return 0;
    return prog.image.bytes[a - BASE];
  }

#if VM_TRACE
  VerilatedFstC* trace = nullptr;
  void dump() {
    if (trace) trace->dump(context->time());
  }
#else
  void dump() {}
#endif

  void tick() {
    top->clk = 1;
    top->eval();
    dump();
    context->timeInc(1);
    top->clk = 0;
    top->eval();
    dump();
    context->timeInc(1);
    cycle++;
  }

  void reset() {
    // a falling reset edge before the first clock, so every flop is cleared before it is sampled
    top->clk = 0;
    top->rst_n = 1;
    top->eval();
    top->rst_n = 0;
    top->gm_ifu_reset_pc = BASE;
    top->gm_ifu_psel = 0;
    top->gm_ifu_penable = 0;
    top->gm_ifu_ser_valid = 0;
    top->gm_ifu_res_valid = 0;
    top->gm_ifu_cmt_valid = 0;
    top->gm_ifu_ar_ready = 0;
    top->gm_ifu_r_valid = 0;
    top->gm_ifu_ptw_req_ready = 0;
    top->gm_ifu_ptw_resp_valid = 0;
    top->gm_ifu_dec_ready = 0;
    top->eval();

    // Internal resets that start low see no falling edge, so their flops clear only at the first
    // clock edge. Checkers wait for that edge.
    context->assertOn(false);
    tick();
    context->assertOn(true);
    for (int i = 0; i < 4; i++) tick();
    top->rst_n = 1;
    top->eval();
  }

  // inputs for this cycle
  void drive() {
    top->gm_ifu_dec_ready = random_mode ? (rng.below(5) != 0) : 1;
    top->gm_ifu_ar_ready = random_mode ? (rng.below(4) != 0) : 1;
    top->gm_ifu_ptw_req_ready = 1;

    // read data, one beat per cycle
    top->gm_ifu_r_valid = 0;
    int pick = -1;
    for (int i = 0; i < (int)bursts.size(); i++) {
      if (bursts[i].ready > cycle) continue;
      if (pick < 0 || (random_mode && rng.below(2))) pick = i;
      if (!random_mode) break;
    }
    if (pick >= 0) {
      Burst& b = bursts[pick];
      u64 half = (b.beat == 0 ? b.addr : (b.addr ^ 32)) & ~31ULL;
      top->gm_ifu_r_valid = 1;
      top->gm_ifu_r_id = b.id;
      top->gm_ifu_r_resp = 0;
      top->gm_ifu_r_last = b.beat == 1;
      for (int i = 0; i < 32; i++) set_bits(top->gm_ifu_r_data, 8 * i, 8, mem(half + i));
    }
    read_pick = pick;

    // walker answers with a page fault
    top->gm_ifu_ptw_resp_valid = 0;
    if (ptw_countdown == 0) {
      top->gm_ifu_ptw_resp_valid = 1;
      top->gm_ifu_ptw_resp_page_fault = 1;
      top->gm_ifu_ptw_resp_access_fault = 0;
      top->gm_ifu_ptw_resp_ppn = 0;
      top->gm_ifu_ptw_resp_level = 0;
      top->gm_ifu_ptw_resp_perm = 0;
    }
    if (ptw_countdown >= 0) ptw_countdown--;

    // resolve lanes, oldest first
    top->gm_ifu_res_valid = 0;
    resolved_now = 0;
    for (int lane = 0; lane < 2 && lane < (int)resolves.size(); lane++) {
      PendingResolve& r = resolves[lane];
      if (r.ready > cycle) break;
      set_bits(top->gm_ifu_res_valid, lane, 1, 1);
      set_bits(top->gm_ifu_res_ftq_idx, FTQ_IDX_W * lane, FTQ_IDX_W, r.idx);
      set_bits(top->gm_ifu_res_offset, 4 * lane, 4, r.offset);
      set_bits(top->gm_ifu_res_slot, lane, 1, r.slot);
      set_bits(top->gm_ifu_res_kind, 2 * lane, 2, r.kind);
      set_bits(top->gm_ifu_res_taken, lane, 1, r.taken);
      set_bits(top->gm_ifu_res_target, 64 * lane, 64, r.target);
      resolved_now++;
    }

    // commit lanes, held now and then so the queue fills
    top->gm_ifu_cmt_valid = 0;
    committed_now = 0;
    if (random_mode && cycle >= commit_hold_until && rng.below(150) == 0) commit_hold_until = cycle + rng.range(10, 60);
    for (int lane = 0; lane < 2 && lane < (int)blocks.size() && cycle >= commit_hold_until; lane++) {
      Block& b = blocks[lane];
      if (!b.closed || b.pending || cycle < b.last_cycle + 3) break;
      set_bits(top->gm_ifu_cmt_valid, lane, 1, 1);
      set_bits(top->gm_ifu_cmt_ftq_idx, FTQ_IDX_W * lane, FTQ_IDX_W, b.idx);
      set_bits(top->gm_ifu_cmt_count, 5 * lane, 5, b.count);
      committed_now++;
    }
  }

  u64 commit_hold_until = 0;
  int read_pick = -1;
  int resolved_now = 0;
  int committed_now = 0;

  Block* find_block(u64 serial) {
    for (Block& b : blocks)
      if (b.serial == serial) return &b;
    return nullptr;
  }

  void take_lane(int lane) {
    char msg[200];
    u64 pc = get_bits(top->gm_ifu_dec_pc, 64 * lane, 64);
    u32 instr = get_bits(top->gm_ifu_dec_instr, 32 * lane, 32);
    bool rvc = get_bits(top->gm_ifu_dec_rvc, lane, 1);
    int idx = get_bits(top->gm_ifu_dec_ftq_idx, FTQ_IDX_W * lane, FTQ_IDX_W);
    int offset = get_bits(top->gm_ifu_dec_offset, 4 * lane, 4);
    int slot = get_bits(top->gm_ifu_dec_slot, lane, 1);
    bool pred_taken = get_bits(top->gm_ifu_dec_pred_taken, lane, 1);
    u64 pred_target = get_bits(top->gm_ifu_dec_pred_target, 64 * lane, 64);
    bool exc = get_bits(top->gm_ifu_dec_exc, lane, 1);

    if (exc) {
      snprintf(msg, sizeof msg, "fetch exception at pc %llx cause %d", (unsigned long long)pc,
               (int)top->gm_ifu_dec_exc_cause);
      fail(msg);
      return;
    }

    // bits against memory, on the wrong path too
    u32 lo = mem(pc) | mem(pc + 1) << 8;
    u32 word = lo | (u32)(mem(pc + 2) | mem(pc + 3) << 8) << 16;
    bool want_rvc = (lo & 3) != 3;
    if (rvc != want_rvc || instr != (want_rvc ? lo : word)) {
      snprintf(msg, sizeof msg, "pc %llx: delivered %08x rvc %d, memory %08x", (unsigned long long)pc, instr,
               rvc, want_rvc ? lo : word);
      fail(msg);
    }

    if (waiting) {
      discarded++;
      return;
    }
    if (pc != hart.pc) {
      snprintf(msg, sizeof msg, "delivered pc %llx, architectural pc %llx", (unsigned long long)pc,
               (unsigned long long)hart.pc);
      fail(msg);
      waiting = true;
      return;
    }

    Hart before = hart;
    Hart::Step s = hart.step();
    if (!s.ok) {
      snprintf(msg, sizeof msg, "interpreter cannot run pc %llx", (unsigned long long)pc);
      fail(msg);
      waiting = true;
      return;
    }
    delivered++;
    last_progress = cycle;
    if (pc == prog.halt) {
      if (!halted) before_halt = hart.executed - 1;
      halted = true;
      halt_count++;
    }
    if (!prog.loop_label.empty() && pc == prog.image.labels[prog.loop_label]) loop_cycles.push_back(cycle);

    // block bookkeeping
    if (blocks.empty() || blocks.back().closed || blocks.back().idx != idx) {
      if (!blocks.empty()) blocks.back().closed = true;
      blocks.push_back({++block_serial, idx, 0, 0, false, cycle});
    }
    Block& b = blocks.back();
    b.count++;
    b.last_cycle = cycle;
    history.push_back({before, b.serial, idx, offset, slot});

    bool wrong = pred_target != s.next;
    if (pred_taken && !s.control) fail("predicted exit on an instruction that is not a control transfer");
    if (wrong || s.needs_resolve) {
      PendingResolve r;
      r.ready = cycle + (random_mode ? rng.range(1, 6) : 2);
      if (!resolves.empty() && resolves.back().ready > r.ready) r.ready = resolves.back().ready;
      r.block = b.serial;
      r.idx = idx;
      r.offset = offset;
      r.slot = slot;
      r.kind = wrong ? RES_MISPREDICT : RES_RESOLVED;
      r.taken = s.taken;
      r.target = s.taken ? s.next : 0;
      resolves.push_back(r);
      b.pending++;
    }
    if (wrong) {
      mispredicts++;
      waiting = true;
      wait_kind = RDR_MISPRED;
      wait_idx = idx;
      wait_since = cycle;
      wait_seen = false;
    }
  }

  bool debug = false;

  void show() {
#define TOP_WIRE(name) (unsigned long long)(top->rootp->gm_ifu__DOT__##name)
    printf("%5llu iag v%llu i%llu pc%llx alloc %llu adv%llu | head %llu | fetch v%llu i%llu pc%llx rdy%llu"
           " | rdr v%llu k%llu m%llu f%llu/%llu | dec %02x | stall %llu%llu%llu%llu urgent %llu"
           " | trn %llu%llu %llu%llu %llu%llu %llu%llu\n",
           (unsigned long long)cycle, TOP_WIRE(gm_iag_valid_p0), TOP_WIRE(gm_iag_ftq_idx_p0),
           TOP_WIRE(gm_iag_pc_p0), TOP_WIRE(gm_iag_alloc_idx), TOP_WIRE(gm_iag_adv_p0), TOP_WIRE(gm_ftq_head_idx),
           TOP_WIRE(gm_ftq_fetch_valid_f0), TOP_WIRE(gm_ftq_fetch_idx_f0), TOP_WIRE(gm_ftq_fetch_pc_f0),
           TOP_WIRE(gm_icache_fetch_ready_f0), TOP_WIRE(gm_iag_rdr_valid), TOP_WIRE(gm_iag_rdr_kind),
           TOP_WIRE(gm_iag_rdr_ftq_idx), TOP_WIRE(gm_iag_rdr_fetch_idx), TOP_WIRE(gm_iag_rdr_fetch_offset),
           top->gm_ifu_dec_valid, TOP_WIRE(gm_cbp_stall_p0), TOP_WIRE(gm_btb_stall_p0), TOP_WIRE(gm_ijp_stall_p0),
           TOP_WIRE(gm_dip_stall_p0), TOP_WIRE(gm_ghm_trn_urgent), TOP_WIRE(gm_ghm_trn_cbp_valid),
           TOP_WIRE(gm_cbp_trn_ready), TOP_WIRE(gm_ghm_trn_btb_valid), TOP_WIRE(gm_btb_trn_ready),
           TOP_WIRE(gm_ghm_trn_ijp_valid), TOP_WIRE(gm_ijp_trn_ready), TOP_WIRE(gm_ghm_trn_dip_valid),
           TOP_WIRE(gm_dip_trn_ready));
#undef TOP_WIRE
  }

  // handshakes of this cycle
  void observe() {
    char msg[200];
    auto* root = top->rootp;
    if (debug) show();

    if (top->gm_ifu_dec_ready) {
      int lanes = top->gm_ifu_dec_valid;
      if (lanes & (lanes + 1)) fail("decode lanes are not filled from lane 0");
      for (int lane = 0; lane < 8; lane++)
        if ((lanes >> lane) & 1) take_lane(lane);
    }

    if (root->gm_ifu__DOT__gm_icache_fetch_fire_f0) {
      fetches++;
      fetch_cycles.push_back(cycle);
    }

    if (root->gm_ifu__DOT__gm_iag_rdr_valid) {
      int kind = root->gm_ifu__DOT__gm_iag_rdr_kind;
      int idx = root->gm_ifu__DOT__gm_iag_rdr_ftq_idx;
      if (kind == RDR_MISFETCH) misfetches++;
      if (kind == RDR_MISPRED) restart_cycles.push_back(cycle);
      if (waiting && kind == wait_kind && idx == wait_idx && !wait_seen) wait_seen = true;
    }

    if (top->gm_ifu_ar_valid && top->gm_ifu_ar_ready) {
      Burst b;
      b.id = top->gm_ifu_ar_id;
      b.addr = top->gm_ifu_ar_addr;
      b.beat = 0;
      b.ready = cycle + (random_mode ? rng.range(3, 40) : 8);
      for (const Burst& o : bursts)
        if (o.id == b.id) fail("read id reused while its burst is outstanding");
      if (top->gm_ifu_ar_len != 1 || top->gm_ifu_ar_size != 5 || top->gm_ifu_ar_burst != 2) {
        snprintf(msg, sizeof msg, "read burst len %d size %d burst %d", top->gm_ifu_ar_len, top->gm_ifu_ar_size,
                 top->gm_ifu_ar_burst);
        fail(msg);
      }
      if (b.addr & 31) fail("read address is not 32-byte aligned");
      bursts.push_back(b);
    }

    if (read_pick >= 0) {
      if (!top->gm_ifu_r_ready) fail("read data not taken");
      Burst& b = bursts[read_pick];
      if (++b.beat == 2) bursts.erase(bursts.begin() + read_pick);
    }

    if (top->gm_ifu_ptw_req_valid && top->gm_ifu_ptw_req_ready) {
      walks++;
      if (ptw_countdown >= 0) fail("walk request while a walk is outstanding");
      ptw_countdown = 4;
    }

    for (int i = 0; i < resolved_now; i++) {
      Block* b = find_block(resolves.front().block);
      if (b) b->pending--;
      resolves.pop_front();
    }
    for (int i = 0; i < committed_now; i++) {
      while (!history.empty() && history.front().block == blocks.front().serial) history.pop_front();
      committed_instr += blocks.front().count;
      committed_blocks++;
      blocks.pop_front();
      last_progress = cycle;
    }
  }

  // replay from a delivered instruction that is not committed: the interpreter and the block
  // counts go back to the state before it, and it is expected again from the new epoch
  void refetch() {
    int pick = (int)rng.below(history.size());
    Delivered d = history[pick];
    int kept = 0;
    for (int i = 0; i < pick; i++)
      if (history[i].block == d.block) kept++;
    history.erase(history.begin() + pick, history.end());
    while (!blocks.empty() && blocks.back().serial != d.block) blocks.pop_back();
    if (blocks.empty()) {
      fail("refetch of a block that is not held");
      return;
    }
    Block& b = blocks.back();
    b.count = kept;
    b.closed = false;
    b.pending++;
    hart = d.before;

    PendingResolve r;
    r.ready = cycle + 1;
    r.block = b.serial;
    r.idx = d.idx;
    r.offset = d.offset;
    r.slot = d.slot;
    r.kind = RES_REFETCH;
    r.taken = false;
    r.target = 0;
    resolves.push_back(r);
    refetches++;
    waiting = true;
    wait_kind = RDR_REFETCH;
    wait_idx = d.idx;
    wait_since = cycle;
    wait_seen = false;
  }

  void finish_cycle() {
    // the corrected path starts in the cycle after the redirect
    if (waiting && wait_seen) waiting = false;
    if (refetch_mode && !waiting && !halted && resolves.empty() && !history.empty() && rng.below(40) == 0)
      refetch();
    if (waiting && cycle > wait_since + 300) {
      fail("no redirect for a mispredict or refetch");
      wait_since = cycle;
    }
  }

  bool run(u64 limit) {
    reset();
    while (cycle < limit) {
      drive();
      top->eval();
      observe();
      finish_cycle();
      tick();
      if (context->gotError()) {
        fail("assertion failed");
        context->gotError(false);
      }
      if (halted && halt_count >= 4 && committed_instr >= before_halt && resolves.empty()) break;
      if (cycle > last_progress + 2000) {
        fail("watchdog: no delivery or commit for 2000 cycles");
        break;
      }
      if (errors > 20) break;
    }
    if (cycle >= limit) fail("cycle limit reached");
    if (!halted) fail("program did not reach its end");
    if (committed_instr < before_halt) fail("not every instruction was committed");
    if (prog.check_reg && hart.x[prog.check_reg] != prog.check_value) fail("interpreter result differs from the program");
    return errors == 0;
  }

  u32 apb_read(u32 address) {
    top->gm_ifu_psel = 1;
    top->gm_ifu_penable = 0;
    top->gm_ifu_pwrite = 0;
    top->gm_ifu_paddr = address;
    top->gm_ifu_pstrb = 0;
    top->gm_ifu_pprot = 0;
    tick();
    top->gm_ifu_penable = 1;
    top->eval();
    for (int wait = 0; wait < 4 && !top->gm_ifu_pready; wait++) tick();
    u32 data = top->gm_ifu_prdata;
    tick();
    top->gm_ifu_psel = 0;
    top->gm_ifu_penable = 0;
    return data;
  }

  void loop_rate(const char* what, int from, int to) {
    u64 first = loop_cycles[from], last = loop_cycles[to];
    u64 fired = 0;
    for (u64 c : fetch_cycles)
      if (c >= first && c < last) fired++;
    printf("  loop %s: iterations %d to %d delivered in %llu cycles, %.3f blocks per cycle, %.3f fetches per cycle\n",
           what, from, to, (unsigned long long)(last - first), (double)(to - from) / (double)(last - first),
           (double)fired / (double)(last - first));
  }

  // corrected block at the cache in r+1, then at most one bubble in the first five blocks
  void restart_rate() {
    int on_time = 0, measured = 0;
    for (u64 r : restart_cycles) {
      if (r + 6 > cycle) continue;
      bool later_redirect = false;
      for (u64 other : restart_cycles)
        if (other > r && other <= r + 6) later_redirect = true;
      if (later_redirect) continue;
      bool first = false;
      int fired = 0;
      for (u64 c : fetch_cycles) {
        if (c == r + 1) first = true;
        if (c >= r + 1 && c <= r + 6) fired++;
      }
      measured++;
      if (first && fired >= 5) on_time++;
    }
    if (measured) printf("  restart: %d of %d mispredict restarts on target\n", on_time, measured);
  }

  void report() {
    restart_rate();
    u32 drops = apb_read(0x018), misfetch_count = apb_read(0x024);
    printf("  registers: TRAIN_DROPS %u, MISFETCHES %u\n", drops, misfetch_count);
    printf("  cycles %llu, delivered %llu, discarded %llu, committed %llu instructions in %llu blocks\n",
           (unsigned long long)cycle, (unsigned long long)delivered, (unsigned long long)discarded,
           (unsigned long long)committed_instr, (unsigned long long)committed_blocks);
    printf("  fetches %llu, mispredicts %llu, refetches %llu, misfetches %llu, walks %llu\n",
           (unsigned long long)fetches, (unsigned long long)mispredicts, (unsigned long long)refetches,
           (unsigned long long)misfetches, (unsigned long long)walks);
    // the warm window starts after training of the first iterations has drained
    if (loop_cycles.size() > 550) {
      loop_rate("early", 50, 150);
      loop_rate("warm", 300, 550);
    }
  }
};

int main(int argc, char** argv) {
  VerilatedContext* context = new VerilatedContext;
  context->commandArgs(argc, argv);
  context->fatalOnError(false);

  std::string name = "loop";
  bool random = false;
  bool refetch = false;
  u64 seed = 1;
  for (int i = 1; i < argc; i++) {
    std::string a = argv[i];
    if (a.rfind("+program=", 0) == 0) name = a.substr(9);
    if (a == "+random") random = true;
    if (a == "+refetch") refetch = true;
    if (a.rfind("+seed=", 0) == 0) seed = strtoull(a.c_str() + 6, nullptr, 0);
  }

  Program prog;
  if (!build_program(name, prog)) {
    printf("FAIL %s\n", name.c_str());
    return 1;
  }
  printf("%s (%s L2, seed %llu)\n", name.c_str(), random ? "random" : "fixed", (unsigned long long)seed);
  bool ok;
  {
    Bench bench(context, prog, random, seed);
#if VM_TRACE
    if (context->commandArgsPlusMatch("trace")[0]) {
      context->traceEverOn(true);
      bench.trace = new VerilatedFstC;
      bench.top->trace(bench.trace, 99);
      bench.trace->open("smoke.fst");
    }
#endif
    bench.debug = context->commandArgsPlusMatch("debug")[0];
    bench.refetch_mode = refetch;
    ok = bench.run(100000);
    bench.report();
  }
  printf("%s %s %s%s\n", ok ? "PASS" : "FAIL", name.c_str(), random ? "random" : "fixed", refetch ? " refetch" : "");
  delete context;
  return ok ? 0 : 1;
}
