#include "gm_rv.h"

namespace gm {

static int64_t sign_extend(uint64_t value, unsigned width) {
  uint64_t sign = 1ull << (width - 1);
  return static_cast<int64_t>((value ^ sign) - sign);
}

static uint32_t field(uint32_t bits, unsigned high, unsigned low) {
  return (bits >> low) & ((1u << (high - low + 1)) - 1);
}

static bool is_link(unsigned reg) { return reg == 1 || reg == 5; }

static Cti classify_jalr(unsigned rd, unsigned rs1) {
  if (is_link(rd)) return Cti::icall;
  if (is_link(rs1)) return Cti::ret;
  return Cti::ijmp;
}

static void decode_compressed(Insn &insn) {
  uint32_t bits = insn.bits & 0xffff;
  unsigned quadrant = bits & 3;
  unsigned funct3 = field(bits, 15, 13);

  if (quadrant == 1 && funct3 == 5) {
    uint64_t imm = (field(bits, 12, 12) << 11) | (field(bits, 11, 11) << 4) | (field(bits, 10, 9) << 8) |
                   (field(bits, 8, 8) << 10) | (field(bits, 7, 7) << 6) | (field(bits, 6, 6) << 7) |
                   (field(bits, 5, 3) << 1) | (field(bits, 2, 2) << 5);
    insn.cti = Cti::jump;
    insn.direct = true;
    insn.offset = sign_extend(imm, 12);
  } else if (quadrant == 1 && (funct3 == 6 || funct3 == 7)) {
    uint64_t imm = (field(bits, 12, 12) << 8) | (field(bits, 11, 10) << 3) | (field(bits, 6, 5) << 6) |
                   (field(bits, 4, 3) << 1) | (field(bits, 2, 2) << 5);
    insn.cti = Cti::cond;
    insn.direct = true;
    insn.offset = sign_extend(imm, 9);
    insn.rs1 = 8 + field(bits, 9, 7);
  } else if (quadrant == 2 && funct3 == 4) {
    unsigned rs1 = field(bits, 11, 7);
    unsigned rs2 = field(bits, 6, 2);
    if (rs1 != 0 && rs2 == 0) {
      insn.rs1 = rs1;
      insn.rd = field(bits, 12, 12) ? 1 : 0;
      insn.cti = classify_jalr(insn.rd, rs1);
    }
  }
}

Insn decode(uint32_t bits) {
  Insn insn;
  insn.length = insn_length(bits & 0xffff);
  if (insn.length == 2) {
    insn.bits = bits & 0xffff;
    decode_compressed(insn);
    return insn;
  }

  insn.bits = bits;
  unsigned opcode = field(bits, 6, 0);
  unsigned funct3 = field(bits, 14, 12);
  insn.rd = field(bits, 11, 7);
  insn.rs1 = field(bits, 19, 15);
  insn.rs2 = field(bits, 24, 20);

  switch (opcode) {
    case 0x6f: {
      uint64_t imm = (field(bits, 31, 31) << 20) | (field(bits, 30, 21) << 1) | (field(bits, 20, 20) << 11) |
                     (field(bits, 19, 12) << 12);
      insn.cti = is_link(insn.rd) ? Cti::call : Cti::jump;
      insn.direct = true;
      insn.offset = sign_extend(imm, 21);
      break;
    }
    case 0x67:
      if (funct3 == 0) insn.cti = classify_jalr(insn.rd, insn.rs1);
      break;
    case 0x63: {
      uint64_t imm = (field(bits, 31, 31) << 12) | (field(bits, 30, 25) << 5) | (field(bits, 11, 8) << 1) |
                     (field(bits, 7, 7) << 11);
      insn.cti = Cti::cond;
      insn.direct = true;
      insn.offset = sign_extend(imm, 13);
      break;
    }
    case 0x0f:
      if (funct3 == 1) {
        insn.fence_i = true;
        insn.serializing = true;
      }
      break;
    case 0x73:
      if (funct3 == 0) {
        unsigned funct7 = field(bits, 31, 25);
        if (funct7 == 0x09) {
          insn.sfence_vma = true;
        } else if (bits == 0x30200073 || bits == 0x10200073) {
          insn.xret = true;
        }
        insn.serializing = true;
      } else if (field(bits, 31, 20) == 0x180) {
        insn.serializing = true;
      }
      break;
    default:
      break;
  }
  return insn;
}

const char *cti_name(Cti type) {
  switch (type) {
    case Cti::cond: return "cond";
    case Cti::jump: return "jump";
    case Cti::call: return "call";
    case Cti::ret: return "ret";
    case Cti::ijmp: return "ijmp";
    case Cti::icall: return "icall";
    default: return "none";
  }
}

}  // namespace gm
