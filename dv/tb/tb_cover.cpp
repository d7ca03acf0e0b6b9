// Functional coverage bins and coverage data files

#include "tb_cover.h"

#include <unistd.h>

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <set>
#include <string>

#include "tb_case.h"
#include "tb_sim.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace {

const int kLanes = Sim::kLanes;
const int kTile = Sim::kTileEntries;
const uint32_t kGatedIdle = 64;

// Byte offset of a lane's word in the tile table
uint64_t tile_word(uint64_t tile, int lane) {
  return (tile * kLanes + static_cast<uint64_t>(lane)) * MW_TT_WORD_BYTES;
}

struct StatusName {
  unsigned code;
  const char *name;
};

const StatusName kErrorNames[] = {
    {MW_ST_DESC_INVALID, "DESC_INVALID"},
    {MW_ST_READ_ERROR, "READ_ERROR"},
    {MW_ST_WRITE_ERROR, "WRITE_ERROR"},
    {MW_ST_COLUMN_RANGE, "COLUMN_RANGE"},
    {MW_ST_LENGTH_MISMATCH, "LENGTH_MISMATCH"},
    {MW_ST_ECC_ERROR, "ECC_ERROR"},
    {MW_ST_TIMEOUT, "TIMEOUT"},
    {MW_ST_PRIOR_WRITE_ERROR, "PRIOR_WRITE_ERROR"},
};

const char *error_name(int status) {
  for (const auto &entry : kErrorNames) {
    if (static_cast<int>(entry.code) == status) return entry.name;
  }
  return nullptr;
}

const char *const kPhases[] = {"before the first nonzero", "mid-job", "during writeback"};
const char *const kClients[] = {"descriptor", "lane table", "tile table", "value", "index", "structure", "x", "y_old"};
const char *const kSumClasses[] = {"NaN", "infinity", "inf - inf", "sum to zero", "subnormal", "overflow"};

enum Client { kDescriptor, kLaneTable, kTileTable, kValue, kIndex, kStructure, kX, kY };

// Bin names in print order and their counts, never freed so that exit handlers can read them
struct Bins {
  std::vector<std::string> names;
  std::map<std::string, size_t> index;
  std::vector<uint32_t> counts;
};

Bins &bins() {
  static Bins *table = nullptr;
  if (table != nullptr) return *table;
  table = new Bins;
  auto add = [](const std::string &name) {
    table->index[name] = table->names.size();
    table->names.push_back(name);
  };

  // Job kinds
  for (const char *build : {"large", "small"})
    for (const char *prec : {"b64", "b32"})
      for (const char *fmt : {"row", "block"}) add(std::string("job ") + build + " " + prec + " " + fmt);

  // Tile shapes and bank sleep
  for (const char *shape : {"one column tile", "several column tiles with W above half the tile",
                            "buffer halves", "several row tiles", "narrow tile with SLEEP_EN"})
    add(std::string("tile ") + shape);
  add("SLEEP_EN on");
  add("SLEEP_EN off");

  // Row classes
  for (const char *row : {"zero-length", "single nonzero", "one block", "several blocks", "every lane",
                          "several column tiles", "empty run", "back-to-back single nonzero"})
    add(std::string("row ") + row);

  // Special values where they meet
  for (const char *special : {"NaN", "infinity", "zero times infinity", "subnormal", "overflow"})
    add(std::string("multiplier ") + special);
  for (const char *unit : {"accumulator", "combiner"})
    for (const char *special : kSumClasses) add(std::string(unit) + " " + special);

  // Record status by format and by the point the error meets the job
  for (const auto &error : kErrorNames)
    for (const char *fmt : {"row", "block"})
      for (const char *phase : kPhases) add(std::string("error ") + error.name + " " + fmt + " " + phase);

  // Error responses per client
  for (const char *client : kClients)
    for (const char *resp : {"SLVERR", "DECERR"}) add(std::string("read ") + client + " " + resp);
  add("write y SLVERR");
  add("write y DECERR");

  // SECDED injections
  for (const char *kind : {"single", "double"}) {
    for (int replica = 0; replica < 2; replica++) add(std::string("ecc x ") + kind + " replica " + std::to_string(replica));
    add(std::string("ecc y ") + kind + " partial sum between column tiles");
    add(std::string("ecc y ") + kind + " word during writeback");
  }

  // Q-channel and reset
  add("qchannel accept");
  add("qchannel deny");
  add("qchannel request while gated");
  add("reset in mid-job");
  add("reset while idle");

  table->counts.assign(table->names.size(), 0);
  return *table;
}

