// Mweru-SpMV reference model

#include "mw_ref_model.h"

#include <algorithm>
#include <cmath>
#include <cstring>
#include <fstream>
#include <map>
#include <type_traits>

// Sparse memory

uint8_t MwMem::read8(uint64_t addr) const {
  auto page = pages.find(addr / kPageBytes);
  return page == pages.end() ? 0 : page->second[addr % kPageBytes];
}

void MwMem::write8(uint64_t addr, uint8_t value) {
  auto &page = pages[addr / kPageBytes];
  if (page.empty()) page.assign(kPageBytes, 0);
  page[addr % kPageBytes] = value;
}

void MwMem::read(uint64_t addr, void *data, size_t size) const {
  auto *bytes = static_cast<uint8_t *>(data);
  for (size_t i = 0; i < size; i++) bytes[i] = read8(addr + i);
}

void MwMem::write(uint64_t addr, const void *data, size_t size) {
  const auto *bytes = static_cast<const uint8_t *>(data);
  for (size_t i = 0; i < size; i++) write8(addr + i, bytes[i]);
}

uint64_t MwMem::read_le(uint64_t addr, int bytes) const {
  uint64_t value = 0;
  for (int i = bytes - 1; i >= 0; i--) value = (value << 8) | read8(addr + i);
  return value;
}

void MwMem::write_le(uint64_t addr, uint64_t value, int bytes) {
  for (int i = 0; i < bytes; i++) write8(addr + i, static_cast<uint8_t>(value >> (8 * i)));
}

static int hex_digit(char c) {
  if (c >= '0' && c <= '9') return c - '0';
  if (c >= 'a' && c <= 'f') return c - 'a' + 10;
  if (c >= 'A' && c <= 'F') return c - 'A' + 10;
  return -1;
}

bool MwMem::load_img(const std::string &path, std::string *error) {
  std::ifstream file(path);
  if (!file) {
    if (error) *error = "cannot open " + path;
    return false;
  }
  std::string line;
  uint64_t addr = 0;
  int line_number = 0;
  while (std::getline(file, line)) {
    line_number++;
    while (!line.empty() && (line.back() == '\r' || line.back() == ' ' || line.back() == '\t')) line.pop_back();
    if (line.empty() || line[0] == '#') continue;
    if (line[0] == '@') {
      addr = std::stoull(line.substr(1), nullptr, 16);
      continue;
    }
    if (line.size() % 2) {
      if (error) *error = path + ":" + std::to_string(line_number) + ": odd number of hex digits";
      return false;
    }
    for (size_t i = 0; i < line.size(); i += 2) {
      int high = hex_digit(line[i]);
      int low = hex_digit(line[i + 1]);
      if (high < 0 || low < 0) {
        if (error) *error = path + ":" + std::to_string(line_number) + ": bad hex digit";
        return false;
      }
      write8(addr++, static_cast<uint8_t>(high * 16 + low));
    }
  }
  return true;
}

// Arithmetic in the job precision

namespace {

template <typename T>
struct FpTraits;

template <>
struct FpTraits<double> {
  using Bits = uint64_t;
  static constexpr Bits kNan = 0x7FF8000000000000ULL;
};

template <>
struct FpTraits<float> {
  using Bits = uint32_t;
  static constexpr Bits kNan = 0x7FC00000U;
};

// Replace every NaN result by the canonical quiet NaN, because the host keeps payloads
template <typename T>
T canonical(T value) {
  if (std::isnan(value)) {
    typename FpTraits<T>::Bits bits = FpTraits<T>::kNan;
    std::memcpy(&value, &bits, sizeof value);
  }
  return value;
}

template <typename T>
T fp_add(T a, T b) {
  return canonical<T>(a + b);
}

template <typename T>
T fp_mul(T a, T b) {
  return canonical<T>(a * b);
}

template <typename T>
T load(const MwMem &mem, uint64_t addr) {
  typename FpTraits<T>::Bits bits = static_cast<typename FpTraits<T>::Bits>(mem.read_le(addr, sizeof(T)));
  T value;
  std::memcpy(&value, &bits, sizeof value);
  return value;
}

template <typename T>
void store(MwMem &mem, uint64_t addr, T value) {
  typename FpTraits<T>::Bits bits;
  std::memcpy(&bits, &value, sizeof bits);
  mem.write_le(addr, bits, sizeof(T));
}

// Eight slots and the fixed reduction tree of a segment
template <typename T>
struct Segment {
  bool open = false;
  uint64_t row = 0;
  uint64_t first = 0;
  uint64_t count = 0;
  T slot[8] = {};

