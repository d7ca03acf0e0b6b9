// Reference model driver

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>
#include <vector>

#include "mw_ref_model.h"

static void usage() {
  std::fprintf(stderr,
               "usage: mw_ref_main --build large|small --img FILE --out FILE [--products FILE] [--records FILE] "
               "DESC_ADDR...\n");
  std::exit(2);
}

int main(int argc, char **argv) {
  std::string build;
  std::string img;
  std::string out;
  std::string products_path;
  std::string records_path;
  std::vector<uint64_t> jobs;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if ((arg == "--build" || arg == "--img" || arg == "--out" || arg == "--products" || arg == "--records") &&
        i + 1 < argc) {
      std::string value = argv[++i];
      if (arg == "--products") products_path = value;
      if (arg == "--records") records_path = value;
      if (arg == "--build") build = value;
      if (arg == "--img") img = value;
      if (arg == "--out") out = value;
    } else if (!arg.empty() && arg[0] != '-') {
      jobs.push_back(std::strtoull(arg.c_str(), nullptr, 0));
    } else {
      usage();
    }
  }
  if (img.empty() || out.empty() || jobs.empty()) usage();
  int lanes;
  int tile_entries;
  if (build == "large") {
    lanes = 16;
    tile_entries = 16384;
  } else if (build == "small") {
    lanes = 4;
    tile_entries = 4096;
  } else {
    usage();
  }

  // Load the image
  MwMem mem;
  std::string error;
  if (!mem.load_img(img, &error)) {
    std::fprintf(stderr, "mw_ref_main: %s\n", error.c_str());
    return 1;
  }
  FILE *dump = std::fopen(out.c_str(), "wb");
  if (!dump) {
    std::fprintf(stderr, "mw_ref_main: cannot write %s\n", out.c_str());
    return 1;
  }

  FILE *products_file = nullptr;
  if (!products_path.empty()) {
    products_file = std::fopen(products_path.c_str(), "w");
    if (!products_file) {
      std::fprintf(stderr, "mw_ref_main: cannot write %s\n", products_path.c_str());
      return 1;
    }
  }

  FILE *records_file = nullptr;
  if (!records_path.empty()) {
    records_file = std::fopen(records_path.c_str(), "w");
    if (!records_file) {
      std::fprintf(stderr, "mw_ref_main: cannot write %s\n", records_path.c_str());
      return 1;
    }
  }

  // Run the jobs in ring order and dump each y region
  for (size_t index = 0; index < jobs.size(); index++) {
    std::vector<MwProduct> products;
    MwJobResult result = mw_ref_run_job(mem, jobs[index], lanes, tile_entries, products_file ? &products : nullptr);

    // List every product as job, row, column and value bits
    if (products_file) {
      for (const auto &product : products)
        std::fprintf(products_file, "%zu %llu %llu %llx\n", index, static_cast<unsigned long long>(product.row),
                     static_cast<unsigned long long>(product.column),
                     static_cast<unsigned long long>(product.value_bits));
    }

    // List every job's status, unit and detail
    if (records_file)
      std::fprintf(records_file, "%zu %u %u %llu\n", index, result.status, result.unit,
                   static_cast<unsigned long long>(result.detail));

    uint32_t count = result.status == MW_ST_OK ? result.m : 0;
    uint8_t header[32] = {};
    std::memcpy(header, "MWY1", 4);
    uint32_t job = static_cast<uint32_t>(index);
    std::memcpy(header + 4, &job, 4);
    header[8] = result.status;
    header[9] = result.b32 ? 1 : 0;
    std::memcpy(header + 12, &count, 4);
    std::memcpy(header + 16, &result.y_addr, 8);
    std::memcpy(header + 24, &result.nnz, 8);
    std::fwrite(header, 1, sizeof header, dump);
    std::vector<uint8_t> y(static_cast<size_t>(count) * (result.b32 ? 4 : 8));
    mem.read(result.y_addr, y.data(), y.size());
    std::fwrite(y.data(), 1, y.size(), dump);
    std::printf("[model] job %zu at 0x%llx: status 0x%02x, unit %u, detail 0x%llx, %llu products, %u rows\n", index,
                static_cast<unsigned long long>(jobs[index]), result.status, result.unit,
                static_cast<unsigned long long>(result.detail), static_cast<unsigned long long>(result.nnz), count);
  }
  std::fclose(dump);
  if (products_file) std::fclose(products_file);
  if (records_file) std::fclose(records_file);
  return 0;
}