void hit(const std::string &name) {
  auto found = bins().index.find(name);
  if (found == bins().index.end()) {
    std::fprintf(stderr, "tb_cover: no bin named '%s'\n", name.c_str());
    std::abort();
  }
  bins().counts[found->second]++;
}

// Static view of one job, taken from the image before it runs
struct JobView {
  uint32_t tag = 0;
  bool block = false;
  bool b32 = false;
  bool several_column_tiles = false;
  bool narrow = false;
  bool halves = false;
  uint32_t width = 1;
  std::set<std::string> bins;
  std::map<uint32_t, std::set<int>> column_lanes;

  // Progress seen at the ports
  bool started = false;
  bool recorded = false;
  bool sleep = false;
  uint64_t first_value = 0;
  uint64_t first_write = 0;
  uint64_t last_address = 0;
  uint64_t error_cycle = 0;
};

struct Region {
  uint64_t end;
  size_t job;
  Client client;
};

struct CaseView {
  bool loaded = false;
  uint64_t cring_base = 0;
  uint64_t cring_end = 0;
  std::vector<JobView> jobs;
  std::map<uint64_t, Region> regions;
};

CaseView current;
bool sleep_enable = false;
uint32_t ecc_entry = 0;
uint32_t ecc_pending = 0;
uint32_t ecc_pending_entry = 0;
bool previous_rst_n = false;
bool previous_qreq_n = true;
bool previous_accept = false;
bool previous_deny = false;
bool previous_busy = false;
uint64_t last_busy = 0;

void add_region(uint64_t start, uint64_t bytes, size_t job, Client client) {
  if (bytes == 0) return;
  uint64_t end = (start + bytes + 31) & ~static_cast<uint64_t>(31);
  current.regions[start] = Region{end, job, client};
}

const Region *find_region(uint64_t addr) {
  auto found = current.regions.upper_bound(addr);
  if (found == current.regions.begin()) return nullptr;
  --found;
  return addr < found->second.end ? &found->second : nullptr;
}

template <typename T>
bool subnormal(T value) {
  return std::fpclassify(value) == FP_SUBNORMAL;
}

// Add two partial sums and name what met in the adder
template <typename T>
T add_and_classify(T a, T b, const std::string &unit, std::set<std::string> &found) {
  T sum = a + b;
  if (std::isnan(a) || std::isnan(b)) {
    found.insert(unit + " NaN");
  } else if (std::isinf(a) && std::isinf(b) && std::signbit(a) != std::signbit(b)) {
    found.insert(unit + " inf - inf");
  } else if (std::isinf(a) || std::isinf(b)) {
    found.insert(unit + " infinity");
  } else if (std::isinf(sum)) {
    found.insert(unit + " overflow");
  } else if (sum == 0 && (a != 0 || b != 0)) {
    found.insert(unit + " sum to zero");
  } else if (subnormal(sum)) {
    found.insert(unit + " subnormal");
  }
  return sum;
}

template <typename T>
T multiply_and_classify(T a, T b, std::set<std::string> &found) {
  T product = a * b;
  if (std::isnan(a) || std::isnan(b)) {
    found.insert("multiplier NaN");
  } else if ((std::isinf(a) && b == 0) || (std::isinf(b) && a == 0)) {
    found.insert("multiplier zero times infinity");
  } else if (std::isinf(a) || std::isinf(b)) {
    found.insert("multiplier infinity");
  } else if (std::isinf(product)) {
    found.insert("multiplier overflow");
  } else if (subnormal(product)) {
    found.insert("multiplier subnormal");
  }
  return product;
}

