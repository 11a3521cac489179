#include "gm_trace.h"

#include <cstdio>
#include <fstream>
#include <sstream>

namespace gm {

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