  void start(uint64_t segment_row, uint64_t global_order) {
    open = true;
    row = segment_row;
    first = global_order;
    count = 0;
  }

  void add(T product) {
    int k = static_cast<int>(count % 8);
    slot[k] = count < 8 ? product : fp_add<T>(slot[k], product);
    count++;
  }

  T sum() const {
    bool present[8];
    T value[8];
    for (int k = 0; k < 8; k++) {
      present[k] = static_cast<uint64_t>(k) < count;
      value[k] = slot[k];
    }
    for (int width = 8; width > 1; width /= 2) {
      for (int k = 0; k < width / 2; k++) {
        bool left = present[2 * k];
        bool right = present[2 * k + 1];
        if (left && right) {
          value[k] = fp_add<T>(value[2 * k], value[2 * k + 1]);
        } else if (right) {
          value[k] = value[2 * k + 1];
        } else {
          value[k] = value[2 * k];
        }
        present[k] = left || right;
      }
    }
    return value[0];
  }
};

template <typename T>
struct SegmentSum {
  uint64_t first;
  uint64_t row;
  T sum;
};

struct Descriptor {
  uint32_t control;
  uint32_t tag;
  uint32_t m;
  uint32_t n;
  uint32_t h;
  uint32_t w;
  uint64_t alpha;
  uint64_t beta;
  uint64_t x_addr;
  uint64_t y_addr;
  uint64_t lane_table;
  uint64_t tile_table;
};

constexpr uint64_t kAddrLimit = 1ULL << 48;
constexpr uint32_t kBlock = MW_SE_BLOCK_MAX;

bool address_ok(uint64_t addr) { return addr % 32 == 0 && addr < kAddrLimit; }

bool descriptor_ok(const Descriptor &desc, int lanes, int tile_entries) {
  bool b32 = (desc.control & MW_DESC_PREC_B32) != 0;
  uint64_t size = b32 ? 4 : 8;
  auto dim_ok = [](uint32_t value) { return value != 0 && value < (1U << 31); };
  auto tile_ok = [tile_entries](uint32_t value) {
    return value != 0 && value % 32 == 0 && value <= static_cast<uint32_t>(tile_entries);
  };
  if ((desc.control & MW_DESC_OPCODE_MASK) != MW_OPCODE_SPMV) return false;
  if ((desc.control & MW_DESC_LANES_MASK) != MW_DESC_LANES(lanes)) return false;
  if (!dim_ok(desc.m) || !dim_ok(desc.n)) return false;
  if (!tile_ok(desc.h) || !tile_ok(desc.w)) return false;
  for (uint64_t addr : {desc.x_addr, desc.y_addr, desc.lane_table, desc.tile_table})
    if (!address_ok(addr)) return false;
  if (desc.y_addr + size * desc.m > kAddrLimit) return false;
  if (desc.x_addr + size * desc.n > kAddrLimit) return false;
  return true;
}

struct LaneStreams {
  uint64_t value_addr;
  uint64_t index_addr;
  uint64_t structure_addr;
  uint64_t value_pos = 0;
  uint64_t structure_pos = 0;
};

template <typename T>
MwJobResult run_job(MwMem &mem, const Descriptor &desc, int lanes, MwJobResult result,
                    std::vector<MwProduct> *products) {
  const uint64_t size = sizeof(T);
  const bool block_format = (desc.control & MW_DESC_FMT_BLOCK) != 0;

  // Scalars sit in the low bits of their fields
  T alpha;
  T beta;
  typename FpTraits<T>::Bits bits = static_cast<typename FpTraits<T>::Bits>(desc.alpha);
  std::memcpy(&alpha, &bits, sizeof alpha);
  bits = static_cast<typename FpTraits<T>::Bits>(desc.beta);
  std::memcpy(&beta, &bits, sizeof beta);
  const bool read_old = beta != T(0);

  // Lane table
  std::vector<LaneStreams> streams(lanes);
  for (int lane = 0; lane < lanes; lane++) {
    uint64_t entry = desc.lane_table + static_cast<uint64_t>(MW_LT_ENTRY_BYTES) * lane;
    streams[lane].value_addr = mem.read_le(entry + MW_LT_VALUES, 8);
    streams[lane].index_addr = mem.read_le(entry + MW_LT_INDICES, 8);
    streams[lane].structure_addr = mem.read_le(entry + MW_LT_STRUCTURE, 8);
    for (uint64_t addr : {streams[lane].value_addr, streams[lane].index_addr, streams[lane].structure_addr}) {
      if (!address_ok(addr)) {
        result.status = MW_ST_DESC_INVALID;
        return result;
      }
    }
  }

  auto fail = [&result](uint8_t status) {
    result.status = status;
    result.y_bytes = 0;
    return result;
  };

  const uint64_t row_tiles = (desc.m + desc.h - 1ULL) / desc.h;
  const uint64_t column_tiles = (desc.n + desc.w - 1ULL) / desc.w;
  uint64_t tile = 0;
  std::vector<uint32_t> tile_nnz(lanes);
  std::vector<uint32_t> tile_entries(lanes);
  std::vector<uint64_t> finish(lanes);
  std::vector<uint32_t> taken(lanes);
  std::vector<uint32_t> consumed(lanes);
  std::vector<Segment<T>> open(lanes);

  for (uint64_t row_tile = 0; row_tile < row_tiles; row_tile++) {
    const uint64_t row_start = row_tile * desc.h;
    const uint64_t tile_rows = std::min<uint64_t>(desc.m, row_start + desc.h) - row_start;
    std::vector<T> row_sum(tile_rows, T(0));
    std::vector<bool> row_has(tile_rows, false);

    for (uint64_t column_tile = 0; column_tile < column_tiles; column_tile++, tile++) {
      const uint64_t column_start = column_tile * desc.w;
      const uint64_t width = std::min<uint64_t>(desc.n, column_start + desc.w) - column_start;

      // Tile table entry
      uint64_t entry_addr = desc.tile_table + static_cast<uint64_t>(MW_TT_WORD_BYTES) * lanes * tile;
      for (int lane = 0; lane < lanes; lane++) {
        uint64_t word = mem.read_le(entry_addr + static_cast<uint64_t>(MW_TT_WORD_BYTES) * lane, 8);
        tile_nnz[lane] = MW_TT_NNZ(word);
        tile_entries[lane] = MW_TT_ENTRIES(word);
        finish[lane] = 0;
        taken[lane] = 0;
        consumed[lane] = 0;
        open[lane].open = false;
      }

      // Replay the dealing rule
      std::vector<SegmentSum<T>> segments;
      auto close = [&segments](Segment<T> &segment) {
        if (segment.open && segment.count) segments.push_back({segment.first, segment.row, segment.sum()});
        segment.open = false;
      };
      uint64_t rows_started = 0;
      uint64_t global_order = 0;
      bool previous_full = false;
      while (true) {
        int lane = -1;
        for (int candidate = 0; candidate < lanes; candidate++) {
          if (taken[candidate] == tile_entries[candidate]) continue;
          if (lane < 0 || finish[candidate] < finish[lane]) lane = candidate;
        }
        if (lane < 0) break;
        LaneStreams &stream = streams[lane];
        uint16_t word = static_cast<uint16_t>(
            mem.read_le(stream.structure_addr + 2 * (stream.structure_pos + taken[lane]), 2));
        taken[lane]++;

        // Empty run
        if (MW_SE_IS_RUN(word)) {
          uint64_t count = MW_SE_RUN_ROWS(word);
          if (count == 0 || rows_started + count > tile_rows) return fail(MW_ST_LENGTH_MISMATCH);
          close(open[lane]);
          rows_started += count;
          previous_full = false;
          global_order++;
          continue;
        }

        // Row start or block continuation
        uint32_t length = MW_SE_LENGTH(word);
        bool continuation = (word & MW_SE_CONT) != 0;
        uint64_t row;
        if (continuation) {
          if (!block_format || length == 0 || length > kBlock || !previous_full || rows_started == 0)
            return fail(MW_ST_LENGTH_MISMATCH);
          row = row_start + rows_started - 1;
        } else {
          if (rows_started + 1 > tile_rows) return fail(MW_ST_LENGTH_MISMATCH);
          row = row_start + rows_started;
          rows_started++;
        }
        if (length > width || (block_format && length > kBlock)) return fail(MW_ST_LENGTH_MISMATCH);
        if (static_cast<uint64_t>(consumed[lane]) + length > tile_nnz[lane]) return fail(MW_ST_LENGTH_MISMATCH);
        previous_full = block_format && length == kBlock;

        // Segments follow the row within one lane
        if (!(open[lane].open && open[lane].row == row && continuation)) {
          close(open[lane]);
          if (length) open[lane].start(row, global_order);
        }

        // Products
        for (uint32_t k = 0; k < length; k++) {
          uint64_t position = stream.value_pos + consumed[lane];
          uint64_t column = mem.read_le(stream.index_addr + 2 * position, 2);
          if (column >= width) {
            result.unit = static_cast<uint8_t>(lane);
            result.detail = tile;
            return fail(MW_ST_COLUMN_RANGE);
          }
          T a = load<T>(mem, stream.value_addr + size * position);
          if (products != nullptr)
            products->push_back({row, column_start + column, mem.read_le(stream.value_addr + size * position, size)});
          T x = load<T>(mem, desc.x_addr + size * (column_start + column));
          open[lane].add(fp_mul<T>(a, x));
          consumed[lane]++;
          result.nnz++;
        }
        finish[lane] += length;
        global_order++;
      }

      // Tile end checks
      if (rows_started != tile_rows) return fail(MW_ST_LENGTH_MISMATCH);
      for (int lane = 0; lane < lanes; lane++) {
        if (consumed[lane] != tile_nnz[lane]) return fail(MW_ST_LENGTH_MISMATCH);
        close(open[lane]);
        streams[lane].value_pos += tile_nnz[lane];
        streams[lane].structure_pos += tile_entries[lane];
      }

      // Tile sums in global order, then the row sums in column tile order
      std::stable_sort(segments.begin(), segments.end(),
                       [](const SegmentSum<T> &a, const SegmentSum<T> &b) { return a.first < b.first; });
      std::map<uint64_t, T> tile_sum;
      for (const auto &segment : segments) {
        auto found = tile_sum.find(segment.row);
        if (found == tile_sum.end()) {
          tile_sum.emplace(segment.row, segment.sum);
        } else {
          found->second = fp_add<T>(found->second, segment.sum);
        }
      }
      for (const auto &[row, sum] : tile_sum) {
        uint64_t offset = row - row_start;
        row_sum[offset] = row_has[offset] ? fp_add<T>(row_sum[offset], sum) : sum;
        row_has[offset] = true;
      }
    }

    // Scale and write the row tile
    for (uint64_t offset = 0; offset < tile_rows; offset++) {
      uint64_t addr = desc.y_addr + size * (row_start + offset);
      T value = fp_mul<T>(alpha, row_has[offset] ? row_sum[offset] : T(0));
      if (read_old) value = fp_add<T>(value, fp_mul<T>(beta, load<T>(mem, addr)));
      store<T>(mem, addr, value);
    }
  }
  result.status = MW_ST_OK;
  result.y_bytes = size * desc.m;
  return result;
}

}  // namespace