// Segment sum: slot k mod 8, then the fixed tree with absent slots passed through
template <typename T>
T segment_sum(const std::vector<T> &products, std::set<std::string> &found) {
  std::vector<T> slot(8);
  std::vector<bool> present(8, false);
  for (size_t k = 0; k < products.size(); k++) {
    size_t s = k % 8;
    slot[s] = present[s] ? add_and_classify(slot[s], products[k], "accumulator", found) : products[k];
    present[s] = true;
  }
  for (size_t width = 1; width < 8; width *= 2) {
    for (size_t s = 0; s < 8; s += 2 * width) {
      if (present[s] && present[s + width]) {
        slot[s] = add_and_classify(slot[s], slot[s + width], "accumulator", found);
      } else if (present[s + width]) {
        slot[s] = slot[s + width];
        present[s] = true;
      }
    }
  }
  return slot[0];
}

struct Segment {
  uint32_t row;
  std::vector<double> products64;
  std::vector<float> products32;
};

struct TileRow {
  uint32_t nonzeros = 0;
  uint32_t entries = 0;
  uint32_t continuations = 0;
  std::set<int> lanes;
  std::vector<size_t> segments;
};

// Replay the dealing rule over the job's tiles and collect its row classes and special values
void replay(const SparseMemory &mem, uint64_t desc, JobView &view, bool keep_columns) {
  uint32_t m = static_cast<uint32_t>(mem.read_le(desc + MW_DESC_M, 4));
  uint32_t n = static_cast<uint32_t>(mem.read_le(desc + MW_DESC_N, 4));
  uint32_t h = static_cast<uint32_t>(mem.read_le(desc + MW_DESC_H, 4));
  uint32_t w = static_cast<uint32_t>(mem.read_le(desc + MW_DESC_W, 4));
  uint64_t x_addr = mem.read_le(desc + MW_DESC_X_ADDR, 8);
  uint64_t lane_table = mem.read_le(desc + MW_DESC_LANE_TABLE, 8);
  uint64_t tile_table = mem.read_le(desc + MW_DESC_TILE_TABLE, 8);
  if (m == 0 || n == 0 || h == 0 || w == 0 || h > static_cast<uint32_t>(kTile) || w > static_cast<uint32_t>(kTile))
    return;
  int bytes = view.b32 ? 4 : 8;
  uint32_t row_tiles = (m + h - 1) / h;
  uint32_t column_tiles = (n + w - 1) / w;

  std::vector<uint64_t> value(kLanes), index(kLanes), structure(kLanes);
  for (int l = 0; l < kLanes; l++) {
    uint64_t entry = lane_table + MW_LT_ENTRY_BYTES * l;
    value[l] = mem.read_le(entry + MW_LT_VALUES, 8);
    index[l] = mem.read_le(entry + MW_LT_INDICES, 8);
    structure[l] = mem.read_le(entry + MW_LT_STRUCTURE, 8);
  }

  std::map<uint32_t, uint32_t> row_column_tiles;
  uint32_t tile = 0;
  for (uint32_t r = 0; r < row_tiles; r++) {
    uint32_t row_base = r * h;
    uint32_t rows_in_tile = std::min(m, row_base + h) - row_base;
    for (uint32_t c = 0; c < column_tiles; c++, tile++) {
      uint32_t width = std::min(w, n - c * w);
      std::vector<uint64_t> remaining(kLanes), finish(kLanes, 0);
      uint64_t total = 0;
      for (int l = 0; l < kLanes; l++) {
        remaining[l] = MW_TT_ENTRIES(mem.read_le(tile_table + tile_word(tile, l), 8));
        total += remaining[l];
      }

      // Deal entries in global order
      std::map<uint32_t, TileRow> rows;
      std::vector<Segment> segments;
      std::map<std::pair<uint32_t, int>, size_t> segment_of;
      uint32_t started_rows = 0;
      bool have_row = false;
      uint32_t last_row = 0;
      for (uint64_t e = 0; e < total; e++) {
        int lane = 0;
        for (int l = 1; l < kLanes; l++)
          if (finish[l] < finish[lane]) lane = l;
        if (remaining[lane] == 0) return;
        remaining[lane]--;
        uint32_t word = static_cast<uint32_t>(mem.read_le(structure[lane], 2));
        structure[lane] += 2;
        if (MW_SE_IS_RUN(word)) {
          view.bins.insert("row empty run");
          started_rows += MW_SE_RUN_ROWS(word);
          have_row = false;
          continue;
        }
        uint32_t length = MW_SE_LENGTH(word);
        bool continuation = (word & MW_SE_CONT) != 0;
        if (!continuation) {
          last_row = row_base + started_rows++;
          have_row = true;
        } else if (!have_row) {
          return;
        }
        if (started_rows > rows_in_tile) return;
        finish[lane] += length;
        TileRow &row = rows[last_row];
        row.entries++;
        row.nonzeros += length;
        if (continuation) row.continuations++;
        if (!continuation && length == 0) view.bins.insert("row zero-length");
        if (length == 0) continue;
        row.lanes.insert(lane);

        // Multiply the entry's nonzeros into its segment
        auto key = std::make_pair(last_row, view.block ? lane : static_cast<int>(segments.size()));
        auto found = segment_of.find(key);
        size_t segment = 0;
        if (found == segment_of.end()) {
          segment = segments.size();
          segment_of[key] = segment;
          segments.push_back(Segment{last_row, {}, {}});
          row.segments.push_back(segment);
        } else {
          segment = found->second;
        }
        for (uint32_t k = 0; k < length; k++) {
          uint32_t column = static_cast<uint32_t>(mem.read_le(index[lane], 2));
          index[lane] += 2;
          uint64_t a = mem.read_le(value[lane], bytes);
          value[lane] += bytes;
          if (column >= width) return;
          uint32_t global_column = c * w + column;
          uint64_t x = mem.read_le(x_addr + static_cast<uint64_t>(bytes) * global_column, bytes);
          if (keep_columns && r == 0) view.column_lanes[global_column].insert(lane);
          if (view.b32) {
            float fa, fx;
            uint32_t ba = static_cast<uint32_t>(a), bx = static_cast<uint32_t>(x);
            std::memcpy(&fa, &ba, 4);
            std::memcpy(&fx, &bx, 4);
            segments[segment].products32.push_back(multiply_and_classify(fa, fx, view.bins));
          } else {
            double da, dx;
            std::memcpy(&da, &a, 8);
            std::memcpy(&dx, &x, 8);
            segments[segment].products64.push_back(multiply_and_classify(da, dx, view.bins));
          }
        }
      }

      // Sum the segments of every row in global order
      uint32_t singles = 0;
      uint32_t previous = 0;
      bool any = false;
      for (auto &entry : rows) {
        const TileRow &row = entry.second;
        if (row.nonzeros > 0) row_column_tiles[entry.first]++;
        bool single = row.nonzeros == 1;
        if (single) view.bins.insert("row single nonzero");
        singles = single && any && entry.first == previous + 1 ? singles + 1 : (single ? 1 : 0);
        if (singles >= 2 * static_cast<uint32_t>(kLanes)) view.bins.insert("row back-to-back single nonzero");
        previous = entry.first;
        any = true;
        if (view.block && row.nonzeros > 1 && row.continuations == 0) view.bins.insert("row one block");
        if (view.block && row.continuations > 0) view.bins.insert("row several blocks");
        if (static_cast<int>(row.lanes.size()) == kLanes) view.bins.insert("row every lane");
        if (view.b32) {
          float sum = 0;
          for (size_t s = 0; s < row.segments.size(); s++) {
            float part = segment_sum(segments[row.segments[s]].products32, view.bins);
            sum = s == 0 ? part : add_and_classify(sum, part, "combiner", view.bins);
          }
        } else {
          double sum = 0;
          for (size_t s = 0; s < row.segments.size(); s++) {
            double part = segment_sum(segments[row.segments[s]].products64, view.bins);
            sum = s == 0 ? part : add_and_classify(sum, part, "combiner", view.bins);
          }
        }
      }
    }
  }
  for (const auto &entry : row_column_tiles)
    if (entry.second > 1) view.bins.insert("row several column tiles");
}

