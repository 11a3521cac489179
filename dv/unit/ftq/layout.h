#ifndef GM_UNIT_FTQ_LAYOUT_H
#define GM_UNIT_FTQ_LAYOUT_H

#include <cstdint>
#include <cstdio>
#include <fstream>
#include <map>
#include <sstream>
#include <string>
#include <vector>

// Field positions are read from the shared include files, so the testbench follows any width
// change a table owner makes in its own definitions file.
class Layout {
 public:
  bool load(const std::string& dir) {
    std::vector<std::string> lines;
    for (const char* name : {"gm_cbp_defs.vh", "gm_btb_defs.vh", "gm_ijp_defs.vh", "gm_dip_defs.vh",
                             "gm_lp_defs.vh", "gm_defs.vh"}) {
      std::ifstream file(dir + "/" + name);
      if (!file) {
        std::printf("cannot open %s/%s\n", dir.c_str(), name);
        return false;
      }
      std::string line;
      while (std::getline(file, line)) lines.push_back(line);
    }
    bool progress = true;
    while (progress) {
      progress = false;
      for (const std::string& line : lines) {
        std::string name;
        std::string expr;
        if (!split(line, name, expr) || values_.count(name)) continue;
        long value = 0;
        if (evaluate(expr, value)) {
          values_[name] = value;
          progress = true;
        }
      }
    }
    return values_.count("GM_FR_W") && values_.count("GM_TR_W") && values_.count("GM_LP_META_W");
  }

  int operator()(const std::string& name) const {
    auto found = values_.find(name);
    if (found == values_.end()) {
      std::printf("layout: %s not defined\n", name.c_str());
      return 0;
    }
    return int(found->second);
  }

 private:
  std::map<std::string, long> values_;

  static bool split(const std::string& line, std::string& name, std::string& expr) {
    const std::string key = "localparam integer ";
    size_t start = line.find(key);
    if (start == std::string::npos) return false;
    size_t equal = line.find('=', start);
    size_t end = line.find(';', start);
    if (equal == std::string::npos || end == std::string::npos) return false;
    std::istringstream head(line.substr(start + key.size(), equal - start - key.size()));
    head >> name;
    expr = line.substr(equal + 1, end - equal - 1);
    return !name.empty();
  }

  bool term(const std::string& text, long& value) const {
    long product = 1;
    std::string rest = text;
    size_t star;
    do {
      star = rest.find('*');
      std::istringstream word(rest.substr(0, star));
      std::string token;
      word >> token;
      if (token.empty()) return false;
      long factor = 0;
      if (std::isdigit(static_cast<unsigned char>(token[0]))) {
        factor = std::stol(token);
      } else {
        auto found = values_.find(token);
        if (found == values_.end()) return false;
        factor = found->second;
      }
      product *= factor;
      rest = star == std::string::npos ? "" : rest.substr(star + 1);
    } while (star != std::string::npos);
    value = product;
    return true;
  }

  bool evaluate(const std::string& expr, long& value) const {
    long sum = 0;
    std::string rest = expr;
    size_t plus;
    do {
      plus = rest.find('+');
      long part = 0;
      if (!term(rest.substr(0, plus), part)) return false;
      sum += part;
      rest = plus == std::string::npos ? "" : rest.substr(plus + 1);
    } while (plus != std::string::npos);
    value = sum;
    return true;
  }
};

// little-endian bit vector in 32-bit words, as Verilator lays out wide ports
struct Bits {
  std::vector<uint32_t> words;

  explicit Bits(int width = 0) : words((width + 31) / 32, 0) {}

  uint64_t get(int lsb, int width) const {
    uint64_t value = 0;
    for (int bit = 0; bit < width; ++bit) {
      int pos = lsb + bit;
      if ((words[pos / 32] >> (pos % 32)) & 1u) value |= 1ull << bit;
    }
    return value;
  }

  void set(int lsb, int width, uint64_t value) {
    for (int bit = 0; bit < width; ++bit) {
      int pos = lsb + bit;
      uint32_t mask = 1u << (pos % 32);
      if ((value >> bit) & 1ull) {
        words[pos / 32] |= mask;
      } else {
        words[pos / 32] &= ~mask;
      }
    }
  }

  void copy(int lsb, const Bits& from, int from_lsb, int width) {
    for (int bit = 0; bit < width; ++bit) set(lsb + bit, 1, from.get(from_lsb + bit, 1));
  }

  bool operator==(const Bits& other) const { return words == other.words; }
};

#endif
