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

struct Store {
  uint64_t address = 0;
  unsigned size = 0;
  uint64_t value = 0;
};

// a committed store of the traced program, so the testbench memory follows it
bool store_of(const Step &step, Store &store);
void apply_store(Image &image, const Step &step, const Store &store);

bool read_trace(const std::string &path, std::vector<Step> &steps, std::string &error);

}  // namespace gm
