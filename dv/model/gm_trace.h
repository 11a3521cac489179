#pragma once
#include <cstdint>
#include <string>
#include <vector>

#include "gm_image.h"

namespace gm {

struct Step {
  bool trap = false;
  uint64_t pc = 0;
  Mode mode;
  uint32_t bits = 0;
  uint64_t rs1_value = 0;
  uint64_t rs2_value = 0;
  uint64_t cause = 0;
  uint64_t tval = 0;
};

bool read_trace(const std::string &path, std::vector<Step> &steps, std::string &error);

}  // namespace gm
