#include "gm_image.h"

#include <cstring>
#include <fstream>
#include <vector>

namespace gm {

uint8_t Image::read8(uint64_t address) const {
  auto found = pages_.find(address >> 12);
  if (found == pages_.end()) return 0;
  return (*found->second)[address & 0xfff];
}

void Image::write8(uint64_t address, uint8_t value) {
  auto &page = pages_[address >> 12];
  if (!page) {
    page = std::make_unique<Page>();
    page->fill(0);
  }
  (*page)[address & 0xfff] = value;
}

uint64_t Image::symbol(const std::string &name) const {
  auto found = symbols_.find(name);
  return found == symbols_.end() ? 0 : found->second;
}

template <typename T>
static T take(const std::vector<uint8_t> &data, size_t offset) {
  T value;
  std::memcpy(&value, data.data() + offset, sizeof(T));
  return value;
}

bool Image::load_elf(const std::string &path, std::string &error) {
  std::ifstream file(path, std::ios::binary);
  if (!file) {
    error = "cannot open " + path;
    return false;
  }
  std::vector<uint8_t> data((std::istreambuf_iterator<char>(file)), std::istreambuf_iterator<char>());
  if (data.size() < 64 || std::memcmp(data.data(), "\x7f" "ELF", 4) != 0 || data[4] != 2) {
    error = path + " is not a 64-bit ELF file";
    return false;
  }
  entry_ = take<uint64_t>(data, 24);
  uint64_t program_offset = take<uint64_t>(data, 32);
  uint64_t section_offset = take<uint64_t>(data, 40);
  uint16_t program_size = take<uint16_t>(data, 54);
  uint16_t program_count = take<uint16_t>(data, 56);
  uint16_t section_size = take<uint16_t>(data, 58);
  uint16_t section_count = take<uint16_t>(data, 60);

  for (unsigned i = 0; i < program_count; i++) {
    size_t header = program_offset + i * program_size;
    if (take<uint32_t>(data, header) != 1) continue;
    uint64_t offset = take<uint64_t>(data, header + 8);
    uint64_t physical = take<uint64_t>(data, header + 24);
    uint64_t file_size = take<uint64_t>(data, header + 32);
    uint64_t memory_size = take<uint64_t>(data, header + 40);
    for (uint64_t byte = 0; byte < memory_size; byte++)
      write8(physical + byte, byte < file_size ? data[offset + byte] : 0);
  }

  // symbols
  for (unsigned i = 0; i < section_count; i++) {
    size_t header = section_offset + i * section_size;
    if (take<uint32_t>(data, header + 4) != 2) continue;
    uint64_t offset = take<uint64_t>(data, header + 24);
    uint64_t size = take<uint64_t>(data, header + 32);
    uint32_t link = take<uint32_t>(data, header + 40);
    size_t strings = take<uint64_t>(data, section_offset + link * section_size + 24);
    for (uint64_t entry = offset; entry + 24 <= offset + size; entry += 24) {
      uint32_t name = take<uint32_t>(data, entry);
      uint64_t value = take<uint64_t>(data, entry + 8);
      if (name) symbols_[reinterpret_cast<const char *>(data.data() + strings + name)] = value;
    }
  }
  return true;
}

Walk walk(const Image &image, uint64_t satp, uint64_t vpn) {
  Walk result;
  unsigned levels = (satp >> 60) == 9 ? 4 : 3;
  uint64_t table = (satp & ((1ull << 44) - 1)) << 12;
  for (int level = levels - 1; level >= 0; level--) {
    uint64_t index = (vpn >> (9 * level)) & 0x1ff;
    uint64_t address = table + index * 8;
    if (!image.in_ram(address)) {
      result.access_fault = true;
      return result;
    }
    uint64_t pte = image.read64(address);
    bool valid = pte & 1;
    bool readable = pte & 2;
    bool writable = pte & 4;
    bool executable = pte & 8;
    if (!valid || (!readable && writable) || (pte >> 54) != 0) {
      result.page_fault = true;
      return result;
    }
    uint64_t ppn = (pte >> 10) & ((1ull << 44) - 1);
    if (readable || executable) {
      if (ppn & ((1ull << (9 * level)) - 1)) {
        result.page_fault = true;
        return result;
      }
      result.ppn = ppn;
      result.level = level;
      result.pte = pte;
      return result;
    }
    if (level == 0) {
      result.page_fault = true;
      return result;
    }
    table = ppn << 12;
  }
  result.page_fault = true;
  return result;
}

bool canonical(const Mode &mode, uint64_t virtual_address) {
  if (!mode.translated()) return (virtual_address >> 56) == 0;
  unsigned bits = mode.satp_mode() == 9 ? 48 : 39;
  int64_t shifted = static_cast<int64_t>(virtual_address << (64 - bits)) >> (64 - bits);
  return static_cast<uint64_t>(shifted) == virtual_address;
}

Translation translate(const Image &image, const Mode &mode, uint64_t virtual_address) {
  Translation result;
  if (!canonical(mode, virtual_address)) {
    if (mode.translated())
      result.page_fault = true;
    else
      result.access_fault = true;
    return result;
  }
  if (!mode.translated()) {
    result.ok = true;
    result.physical = virtual_address;
    return result;
  }
  uint64_t vpn = (virtual_address >> 12) & ((1ull << 36) - 1);
  Walk leaf = walk(image, mode.satp, vpn);
  if (leaf.page_fault || leaf.access_fault) {
    result.page_fault = leaf.page_fault;
    result.access_fault = leaf.access_fault;
    return result;
  }
  bool executable = leaf.pte & 8;
  bool user = leaf.pte & 16;
  bool accessed = leaf.pte & 64;
  if (!executable || !accessed || (mode.priv == 0 && !user) || (mode.priv == 1 && user)) {
    result.page_fault = true;
    return result;
  }
  uint64_t page_mask = (1ull << (12 + 9 * leaf.level)) - 1;
  result.ok = true;
  result.physical = ((leaf.ppn << 12) & ~page_mask) | (virtual_address & page_mask);
  return result;
}

}  // namespace gm
