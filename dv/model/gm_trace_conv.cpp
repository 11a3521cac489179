#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <iostream>
#include <string>
#include <unordered_map>

#include "gm_image.h"
#include "gm_trace.h"

struct Pending {
  bool valid = false;
  uint64_t pc = 0;
  unsigned priv = 3;
  uint64_t satp = 0;
  uint64_t regs[32] = {};
  bool has_fresh = false;
  uint32_t fresh = 0;
};

static std::unordered_map<uint64_t, uint32_t> fresh_bits;
static std::unordered_map<uint64_t, uint32_t> physical_bits;
static bool started = false;
static uint64_t entry = 0;
static uint64_t emitted = 0;
static unsigned self_jumps = 0;
static bool ended = false;

// A program ends in a jump to itself after its store to the exit device, and the emulator stops
// after a varying number of those jumps, so the trace keeps only the first.
static const unsigned kSelfJumps = 1;
static gm::Image image;

static unsigned field(uint32_t bits, unsigned high, unsigned low) { return (bits >> low) & ((1u << (high - low + 1)) - 1); }

static void flush(Pending &pending) {
  if (!pending.valid) return;
  pending.valid = false;
  if (!started && pending.pc == entry) started = true;
  if (!started) return;
  // a translation block is printed only when it is first built and is looked up by physical address, so
  // instruction bits are kept by physical address and the image follows the program's stores
  gm::Mode mode;
  mode.priv = pending.priv;
  mode.satp = pending.satp;
  gm::Translation low = gm::translate(image, mode, pending.pc);
  uint32_t bits = 0;
  if (pending.has_fresh) {
    bits = pending.fresh;
    if (low.ok) physical_bits[low.physical] = bits;
  } else if (low.ok && physical_bits.count(low.physical)) {
    bits = physical_bits[low.physical];
  } else if (low.ok) {
    bits = image.read16(low.physical);
    if ((bits & 3) == 3) {
      gm::Translation high = gm::translate(image, mode, pending.pc + 2);
      if (!high.ok) std::exit(1);
      bits |= uint32_t(image.read16(high.physical)) << 16;
    }
  } else {
    std::fprintf(stderr, "no instruction bits for pc %llx\n", (unsigned long long)pending.pc);
    std::exit(1);
  }
  unsigned rs1 = field(bits, 19, 15);
  unsigned rs2 = field(bits, 24, 20);
  if ((bits & 3) != 3) {
    unsigned funct3 = field(bits, 15, 13);
    bool stack_relative = (bits & 3) == 2 && (funct3 == 6 || funct3 == 7);
    rs1 = stack_relative ? 2 : 8 + field(bits, 9, 7);
    rs2 = stack_relative ? field(bits, 6, 2) : 8 + field(bits, 4, 2);
  }
  if (ended) return;
  if (bits == 0x0000006fu || bits == 0xa001u) {
    self_jumps++;
    if (self_jumps > kSelfJumps) {
      ended = true;
      return;
    }
  }
  std::printf("I %llx %x %llx %x %llx %llx\n", (unsigned long long)pending.pc, pending.priv,
              (unsigned long long)pending.satp, bits, (unsigned long long)pending.regs[rs1],
              (unsigned long long)pending.regs[rs2]);
  emitted++;

  gm::Step step;
  step.pc = pending.pc;
  step.mode = mode;
  step.bits = bits;
  step.rs1_value = pending.regs[rs1];
  step.rs2_value = pending.regs[rs2];
  gm::Store store;
  if (gm::store_of(step, store)) {
    gm::apply_store(image, step, store);
    for (uint64_t byte = store.address & ~1ull; byte < store.address + store.size; byte += 2) physical_bits.erase(byte);
  }
}

static unsigned priv_from_flags(uint32_t flags) {
  unsigned index = flags & 7;
  if (index == 3) return 3;
  if (index == 0) return 0;
  return 1;
}

int main(int argc, char **argv) {
  if (argc < 3) {
    std::fprintf(stderr, "usage: gm_trace_conv PROGRAM.elf ENTRY_PC < qemu.log > trace\n");
    return 2;
  }
  std::string error;
  if (!image.load_elf(argv[1], error)) {
    std::fprintf(stderr, "%s\n", error.c_str());
    return 2;
  }
  entry = std::strtoull(argv[2], nullptr, 0);
  Pending pending;
  std::string line;
  while (std::getline(std::cin, line)) {
    const char *text = line.c_str();
    if (std::strncmp(text, "Trace ", 6) == 0) {
      flush(pending);
      const char *bracket = std::strchr(text, '[');
      unsigned long long base, pc, flags;
      if (!bracket || std::sscanf(bracket, "[%llx/%llx/%llx/", &base, &pc, &flags) != 3) continue;
      pending.valid = true;
      pending.pc = pc;
      pending.priv = priv_from_flags(unsigned(flags));
      auto found = fresh_bits.find(pc);
      pending.has_fresh = found != fresh_bits.end();
      if (pending.has_fresh) pending.fresh = found->second;
      fresh_bits.clear();
    } else if (std::strncmp(text, "0x", 2) == 0) {
      unsigned long long address;
      unsigned bits;
      if (std::sscanf(text, "0x%llx: %x", &address, &bits) == 2) fresh_bits[address] = bits;
    } else if (std::strncmp(text, " satp ", 6) == 0) {
      pending.satp = std::strtoull(text + 6, nullptr, 16);
    } else if (std::strncmp(text, " x", 2) == 0 && std::strchr(text, '/')) {
      const char *cursor = text;
      while ((cursor = std::strchr(cursor, 'x')) != nullptr) {
        char *end;
        unsigned long index = std::strtoul(cursor + 1, &end, 10);
        if (end == cursor + 1 || *end != '/' || index > 31) {
          cursor++;
          continue;
        }
        while (*end && *end != ' ') end++;
        pending.regs[index] = std::strtoull(end, &end, 16);
        cursor = end;
      }
    } else if (std::strncmp(text, "riscv_cpu_do_interrupt:", 23) == 0) {
      flush(pending);
      const char *cause = std::strstr(text, "cause:");
      const char *epc = std::strstr(text, "epc:");
      const char *tval = std::strstr(text, "tval:");
      if (started && !ended && cause && epc && tval) {
        std::printf("T %llx %llx %llx\n", std::strtoull(cause + 6, nullptr, 16), std::strtoull(epc + 4, nullptr, 16),
                    std::strtoull(tval + 5, nullptr, 16));
      }
    }
  }
  flush(pending);
  if (emitted == 0) {
    std::fprintf(stderr, "no instruction reached the entry point %llx\n", (unsigned long long)entry);
    return 1;
  }
  return 0;
}
