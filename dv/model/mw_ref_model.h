// Mweru-SpMV reference model

#ifndef MW_REF_MODEL_H
#define MW_REF_MODEL_H

#include <cstddef>
#include <cstdint>
#include <string>
#include <unordered_map>
#include <vector>

#include "mw_spmv_regs.h"

// Sparse byte memory, unwritten bytes read as zero
struct MwMem {
  static constexpr uint64_t kPageBytes = 4096;

  std::unordered_map<uint64_t, std::vector<uint8_t>> pages;

  uint8_t read8(uint64_t addr) const;
  void write8(uint64_t addr, uint8_t value);
  void read(uint64_t addr, void *data, size_t size) const;
  void write(uint64_t addr, const void *data, size_t size);
  uint64_t read_le(uint64_t addr, int bytes) const;
  void write_le(uint64_t addr, uint64_t value, int bytes);

  // Load a text image: '#' comments, '@<hex>' address lines, hex byte lines
  bool load_img(const std::string &path, std::string *error = nullptr);
};

struct MwJobResult {
  uint8_t status;
  uint64_t nnz;      // products formed
  uint64_t y_addr;   // y region written when status is OK
  uint64_t y_bytes;  // 0 for a job that failed
  uint32_t m;
  bool b32;
  // Record unit and detail of a COLUMN_RANGE job: the lane and the tile in walk order
  uint8_t unit;
  uint64_t detail;
};

// One product as the model formed it: y row, column of x and the raw bits of the value
struct MwProduct {
  uint64_t row;
  uint64_t column;
  uint64_t value_bits;
};

MwJobResult mw_ref_run_job(MwMem &mem, uint64_t desc_addr, int lanes, int tile_entries,
                           std::vector<MwProduct> *products = nullptr);

#endif  // MW_REF_MODEL_H
