#pragma once
#include <cstdint>
#include <string>
#include <type_traits>

#include "verilated.h"
#include "verilated_vpi.h"

namespace gm {

template <typename T>
inline uint64_t get_bits(const T &value, unsigned low, unsigned width) {
  static_assert(std::is_integral<T>::value, "packed port");
  uint64_t word = static_cast<uint64_t>(value) >> low;
  return width >= 64 ? word : word & ((1ull << width) - 1);
}

template <std::size_t N>
inline uint64_t get_bits(const VlWide<N> &value, unsigned low, unsigned width) {
  uint64_t result = 0;
  for (unsigned bit = 0; bit < width; bit++) {
    unsigned index = low + bit;
    if ((value[index / 32] >> (index % 32)) & 1) result |= 1ull << bit;
  }
  return result;
}

template <typename T>
inline void set_bits(T &target, unsigned low, unsigned width, uint64_t value) {
  static_assert(std::is_integral<T>::value, "packed port");
  uint64_t mask = (width >= 64 ? ~0ull : ((1ull << width) - 1)) << low;
  uint64_t current = static_cast<uint64_t>(target);
  target = static_cast<T>((current & ~mask) | ((value << low) & mask));
}

template <std::size_t N>
inline void set_bits(VlWide<N> &target, unsigned low, unsigned width, uint64_t value) {
  for (unsigned bit = 0; bit < width; bit++) {
    unsigned index = low + bit;
    uint32_t mask = 1u << (index % 32);
    if ((value >> bit) & 1)
      target[index / 32] |= mask;
    else
      target[index / 32] &= ~mask;
  }
}

// internal wire read through VPI, reported when missing
class Probe {
 public:
  Probe() = default;
  explicit Probe(const std::string &path) : path_(path) {
    handle_ = vpi_handle_by_name(const_cast<PLI_BYTE8 *>(path.c_str()), nullptr);
    if (handle_) width_ = vpi_get(vpiSize, handle_);
  }
  bool found() const { return handle_ != nullptr; }
  const std::string &path() const { return path_; }
  unsigned width() const { return width_; }

  uint64_t read() const {
    if (!handle_) return 0;
    s_vpi_value value;
    value.format = vpiVectorVal;
    vpi_get_value(handle_, &value);
    uint64_t low = value.value.vector[0].aval;
    uint64_t high = width_ > 32 ? uint64_t(value.value.vector[1].aval) : 0;
    uint64_t result = (high << 32) | uint32_t(low);
    return width_ >= 64 ? result : result & ((1ull << width_) - 1);
  }

 private:
  std::string path_;
  vpiHandle handle_ = nullptr;
  unsigned width_ = 0;
};

}  // namespace gm
