#include "gm_trace.h"

#include <cstdio>
#include <fstream>
#include <sstream>

namespace gm {

static int64_t sign_extend(uint64_t value, unsigned width) {
  uint64_t sign = 1ull << (width - 1);
  return static_cast<int64_t>((value ^ sign) - sign);
}

bool store_of(const Step &step, Store &store) {
  if (step.trap) return false;
  uint32_t bits = step.bits;
  if ((bits & 3) == 3) {
    if ((bits & 0x7f) != 0x23) return false;
    unsigned funct3 = (bits >> 12) & 7;
    if (funct3 > 3) return false;
    int64_t offset = sign_extend(((bits >> 25) << 5) | ((bits >> 7) & 0x1f), 12);
    store.address = step.rs1_value + offset;
    store.size = 1u << funct3;
    store.value = step.rs2_value;
    return true;
  }
  unsigned quadrant = bits & 3;
  unsigned funct3 = (bits >> 13) & 7;
  if (quadrant == 0 && (funct3 == 6 || funct3 == 7)) {
    uint64_t offset = funct3 == 6 ? (((bits >> 10) & 7) << 3) | (((bits >> 6) & 1) << 2) | (((bits >> 5) & 1) << 6)
                                  : (((bits >> 10) & 7) << 3) | (((bits >> 5) & 3) << 6);
    store.address = step.rs1_value + offset;
    store.size = funct3 == 6 ? 4 : 8;
    store.value = step.rs2_value;
    return true;
  }
  if (quadrant == 2 && (funct3 == 6 || funct3 == 7)) {
    uint64_t offset = funct3 == 6 ? (((bits >> 9) & 0xf) << 2) | (((bits >> 7) & 3) << 6)
                                  : (((bits >> 10) & 7) << 3) | (((bits >> 7) & 7) << 6);
    store.address = step.rs1_value + offset;
    store.size = funct3 == 6 ? 4 : 8;
    store.value = step.rs2_value;
    return true;
  }
  return false;
}

void apply_store(Image &image, const Step &step, const Store &store) {
  uint64_t physical = store.address;
  if (step.mode.translated()) {
    Walk leaf = walk(image, step.mode.satp, (store.address >> 12) & ((1ull << 36) - 1));
    if (leaf.page_fault || leaf.access_fault) return;
    uint64_t mask = (1ull << (12 + 9 * leaf.level)) - 1;
    physical = ((leaf.ppn << 12) & ~mask) | (store.address & mask);
  }
  if (!image.in_ram(physical)) return;
  for (unsigned byte = 0; byte < store.size; byte++) image.write8(physical + byte, uint8_t(store.value >> (8 * byte)));
}

bool read_trace(const std::string &path, std::vector<Step> &steps, std::string &error) {
  std::ifstream file(path);
  if (!file) {
    error = "cannot open trace " + path;
    return false;
  }
  std::string line;
  while (std::getline(file, line)) {
    if (line.empty()) continue;
    std::istringstream fields(line);
    std::string kind;
    fields >> kind;
    Step step;
    if (kind == "I") {
      fields >> std::hex >> step.pc >> step.mode.priv >> step.mode.satp >> step.bits >> step.rs1_value >>
          step.rs2_value;
    } else if (kind == "T") {
      step.trap = true;
      fields >> std::hex >> step.cause >> step.pc >> step.tval;
    } else {
      continue;
    }
    if (fields.fail()) {
      error = "bad trace line: " + line;
      return false;
    }
    steps.push_back(step);
  }
  if (steps.empty()) {
    error = "empty trace " + path;
    return false;
  }
  return true;
}

}  // namespace gm
