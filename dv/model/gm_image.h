#pragma once
#include <array>
#include <cstdint>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <unordered_map>

namespace gm {

constexpr uint64_t kRamBase = 0x80000000ull;
constexpr uint64_t kRamSize = 2ull << 30;

class Image {
 public:
  bool load_elf(const std::string &path, std::string &error);

  bool in_ram(uint64_t address) const {
    return (address >= kRamBase && address < kRamBase + kRamSize) || memory_pages_.count(address >> 12);
  }
  // a page outside the RAM range that answers like RAM
  void add_memory(uint64_t page) { memory_pages_.insert(page); }
  uint8_t read8(uint64_t address) const;
  uint16_t read16(uint64_t address) const { return read8(address) | (read8(address + 1) << 8); }
  uint32_t read32(uint64_t address) const { return read16(address) | (uint32_t(read16(address + 2)) << 16); }
  uint64_t read64(uint64_t address) const { return read32(address) | (uint64_t(read32(address + 4)) << 32); }
  void write8(uint64_t address, uint8_t value);
  void write16(uint64_t address, uint16_t value) {
    write8(address, value & 0xff);
    write8(address + 1, value >> 8);
  }

  uint64_t entry() const { return entry_; }
  uint64_t symbol(const std::string &name) const;

 private:
  using Page = std::array<uint8_t, 4096>;
  std::unordered_map<uint64_t, std::unique_ptr<Page>> pages_;
  std::map<std::string, uint64_t> symbols_;
  std::set<uint64_t> memory_pages_;
  uint64_t entry_ = 0;
};

enum class Satp { bare = 0, sv39 = 8, sv48 = 9 };

struct Mode {
  unsigned priv = 3;
  uint64_t satp = 0;
  unsigned satp_mode() const { return unsigned(satp >> 60); }
  unsigned asid() const { return unsigned((satp >> 44) & 0xffff); }
  bool translated() const { return priv != 3 && satp_mode() != 0; }
  bool operator==(const Mode &other) const { return priv == other.priv && satp == other.satp; }
};

struct Walk {
  bool page_fault = false;
  bool access_fault = false;
  uint64_t ppn = 0;
  unsigned level = 0;
  uint64_t pte = 0;
};

Walk walk(const Image &image, uint64_t satp, uint64_t vpn);

struct Translation {
  bool ok = false;
  bool page_fault = false;
  bool access_fault = false;
  uint64_t physical = 0;
};

Translation translate(const Image &image, const Mode &mode, uint64_t virtual_address);

bool canonical(const Mode &mode, uint64_t virtual_address);

}  // namespace gm