MwJobResult mw_ref_run_job(MwMem &mem, uint64_t desc_addr, int lanes, int tile_entries,
                           std::vector<MwProduct> *products) {
  Descriptor desc;
  desc.control = static_cast<uint32_t>(mem.read_le(desc_addr + MW_DESC_CTRL, 4));
  desc.tag = static_cast<uint32_t>(mem.read_le(desc_addr + MW_DESC_TAG, 4));
  desc.m = static_cast<uint32_t>(mem.read_le(desc_addr + MW_DESC_M, 4));
  desc.n = static_cast<uint32_t>(mem.read_le(desc_addr + MW_DESC_N, 4));
  desc.h = static_cast<uint32_t>(mem.read_le(desc_addr + MW_DESC_H, 4));
  desc.w = static_cast<uint32_t>(mem.read_le(desc_addr + MW_DESC_W, 4));
  desc.alpha = mem.read_le(desc_addr + MW_DESC_ALPHA, 8);
  desc.beta = mem.read_le(desc_addr + MW_DESC_BETA, 8);
  desc.x_addr = mem.read_le(desc_addr + MW_DESC_X_ADDR, 8);
  desc.y_addr = mem.read_le(desc_addr + MW_DESC_Y_ADDR, 8);
  desc.lane_table = mem.read_le(desc_addr + MW_DESC_LANE_TABLE, 8);
  desc.tile_table = mem.read_le(desc_addr + MW_DESC_TILE_TABLE, 8);

  MwJobResult result{};
  result.b32 = (desc.control & MW_DESC_PREC_B32) != 0;
  result.m = desc.m;
  result.y_addr = desc.y_addr;
  if (!descriptor_ok(desc, lanes, tile_entries)) {
    result.status = MW_ST_DESC_INVALID;
    return result;
  }
  if (result.b32) return run_job<float>(mem, desc, lanes, result, products);
  return run_job<double>(mem, desc, lanes, result, products);
}