// Read the job's descriptor and lane table to map its regions and classify its shape
void view_job(const SparseMemory &mem, const JobInfo &job, size_t number) {
  JobView &view = current.jobs[number];
  uint64_t desc = job.desc_addr;
  uint32_t control = static_cast<uint32_t>(mem.read_le(desc + MW_DESC_CTRL, 4));
  view.tag = static_cast<uint32_t>(mem.read_le(desc + MW_DESC_TAG, 4));
  view.b32 = (control & MW_DESC_PREC_B32) != 0;
  view.block = (control & MW_DESC_FMT_BLOCK) != 0;
  add_region(desc, MW_DESC_BYTES, number, kDescriptor);
  if (job.expect_status == MW_ST_DESC_INVALID) return;

  uint32_t m = static_cast<uint32_t>(mem.read_le(desc + MW_DESC_M, 4));
  uint32_t n = static_cast<uint32_t>(mem.read_le(desc + MW_DESC_N, 4));
  uint32_t h = static_cast<uint32_t>(mem.read_le(desc + MW_DESC_H, 4));
  uint32_t w = static_cast<uint32_t>(mem.read_le(desc + MW_DESC_W, 4));
  if (h == 0 || w == 0) return;
  uint64_t bytes = view.b32 ? 4 : 8;
  uint64_t lane_table = mem.read_le(desc + MW_DESC_LANE_TABLE, 8);
  uint64_t tile_table = mem.read_le(desc + MW_DESC_TILE_TABLE, 8);
  uint64_t tiles = static_cast<uint64_t>((m + h - 1) / h) * ((n + w - 1) / w);
  add_region(mem.read_le(desc + MW_DESC_X_ADDR, 8), bytes * n, number, kX);
  add_region(mem.read_le(desc + MW_DESC_Y_ADDR, 8), bytes * m, number, kY);
  add_region(lane_table, static_cast<uint64_t>(MW_LT_ENTRY_BYTES) * kLanes, number, kLaneTable);
  add_region(tile_table, static_cast<uint64_t>(MW_TT_WORD_BYTES) * kLanes * tiles, number, kTileTable);
  for (int l = 0; l < kLanes; l++) {
    uint64_t nonzeros = 0, entries = 0;
    for (uint64_t t = 0; t < tiles; t++) {
      uint64_t word = mem.read_le(tile_table + tile_word(t, l), 8);
      nonzeros += MW_TT_NNZ(word);
      entries += MW_TT_ENTRIES(word);
    }
    uint64_t entry = lane_table + MW_LT_ENTRY_BYTES * l;
    add_region(mem.read_le(entry + MW_LT_VALUES, 8), bytes * nonzeros, number, kValue);
    add_region(mem.read_le(entry + MW_LT_INDICES, 8), 2 * nonzeros, number, kIndex);
    add_region(mem.read_le(entry + MW_LT_STRUCTURE, 8), 2 * entries, number, kStructure);
  }

  // Tile shapes
  view.several_column_tiles = n > w;
  view.halves = n > w && w <= static_cast<uint32_t>(kTile / 2);
  view.width = w;
  uint32_t last_width = n - (n - 1) / w * w;
  view.narrow = std::min(w, last_width) <= static_cast<uint32_t>(kTile / 4);
  if (n <= w) view.bins.insert("tile one column tile");
  if (n > w && w > static_cast<uint32_t>(kTile / 2)) view.bins.insert("tile several column tiles with W above half the tile");
  if (n > w && w <= static_cast<uint32_t>(kTile / 2)) view.bins.insert("tile buffer halves");
  if (m > h) view.bins.insert("tile several row tiles");

  replay(mem, desc, view, job.ecc.present);
}

