#pragma once
#include <cstdint>
#include <string>

namespace gm {

enum class Cti { none, cond, jump, call, ret, ijmp, icall };

struct Insn {
  uint32_t bits = 0;
  unsigned length = 4;
  Cti cti = Cti::none;
  bool direct = false;
  int64_t offset = 0;
  unsigned rd = 0;
  unsigned rs1 = 0;
  unsigned rs2 = 0;
  bool serializing = false;
  bool fence_i = false;
  bool sfence_vma = false;
  bool xret = false;
};

inline unsigned insn_length(uint32_t low_half) { return (low_half & 3) == 3 ? 4 : 2; }

Insn decode(uint32_t bits);

const char *cti_name(Cti type);

inline bool is_cti(Cti type) { return type != Cti::none; }
inline bool pushes(Cti type) { return type == Cti::call || type == Cti::icall; }
inline bool pops(Cti type) { return type == Cti::ret; }

}  // namespace gm
