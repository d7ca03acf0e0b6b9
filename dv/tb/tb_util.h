// Testbench utilities

#ifndef TB_UTIL_H
#define TB_UTIL_H

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <memory>
#include <string>
#include <type_traits>
#include <unordered_map>
#include <vector>

#include "verilated.h"

// Bit fields of scalar ports
template <typename T, typename std::enable_if<std::is_integral<T>::value, int>::type = 0>
inline uint64_t get_field(const T &value, int lsb, int width) {
  uint64_t word = static_cast<uint64_t>(value) >> lsb;
  return width >= 64 ? word : (word & ((1ULL << width) - 1));
}

template <typename T, typename std::enable_if<std::is_integral<T>::value, int>::type = 0>
inline void set_field(T &value, int lsb, int width, uint64_t field) {
  uint64_t mask = width >= 64 ? ~0ULL : ((1ULL << width) - 1);
  uint64_t word = static_cast<uint64_t>(value);
  word = (word & ~(mask << lsb)) | ((field & mask) << lsb);
  value = static_cast<T>(word);
}

// Bit fields of wide ports
template <std::size_t N>
inline uint64_t get_field(const VlWide<N> &value, int lsb, int width) {
  uint64_t result = 0;
  for (int bit = 0; bit < width; bit++) {
    int pos = lsb + bit;
    if ((value[pos / 32] >> (pos % 32)) & 1U) result |= 1ULL << bit;
  }
  return result;
}

template <std::size_t N>
inline void set_field(VlWide<N> &value, int lsb, int width, uint64_t field) {
  for (int bit = 0; bit < width; bit++) {
    int pos = lsb + bit;
    uint32_t mask = 1U << (pos % 32);
    if ((field >> bit) & 1ULL) {
      value[pos / 32] |= mask;
    } else {
      value[pos / 32] &= ~mask;
    }
  }
}

// Byte lanes of wide ports
template <std::size_t N>
inline void get_bytes(const VlWide<N> &value, int byte_offset, uint8_t *bytes, int count) {
  for (int i = 0; i < count; i++) {
    int pos = byte_offset + i;
    bytes[i] = static_cast<uint8_t>(value[pos / 4] >> (8 * (pos % 4)));
  }
}

template <std::size_t N>
inline void set_bytes(VlWide<N> &value, int byte_offset, const uint8_t *bytes, int count) {
  for (int i = 0; i < count; i++) {
    int pos = byte_offset + i;
    uint32_t shift = 8 * (pos % 4);
    value[pos / 4] = (value[pos / 4] & ~(0xFFU << shift)) | (static_cast<uint32_t>(bytes[i]) << shift);
  }
}

// Sparse byte memory
class SparseMemory {
 public:
  static const uint64_t kPageBytes = 4096;

  uint8_t read(uint64_t addr) const {
    auto page = pages_.find(addr / kPageBytes);
    return page == pages_.end() ? 0 : page->second[addr % kPageBytes];
  }

  void write(uint64_t addr, uint8_t value) {
    auto &page = pages_[addr / kPageBytes];
    if (page.empty()) page.assign(kPageBytes, 0);
    page[addr % kPageBytes] = value;
  }

  uint64_t read_le(uint64_t addr, int bytes) const {
    uint64_t value = 0;
    for (int i = 0; i < bytes; i++) value |= static_cast<uint64_t>(read(addr + i)) << (8 * i);
    return value;
  }

  void write_le(uint64_t addr, int bytes, uint64_t value) {
    for (int i = 0; i < bytes; i++) write(addr + i, static_cast<uint8_t>(value >> (8 * i)));
  }

  bool load_image(const std::string &path, std::string &error);

 private:
  std::unordered_map<uint64_t, std::vector<uint8_t>> pages_;
};

// Minimal JSON value
struct JsonValue {
  enum Kind { kNull, kBool, kNumber, kString, kArray, kObject } kind = kNull;
  bool boolean = false;
  double number = 0.0;
  int64_t integer = 0;
  bool is_integer = false;
  std::string text;
  std::vector<JsonValue> items;
  std::map<std::string, JsonValue> members;

  bool has(const std::string &key) const { return kind == kObject && members.count(key) != 0; }
  const JsonValue &at(const std::string &key) const;
  int64_t as_int(int64_t fallback = 0) const;
  std::string as_string(const std::string &fallback = "") const;
};

bool parse_json_file(const std::string &path, JsonValue &root, std::string &error);

// Format a value as 0x-prefixed hexadecimal
inline std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof(text), "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

#endif