// Name the point of the job at which its error met it
int error_phase(const JobView &view) {
  uint64_t moment = view.error_cycle != 0 ? view.error_cycle : view.last_address;
  if (view.first_value == 0 || view.first_value > moment) return 0;
  if (view.first_write != 0 && view.first_write <= moment) return 2;
  return 1;
}

void record(JobView &view, int status) {
  view.recorded = true;
  std::string fmt = view.block ? "block" : "row";
  if (status == MW_ST_OK) {
    hit(std::string("job ") + (kLanes == 16 ? "large " : "small ") + (view.b32 ? "b32 " : "b64 ") + fmt);
    for (const auto &name : view.bins) hit(name);
    hit(view.sleep ? "SLEEP_EN on" : "SLEEP_EN off");
    if (view.narrow && view.sleep) hit("tile narrow tile with SLEEP_EN");
  } else if (error_name(status) != nullptr) {
    hit(std::string("error ") + error_name(status) + " " + fmt + " " + kPhases[error_phase(view)]);
  }

  // A flip armed before the job was consumed by it when a single comes back OK and a double as ECC_ERROR
  if (ecc_pending == 0) return;
  bool single = (ecc_pending & (MW_INJ_X_SINGLE | MW_INJ_Y_SINGLE)) != 0;
  bool used = single ? status == MW_ST_OK : status == MW_ST_ECC_ERROR;
  std::string kind = single ? "single" : "double";
  if (used && (ecc_pending & (MW_INJ_X_SINGLE | MW_INJ_X_DOUBLE)) != 0) {
    // The first load that writes the entry takes the flip, and the lanes that read it name the replicas
    for (const auto &entry : view.column_lanes) {
      uint32_t tile = entry.first / view.width;
      uint32_t base = view.halves && tile % 2 == 1 ? static_cast<uint32_t>(kTile / 2) : 0;
      if (base + entry.first - tile * view.width != ecc_pending_entry) continue;
      std::set<int> replicas;
      for (int lane : entry.second) replicas.insert(lane / 8);
      for (int replica : replicas) hit("ecc x " + kind + " replica " + std::to_string(replica));
      break;
    }
  } else if (used) {
    hit("ecc y " + kind + (view.several_column_tiles ? " partial sum between column tiles" : " word during writeback"));
  }
  ecc_pending = 0;
}

