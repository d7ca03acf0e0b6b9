// Mweru-SpMV reference model

#ifndef MW_REF_MODEL_H
#define MW_REF_MODEL_H

#include <cstddef>
#include <cstdint>
#include <string>
#include <unordered_map>
#include <vector>

// Status codes of the completion record
enum MwStatus : uint8_t {
  MW_ST_OK = 0x00,
  MW_ST_DESC_INVALID = 0x01,
  MW_ST_READ_ERROR = 0x02,
  MW_ST_WRITE_ERROR = 0x03,
  MW_ST_COLUMN_RANGE = 0x04,
  MW_ST_LENGTH_MISMATCH = 0x05,
  MW_ST_ECC_ERROR = 0x06,
  MW_ST_TIMEOUT = 0x07,
  MW_ST_PRIOR_WRITE_ERROR = 0x08,
};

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