#if VM_COVERAGE
std::string output_name(const char *kind) {
  static unsigned serial = 0;
  const char *dir = std::getenv("MW_COV_DIR");
  if (dir == nullptr || *dir == '\0') return "";
  return std::string(dir) + "/" + kind + "-" + std::to_string(getpid()) + "-" + std::to_string(serial++) + ".dat";
}
#endif

// Write the bins as user points of their own coverage context
void write_bins() {
#if VM_COVERAGE
  std::string name = output_name("bins");
  if (name.empty()) return;
  auto *context = new VerilatedContext;
  VerilatedCovContext *coverage = context->coveragep();
  Bins &table = bins();

  // Registering a point zeroes its counter, so the counts are copied in afterwards
  auto *points = new uint32_t[table.names.size()];
  for (size_t i = 0; i < table.names.size(); i++) {
    coverage->_inserti(&points[i]);
    coverage->_insertf("mw_bins", static_cast<int>(i + 1));
    coverage->_insertp("hier", "tb", "page", "v_user/mw_bins", "comment", table.names[i].c_str());
  }
  for (size_t i = 0; i < table.names.size(); i++) points[i] = table.counts[i];
  coverage->write(name);
#endif
}

}  // namespace

void cover_case(const CaseSetup &setup) {
  static bool registered = false;
  if (!registered) {
    registered = true;
    bins();
    std::atexit(write_bins);
  }
  current = CaseView();
  current.loaded = true;
  current.cring_base = setup.cring_base;
  current.cring_end = setup.cring_base + static_cast<uint64_t>(MW_RECORD_BYTES) * setup.cring_size;
  current.jobs.resize(setup.jobs.size());
  for (size_t j = 0; j < setup.jobs.size(); j++) view_job(setup.image, setup.jobs[j], j);
}

void cover_apb_write(uint32_t addr, uint32_t data, uint64_t) {
  if (addr == MW_REG_CTRL) sleep_enable = (data & MW_CTRL_SLEEP_EN) != 0;
  if (addr == MW_REG_ECC_ENTRY) ecc_entry = data & MW_ECC_ENTRY_MASK;
  if (addr == MW_REG_ECC_INJECT && (data & kEccInjectKinds) != 0) {
    ecc_pending = data & kEccInjectKinds;
    ecc_pending_entry = ecc_entry;
  }
}

void cover_step(uint64_t cycle, bool rst_n, bool qreq_n, bool qaccepted, bool qdeny, bool axi_busy) {
  if (axi_busy || !rst_n) last_busy = cycle;

  // Reset, with the jobs' progress forgotten because they run again
  // The memory model drops its transactions in the first reset cycle, so the cycle before tells.
  if (previous_rst_n && !rst_n) {
    hit(previous_busy ? "reset in mid-job" : "reset while idle");
    for (auto &view : current.jobs) {
      view.started = view.recorded = false;
      view.first_value = view.first_write = view.last_address = view.error_cycle = 0;
    }
    sleep_enable = false;
    ecc_pending = 0;
  }
  if (rst_n && previous_qreq_n && !qreq_n && cycle - last_busy >= kGatedIdle) hit("qchannel request while gated");
  if (rst_n && qaccepted && !previous_accept) hit("qchannel accept");
  if (rst_n && qdeny && !previous_deny) hit("qchannel deny");
  previous_rst_n = rst_n;
  previous_qreq_n = qreq_n;
  previous_accept = qaccepted;
  previous_deny = qdeny;
  previous_busy = axi_busy;
}

void cover_read_address(uint64_t addr, uint64_t cycle) {
  const Region *region = find_region(addr);
  if (region == nullptr) return;
  JobView &view = current.jobs[region->job];
  if (region->client == kDescriptor) {
    view.started = true;
    view.recorded = false;
    view.sleep = sleep_enable;
    view.first_value = view.first_write = view.error_cycle = 0;
  }
  view.last_address = cycle;
}

void cover_read_beat(uint64_t addr, unsigned resp, uint64_t cycle) {
  const Region *region = find_region(addr);
  if (region == nullptr) return;
  JobView &view = current.jobs[region->job];
  if (region->client == kValue && view.first_value == 0) view.first_value = cycle;
  if (resp == kRespOkay) return;
  hit(std::string("read ") + kClients[region->client] + (resp == 2 ? " SLVERR" : " DECERR"));
  if (view.error_cycle == 0) view.error_cycle = cycle;
}

void cover_write_address(uint64_t addr, uint64_t cycle) {
  const Region *region = find_region(addr);
  if (region == nullptr || region->client != kY) return;
  JobView &view = current.jobs[region->job];
  if (view.first_write == 0) view.first_write = cycle;
  view.last_address = cycle;
}

void cover_write_burst(const AxiAddress &aw, const std::vector<AxiWriteBeat> &beats, uint64_t) {
  if (!current.loaded || aw.addr < current.cring_base || aw.addr >= current.cring_end || beats.empty()) return;
  uint32_t tag = 0;
  for (int i = 0; i < 4; i++) tag |= static_cast<uint32_t>(beats[0].data[MW_REC_TAG + i]) << (8 * i);
  int status = beats[0].data[MW_REC_STATUS];
  for (auto &view : current.jobs) {
    if (view.tag == tag && view.started && !view.recorded) {
      record(view, status);
      return;
    }
  }
}

void cover_write_response(uint64_t addr, unsigned resp, uint64_t cycle) {
  if (resp == kRespOkay) return;
  const Region *region = find_region(addr);
  if (region == nullptr || region->client != kY) return;
  hit(resp == 2 ? "write y SLVERR" : "write y DECERR");
  JobView &view = current.jobs[region->job];
  if (view.error_cycle == 0) view.error_cycle = cycle;
}

void cover_write_rtl(VerilatedContext &context) {
#if VM_COVERAGE
  std::string name = output_name("rtl");
  if (!name.empty()) context.coveragep()->write(name);
#else
  (void)context;
#endif
}
