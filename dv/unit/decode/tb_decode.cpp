// Structure decoder unit testbench

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <fstream>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vmw_decode.h"
#include "verilated.h"

#ifndef TB_LANES
#error "TB_LANES must be defined"
#endif

namespace {

constexpr int kLanes = TB_LANES;
constexpr int kWin = 4;
constexpr int kStrW = 16;
constexpr int kJobW = 63;
constexpr int kRowW = 15;
constexpr int kCntW = 32;
constexpr int kBlock = 8;
constexpr int kMaxRun = 16383;
constexpr bool kFmtRow = false;
constexpr bool kFmtBlock = true;

// Bit access on narrow and wide Verilator signals
template <typename T>
void put(T& sig, int lo, int width, uint64_t value) {
  uint64_t mask = (width >= 64) ? ~0ULL : ((1ULL << width) - 1);
  uint64_t word = static_cast<uint64_t>(sig);
  word &= ~(mask << lo);
  word |= (value & mask) << lo;
  sig = static_cast<T>(word);
}

template <std::size_t N>
void put(VlWide<N>& sig, int lo, int width, uint64_t value) {
  for (int bit = 0; bit < width; ++bit) {
    int pos = lo + bit;
    uint32_t mask = 1u << (pos % 32);
    if ((value >> bit) & 1) {
      sig[pos / 32] |= mask;
    } else {
      sig[pos / 32] &= ~mask;
    }
  }
}

template <typename T>
uint64_t get(const T& sig, int lo, int width) {
  uint64_t mask = (width >= 64) ? ~0ULL : ((1ULL << width) - 1);
  return (static_cast<uint64_t>(sig) >> lo) & mask;
}

template <std::size_t N>
uint64_t get(const VlWide<N>& sig, int lo, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; ++bit) {
    int pos = lo + bit;
    value |= static_cast<uint64_t>((sig[pos / 32] >> (pos % 32)) & 1) << bit;
  }
  return value;
}

struct Job {
  bool tile_end;
  bool seg_first;
  bool seg_last;
  int row;
  int len;
  int width;
  int xbase;
  long index;  // global position of the entry in the tile
};

struct Entry {
  uint16_t word;
  int len;        // finish-time weight
  int rows;       // rows started
  bool zero;      // no lane job
  bool block;     // nonzero-length entry
};

struct Tile {
  bool fmt = kFmtRow;
  int rows = 0;
  int width = 0;
  int xbase = 0;
  bool first_col = true;
  bool last_col = true;
  std::vector<uint16_t> stream[kLanes];
  uint64_t nnz[kLanes] = {};
  uint64_t str[kLanes] = {};
  std::vector<Job> jobs[kLanes];
  std::vector<bool> row_set;
  std::vector<int> order;
  long bad_index = -1;  // first entry that must not be dealt
  bool expect_error = false;
  int error_lane = -1;
};

Entry make_entry(uint16_t word) {
  Entry e;
  e.word = word;
  bool cont = word & 0x8000;
  bool empty = cont && (word & 0x4000);
  if (empty) {
    e.len = 0;
    e.rows = word & 0x3FFF;
    e.zero = true;
  } else {
    e.len = word & 0x7FFF;
    e.rows = cont ? 0 : 1;
    e.zero = (e.len == 0);
  }
  e.block = !e.zero;
  return e;
}

// Software packer: deal entries by smallest finish time, lowest lane on a tie
void deal(Tile& tile, const std::vector<uint16_t>& entries) {
  std::vector<uint64_t> finish(kLanes, 0);
  struct Dealt {
    int lane;
    int row;
    Entry e;
    long index;
  };
  std::vector<Dealt> dealt;
  std::vector<std::vector<int>> lane_list(kLanes);
  long started = 0;
  tile.row_set.clear();
  for (long i = 0; i < static_cast<long>(entries.size()); ++i) {
    Entry e = make_entry(entries[i]);
    int lane = 0;
    for (int l = 1; l < kLanes; ++l) {
      if (finish[l] < finish[lane]) lane = l;
    }
    finish[lane] += e.len;
    int row = static_cast<int>(e.rows > 0 ? started : started - 1);
    started += e.rows;
    lane_list[lane].push_back(static_cast<int>(dealt.size()));
    dealt.push_back({lane, row, e, i});
    tile.stream[lane].push_back(entries[i]);
    tile.str[lane]++;
    if (e.block) tile.nnz[lane] += e.len;
    if (e.block && !(e.word & 0x8000)) {
      if (static_cast<long>(tile.row_set.size()) <= row) tile.row_set.resize(row + 1, false);
      tile.row_set[row] = true;
    }
  }
  tile.rows = static_cast<int>(started);
  tile.row_set.resize(tile.rows, false);
  for (int l = 0; l < kLanes; ++l) {
    const auto& list = lane_list[l];
    for (std::size_t k = 0; k < list.size(); ++k) {
      const Dealt& d = dealt[list[k]];
      if (!d.e.block) continue;
      Job job{};
      job.row = d.row;
      job.len = d.e.len;
      job.width = tile.width;
      job.xbase = tile.xbase;
      job.index = d.index;
      if (tile.fmt == kFmtRow) {
        job.seg_first = true;
        job.seg_last = true;
      } else {
        bool prev_same = k > 0 && dealt[list[k - 1]].e.block && dealt[list[k - 1]].row == d.row;
        // Only a full block can be continued
        bool next_same = d.e.len == kBlock && k + 1 < list.size() && dealt[list[k + 1]].e.block &&
                         dealt[list[k + 1]].row == d.row;
        job.seg_first = !prev_same;
        job.seg_last = !next_same;
      }
      tile.jobs[l].push_back(job);
    }
    Job end{};
    end.tile_end = true;
    end.index = -1;
    tile.jobs[l].push_back(end);
  }
  // Combiner order follows the global order of each segment's first entry
  tile.order.clear();
  if (tile.fmt == kFmtBlock) {
    for (const Dealt& d : dealt) {
      if (!d.e.block) continue;
      for (const Job& job : tile.jobs[d.lane]) {
        if (job.index == d.index && job.seg_first) tile.order.push_back(d.lane);
      }
    }
  }
}

// Turn rows into entries of the chosen format
std::vector<uint16_t> encode(std::mt19937_64& rng, bool fmt, const std::vector<int>& rows,
                             int run_percent) {
  std::vector<uint16_t> entries;
  std::size_t r = 0;
  while (r < rows.size()) {
    if (rows[r] == 0) {
      std::size_t end = r;
      while (end < rows.size() && rows[end] == 0) ++end;
      std::size_t left = end - r;
      while (left > 0) {
        if (static_cast<int>(rng() % 100) < run_percent) {
          std::size_t take = std::min<std::size_t>(left, 1 + rng() % std::min<std::size_t>(left, kMaxRun));
          entries.push_back(static_cast<uint16_t>(0xC000 | take));
          left -= take;
        } else {
          entries.push_back(0x0000);
          left -= 1;
        }
      }
      r = end;
      continue;
    }
    if (fmt == kFmtRow) {
      entries.push_back(static_cast<uint16_t>(rows[r]));
    } else {
      int left = rows[r];
      bool first = true;
      while (left > 0) {
        int take = std::min(left, kBlock);
        entries.push_back(static_cast<uint16_t>((first ? 0 : 0x8000) | take));
        first = false;
        left -= take;
      }
    }
    ++r;
  }
  return entries;
}

Tile make_tile(std::mt19937_64& rng, bool fmt, const std::vector<int>& rows, int width, int run_percent,
               bool last_col) {
  Tile tile;
  tile.fmt = fmt;
  tile.width = width;
  tile.xbase = static_cast<int>(rng() % 4096);
  tile.last_col = last_col;
  tile.first_col = true;
  deal(tile, encode(rng, fmt, rows, run_percent));
  return tile;
}

Tile make_random_tile(std::mt19937_64& rng, bool fmt, bool last_col) {
  int count = 1 + static_cast<int>(rng() % 300);
  int width = 32 * (1 + static_cast<int>(rng() % 8));
  std::vector<int> rows(count);
  int style = static_cast<int>(rng() % 4);
  for (int& n : rows) {
    int pick = static_cast<int>(rng() % 100);
    if (pick < 30) {
      n = 0;
    } else if (pick < 40 && style >= 2) {
      n = width / 2 + static_cast<int>(rng() % (width / 2 + 1));
    } else {
      n = 1 + static_cast<int>(rng() % 24);
    }
    n = std::min(n, width);
  }
  // Occasional long empty stretch
  if (rng() % 4 == 0) {
    std::size_t at = rng() % rows.size();
    rows.insert(rows.begin() + at, 20 + rng() % 60, 0);
  }
  return make_tile(rng, fmt, rows, width, 50, last_col);
}

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed) {
    ctx_ = std::make_unique<VerilatedContext>();
    dut_ = std::make_unique<Vmw_decode>(ctx_.get());
    dut_->clk = 0;
    dut_->rst_n = 0;
    // Verilator renames the abort port because it matches a C library name
    dut_->__SYM__abort = 0;
    dut_->job_fmt = 0;
  }

  uint64_t cycle() const { return cycle_; }
  int failures() const { return failures_; }

  void fail(const std::string& what) {
    if (failures_ < 20) std::printf("  ERROR cycle %llu: %s\n", static_cast<unsigned long long>(cycle_), what.c_str());
    ++failures_;
  }

  // Stimulus knobs
  int starve_percent = 0;
  int job_stall_percent = 0;
  int mark_stall_percent = 0;
  int order_stall_percent = 0;
  bool present_in_reset = false;

  void set_fmt(bool fmt) { fmt_ = fmt; }

  void queue_tile(const Tile& tile) {
    tiles_.push_back(tile);
    pending_.push_back(tiles_.size() - 1);
    for (int l = 0; l < kLanes; ++l) {
      for (uint16_t word : tile.stream[l]) stream_[l].push_back(word);
      for (const Job& job : tile.jobs[l]) expect_job_[l].push_back({tiles_.size() - 1, job});
    }
    if (tile.last_col) mark_tiles_.push_back(tiles_.size() - 1);
    for (int lane : tile.order) expect_order_.push_back(lane);
  }

  // One clock cycle with all checks
  void step() {
    drive();
    dut_->clk = 0;
    dut_->eval();
    sample();
    dut_->clk = 1;
    dut_->eval();
    ctx_->timeInc(1);
    ++cycle_;
  }

  void reset(int cycles) {
    dut_->rst_n = 0;
    for (int i = 0; i < cycles; ++i) {
      step();
      if (dut_->s_dtile_ready) fail("tile accepted in reset");
    }
    clear_model();
    dut_->rst_n = 1;
  }

  void clear_model() {
    for (int l = 0; l < kLanes; ++l) {
      stream_[l].clear();
      expect_job_[l].clear();
    }
    tiles_.clear();
    pending_.clear();
    mark_tiles_.clear();
    expect_order_.clear();
    mark_upto_ = 0;
    mark_reported_.clear();
    error_seen_ = false;
  }

  std::size_t pending() const { return pending_.size(); }

  void set_abort(bool value) { dut_->__SYM__abort = value; }
  bool idle() const { return dut_->idle; }

  bool drained() const {
    if (!pending_.empty()) return false;
    for (int l = 0; l < kLanes; ++l) {
      if (!expect_job_[l].empty() || !stream_[l].empty()) return false;
    }
    return mark_tiles_.empty() && expect_order_.empty() && dut_->idle;
  }

  bool run_until_drained(uint64_t limit) {
    uint64_t start = cycle_;
    while (!drained()) {
      step();
      if (error_seen_ && bad_index_ < 0) fail("unexpected length error on lane " + std::to_string(error_lane_seen_));
      if (failures_) return false;
      if (cycle_ - start > limit) {
        fail("timeout waiting for the decoder to drain");
        return false;
      }
    }
    return true;
  }

  // Error cases
  bool error_seen_ = false;
  int error_lane_seen_ = -1;
  long bad_index_ = -1;

  uint64_t first_pop = 0;
  uint64_t last_pop = 0;
  uint64_t pop_cycles = 0;

 private:
  struct Expected {
    std::size_t tile;
    Job job;
  };

  void drive() {
    bool in_reset = !dut_->rst_n;
    // Tile record
    dut_->s_dtile_valid = 0;
    if (!pending_.empty() && (!in_reset || present_in_reset)) {
      const Tile& tile = tiles_[pending_.front()];
      dut_->s_dtile_valid = 1;
      for (int l = 0; l < kLanes; ++l) {
        put(dut_->s_dtile_nnz, l * kCntW, kCntW, tile.nnz[l]);
        put(dut_->s_dtile_str, l * kCntW, kCntW, tile.str[l]);
      }
      dut_->s_dtile_rows = tile.rows;
      dut_->s_dtile_width = tile.width;
      dut_->s_dtile_xbase = tile.xbase;
      dut_->s_dtile_first_col = tile.first_col;
      dut_->s_dtile_last_col = tile.last_col;
    }
    dut_->job_fmt = fmt_;
    // Structure windows with random starvation
    for (int l = 0; l < kLanes; ++l) {
      int visible = std::min<int>(kWin, static_cast<int>(stream_[l].size()));
      if (starve_percent && static_cast<int>(rng_() % 100) < starve_percent) {
        visible = std::min<int>(visible, static_cast<int>(rng_() % (kWin + 1)));
      }
      visible_[l] = visible;
      put(dut_->s_str_count, l * 3, 3, visible);
      for (int j = 0; j < kWin; ++j) {
        uint16_t word = j < visible ? stream_[l][j] : static_cast<uint16_t>(rng_());
        put(dut_->s_str_data, (l * kWin + j) * kStrW, kStrW, word);
      }
    }
    // Output backpressure
    for (int l = 0; l < kLanes; ++l) {
      bool ready = !(job_stall_percent && static_cast<int>(rng_() % 100) < job_stall_percent);
      put(dut_->m_ljob_ready, l, 1, ready);
    }
    dut_->m_rmark_ready = !(mark_stall_percent && static_cast<int>(rng_() % 100) < mark_stall_percent);
    dut_->m_order_ready = !(order_stall_percent && static_cast<int>(rng_() % 100) < order_stall_percent);
  }

  void sample() {
    bool in_reset = !dut_->rst_n;
    if (in_reset) {
      if (dut_->s_dtile_ready) fail("tile ready in reset");
      if (get(dut_->m_str_pop, 0, 3 * kLanes)) fail("structure pop in reset");
      return;
    }
    // Tile handshake
    if (dut_->s_dtile_valid && dut_->s_dtile_ready && !dut_->__SYM__abort) pending_.pop_front();
    // Structure pops
    bool any_pop = false;
    for (int l = 0; l < kLanes; ++l) {
      int pop = static_cast<int>(get(dut_->m_str_pop, l * 3, 3));
      if (pop > visible_[l]) fail("lane " + std::to_string(l) + " popped more than visible");
      if (pop && dut_->__SYM__abort) fail("pop during abort");
      for (int j = 0; j < pop && !stream_[l].empty(); ++j) stream_[l].pop_front();
      if (pop) any_pop = true;
    }
    if (any_pop) {
      if (!pop_cycles) first_pop = cycle_;
      last_pop = cycle_;
      ++pop_cycles;
    }
    if (dut_->__SYM__abort) return;
    // Lane jobs
    for (int l = 0; l < kLanes; ++l) {
      if (!get(dut_->m_ljob_valid, l, 1) || !get(dut_->m_ljob_ready, l, 1)) continue;
      uint64_t word = get(dut_->m_ljob_data, l * kJobW, kJobW);
      Job got{};
      got.tile_end = word & 1;
      got.seg_first = (word >> 1) & 1;
      got.seg_last = (word >> 2) & 1;
      got.row = static_cast<int>((word >> 3) & 0x7FFF);
      got.len = static_cast<int>((word >> 18) & 0x7FFF);
      got.width = static_cast<int>((word >> 33) & 0x7FFF);
      got.xbase = static_cast<int>((word >> 48) & 0x7FFF);
      if (expect_job_[l].empty()) {
        fail("lane " + std::to_string(l) + " unexpected job");
        continue;
      }
      Job want = expect_job_[l].front().job;
      expect_job_[l].pop_front();
      if (bad_index_ >= 0 && want.index >= bad_index_) {
        fail("lane " + std::to_string(l) + " dealt a job at or after the bad entry");
      }
      bool match = got.tile_end == want.tile_end;
      if (match && !want.tile_end) {
        match = got.seg_first == want.seg_first && got.seg_last == want.seg_last &&
                got.row == want.row && got.len == want.len && got.width == want.width &&
                got.xbase == want.xbase;
      }
      if (!match) {
        char text[256];
        std::snprintf(text, sizeof text,
                      "lane %d job got end=%d first=%d last=%d row=%d len=%d w=%d xb=%d, "
                      "want end=%d first=%d last=%d row=%d len=%d w=%d xb=%d",
                      l, got.tile_end, got.seg_first, got.seg_last, got.row, got.len, got.width,
                      got.xbase, want.tile_end, want.seg_first, want.seg_last, want.row, want.len,
                      want.width, want.xbase);
        fail(text);
      }
    }
    // Row marks
    if (dut_->m_rmark_valid && dut_->m_rmark_ready) check_mark();
    // Combiner order
    if (dut_->m_order_valid && dut_->m_order_ready) {
      int lane = dut_->m_order_lane;
      if (expect_order_.empty()) {
        fail("unexpected combiner order entry");
      } else {
        if (expect_order_.front() != lane) {
          fail("combiner order lane " + std::to_string(lane) + " want " + std::to_string(expect_order_.front()));
        }
        expect_order_.pop_front();
      }
    }
    // Errors
    if (dut_->m_err_valid) {
      if (error_seen_) fail("second error pulse");
      error_seen_ = true;
      error_lane_seen_ = dut_->m_err_lane;
    }
  }

  void check_mark() {
    if (mark_tiles_.empty()) {
      fail("row mark outside a last column tile");
      return;
    }
    const Tile& tile = tiles_[mark_tiles_.front()];
    if (mark_reported_.size() != tile.row_set.size()) mark_reported_.assign(tile.row_set.size(), false);
    int upto = dut_->m_rmark_upto;
    bool final = dut_->m_rmark_final;
    if (upto < mark_upto_) fail("row mark upto went back");
    if (upto > tile.rows) fail("row mark upto beyond the row tile");
    for (int l = 0; l < kLanes; ++l) {
      if (!get(dut_->m_rmark_set, l, 1)) continue;
      int row = static_cast<int>(get(dut_->m_rmark_row, l * kRowW, kRowW));
      if (row >= upto) fail("marked row at or above upto");
      if (row >= tile.rows || !tile.row_set[row]) {
        fail("row " + std::to_string(row) + " marked but has no nonzero entry");
      } else if (mark_reported_[row]) {
        fail("row " + std::to_string(row) + " marked twice");
      } else {
        mark_reported_[row] = true;
      }
    }
    for (int row = mark_upto_; row < upto && row < tile.rows; ++row) {
      if (tile.row_set[row] && !mark_reported_[row]) {
        fail("row " + std::to_string(row) + " passed by upto without its mark");
      }
    }
    mark_upto_ = upto;
    if (final) {
      if (upto != tile.rows) fail("final mark upto differs from the row count");
      mark_tiles_.pop_front();
      mark_upto_ = 0;
      mark_reported_.clear();
    }
  }

  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vmw_decode> dut_;
  uint64_t cycle_ = 0;
  int failures_ = 0;
  bool fmt_ = kFmtRow;
  std::vector<Tile> tiles_;
  std::deque<std::size_t> pending_;
  std::deque<uint16_t> stream_[kLanes];
  std::deque<Expected> expect_job_[kLanes];
  std::deque<std::size_t> mark_tiles_;
  std::deque<int> expect_order_;
  int visible_[kLanes] = {};
  int mark_upto_ = 0;
  std::vector<bool> mark_reported_;
};

int total_failures = 0;

void report(const char* name, bool ok) {
  std::printf("  %-56s %s\n", name, ok ? "ok" : "FAILED");
  std::fflush(stdout);
  if (!ok) ++total_failures;
}

// Random multi-tile jobs in one format
bool run_random(uint64_t seed, bool fmt, int tiles, int starve, int stall) {
  Bench bench(seed);
  std::mt19937_64 rng(seed * 7919 + 1);
  bench.reset(4);
  bench.set_fmt(fmt);
  bench.starve_percent = starve;
  bench.job_stall_percent = stall;
  bench.mark_stall_percent = stall;
  bench.order_stall_percent = stall;
  for (int t = 0; t < tiles; ++t) bench.queue_tile(make_random_tile(rng, fmt, rng() % 2));
  return bench.run_until_drained(200000) && bench.failures() == 0;
}

// Empty runs of 1 and 16,383 rows at the ends of a tile and of a lane
bool run_runs(uint64_t seed, bool fmt) {
  Bench bench(seed);
  bench.reset(4);
  bench.set_fmt(fmt);
  bench.starve_percent = 20;
  bench.job_stall_percent = 10;
  auto tile_of = [&](std::vector<uint16_t> entries) {
    Tile tile;
    tile.fmt = fmt;
    tile.width = 64;
    tile.xbase = 32;
    tile.last_col = true;
    deal(tile, entries);
    return tile;
  };
  uint16_t one = 0xC001;
  uint16_t most = 0xC000 | kMaxRun;
  uint16_t row = fmt == kFmtRow ? 20 : 8;
  std::vector<uint16_t> lane_start;
  for (int l = 0; l < kLanes - 1; ++l) lane_start.push_back(static_cast<uint16_t>(3 + l % 6));
  // Tile start and end, and the start and end of lanes 0 and 1
  bench.queue_tile(tile_of({most, 5}));
  bench.queue_tile(tile_of({3, most}));
  bench.queue_tile(tile_of({one, 5, 7, one}));
  // Lane start: runs as the first entry of the last lane
  {
    std::vector<uint16_t> entries = lane_start;
    entries.push_back(one);
    entries.push_back(row);
    entries.push_back(4);
    bench.queue_tile(tile_of(entries));
    // Keep the row tile within 16,384 rows
    entries = lane_start;
    entries.push_back(static_cast<uint16_t>(0xC000 | (kMaxRun - kLanes)));
    entries.push_back(2);
    bench.queue_tile(tile_of(entries));
  }
  // Lane end: a lane whose last entry is a run, after others finished
  {
    std::vector<uint16_t> entries;
    for (int l = 0; l < kLanes; ++l) entries.push_back(static_cast<uint16_t>(1 + l % 8));
    entries.push_back(one);
    entries.push_back(2);
    entries.push_back(one);
    bench.queue_tile(tile_of(entries));
    entries.pop_back();
    entries.push_back(static_cast<uint16_t>(0xC000 | (kMaxRun - kLanes - 2)));
    bench.queue_tile(tile_of(entries));
  }
  // Zero-length rows among runs
  bench.queue_tile(tile_of({0, 0, one, 0, 6, 0, one, 0}));
  return bench.run_until_drained(400000) && bench.failures() == 0;
}

// Rows longer than the others and many zero-type entries on one lane
bool run_long(uint64_t seed, bool fmt) {
  Bench bench(seed);
  std::mt19937_64 rng(seed);
  bench.reset(4);
  bench.set_fmt(fmt);
  bench.starve_percent = 10;
  std::vector<int> rows;
  rows.push_back(fmt == kFmtRow ? 256 : 200);
  for (int r = 0; r < 60; ++r) rows.push_back(r % 3 == 0 ? 0 : 1 + r % 5);
  rows.push_back(fmt == kFmtRow ? 250 : 97);
  for (int r = 0; r < 40; ++r) rows.push_back(0);
  for (int r = 0; r < 30; ++r) rows.push_back(1);
  bench.queue_tile(make_tile(rng, fmt, rows, 256, 0, true));
  bench.queue_tile(make_tile(rng, fmt, rows, 256, 100, true));
  bench.queue_tile(make_tile(rng, fmt, rows, 256, 30, false));
  return bench.run_until_drained(100000) && bench.failures() == 0;
}

// Every lane tied on every step: one step per cycle
bool run_tied(uint64_t seed, bool fmt, bool need_rate) {
  Bench bench(seed);
  std::mt19937_64 rng(seed);
  bench.reset(4);
  bench.set_fmt(fmt);
  const int steps = 64;
  std::vector<int> rows(steps * kLanes, 1);
  bench.queue_tile(make_tile(rng, fmt, rows, 32, 0, true));
  bool ok = bench.run_until_drained(10000) && bench.failures() == 0;
  uint64_t span = bench.last_pop - bench.first_pop + 1;
  std::printf("    %d lanes tied: %d steps in %llu cycles%s\n", kLanes, steps,
              static_cast<unsigned long long>(span),
              fmt == kFmtBlock ? " (combiner order sends one segment a cycle)" : "");
  return ok && (!need_rate || span == static_cast<uint64_t>(steps));
}

enum class Fault {
  kNnzLow,
  kNnzHigh,
  kRowsOver,
  kRowsShort,
  kWidth,
  kBlockLength,
  kRunZero,
  kContAfterShort,
  kContAtStart,
  kContInRow,
};

// Length errors are reported before the bad entry's job
bool run_fault(uint64_t seed, Fault fault) {
  Bench bench(seed);
  std::mt19937_64 rng(seed);
  bench.reset(4);
  bool fmt = (fault == Fault::kBlockLength || fault == Fault::kContAfterShort ||
              fault == Fault::kContAtStart)
                 ? kFmtBlock
                 : kFmtRow;
  bench.set_fmt(fmt);
  bench.starve_percent = 10;
  // A good tile ahead of the bad one
  std::vector<int> rows;
  for (int r = 0; r < 80; ++r) rows.push_back(static_cast<int>(rng() % 12));
  bench.queue_tile(make_tile(rng, fmt, rows, 64, 30, true));
  if (!bench.run_until_drained(20000)) return false;

  std::vector<uint16_t> entries = encode(rng, fmt, rows, 30);
  long bad = -1;
  std::size_t middle = entries.size() / 2;
  Tile tile;
  tile.fmt = fmt;
  tile.width = 64;
  tile.xbase = 0;
  tile.last_col = true;
  switch (fault) {
    case Fault::kWidth:
      while (make_entry(entries[middle]).zero) ++middle;
      entries[middle] = 65;
      bad = static_cast<long>(middle);
      break;
    case Fault::kBlockLength:
      while (make_entry(entries[middle]).zero) ++middle;
      entries[middle] = static_cast<uint16_t>((entries[middle] & 0x8000) | 9);
      bad = static_cast<long>(middle);
      break;
    case Fault::kRunZero:
      entries.insert(entries.begin() + middle, 0xC000);
      bad = static_cast<long>(middle);
      break;
    case Fault::kContAfterShort:
      entries.insert(entries.begin() + middle, {0x0003, 0x8002});
      bad = static_cast<long>(middle + 1);
      break;
    case Fault::kContAtStart:
      entries.insert(entries.begin(), 0x8004);
      bad = 0;
      break;
    case Fault::kContInRow:
      entries.insert(entries.begin() + middle, 0x8004);
      bad = static_cast<long>(middle);
      break;
    default:
      break;
  }
  deal(tile, entries);
  int lane = -1;
  if (fault == Fault::kNnzLow || fault == Fault::kNnzHigh) {
    // Pick a lane whose last entry has a job and misstate its count
    for (int l = 0; l < kLanes && lane < 0; ++l) {
      if (tile.jobs[l].size() >= 3 && !make_entry(tile.stream[l].back()).zero) lane = l;
    }
    if (lane < 0) return false;
    auto& jobs = tile.jobs[lane];
    const Job& last = jobs[jobs.size() - 2];
    if (fault == Fault::kNnzLow) {
      tile.nnz[lane] -= 1;
    } else {
      tile.nnz[lane] += 1;
    }
    bad = last.index;
  } else if (fault == Fault::kRowsOver) {
    tile.rows -= 1;
    // The first entry that starts the last row
    long index = 0;
    long started = 0;
    for (uint16_t word : entries) {
      Entry e = make_entry(word);
      if (started + e.rows > tile.rows) break;
      started += e.rows;
      ++index;
    }
    bad = index;
  } else if (fault == Fault::kRowsShort) {
    tile.rows += 1;
  }
  if (bad >= 0 && lane < 0) {
    // Lane that holds the bad entry
    std::vector<uint64_t> finish(kLanes, 0);
    for (long i = 0; i <= bad; ++i) {
      Entry e = make_entry(entries[i]);
      int pick = 0;
      for (int l = 1; l < kLanes; ++l) {
        if (finish[l] < finish[pick]) pick = l;
      }
      finish[pick] += e.len;
      if (i == bad) lane = pick;
    }
  }
  bench.bad_index_ = bad;
  bench.queue_tile(tile);
  uint64_t start = bench.cycle();
  while (!bench.error_seen_ && bench.cycle() - start < 20000 && bench.failures() == 0) bench.step();
  if (!bench.error_seen_) {
    bench.fail("no error reported");
    return false;
  }
  if (fault != Fault::kRowsShort && bench.error_lane_seen_ != lane) {
    bench.fail("error on lane " + std::to_string(bench.error_lane_seen_) + " want " + std::to_string(lane));
  }
  // Give queued jobs time to appear, then abort
  for (int i = 0; i < 60; ++i) bench.step();
  bench.set_abort(true);
  int wait = 0;
  while (!bench.idle() && wait < 100) {
    bench.step();
    ++wait;
  }
  bench.step();
  bench.set_abort(false);
  if (!bench.idle()) bench.fail("not idle after abort");
  bench.clear_model();
  bench.bad_index_ = -1;
  // The decoder must run again after the abort
  bench.queue_tile(make_tile(rng, fmt, rows, 64, 30, true));
  return bench.run_until_drained(20000) && bench.failures() == 0;
}

// Abort in mid-traffic, then a clean job
bool run_abort(uint64_t seed, bool fmt) {
  Bench bench(seed);
  std::mt19937_64 rng(seed);
  bench.reset(4);
  bench.set_fmt(fmt);
  bench.starve_percent = 20;
  bench.job_stall_percent = 20;
  for (int t = 0; t < 3; ++t) bench.queue_tile(make_random_tile(rng, fmt, true));
  for (int i = 0; i < 150; ++i) bench.step();
  bench.set_abort(true);
  bench.clear_model();
  int wait = 0;
  while (!bench.idle() && wait < 100) {
    bench.step();
    ++wait;
  }
  bench.step();
  bench.set_abort(false);
  if (!bench.idle()) bench.fail("not idle after abort");
  bench.clear_model();
  bench.queue_tile(make_random_tile(rng, fmt, true));
  bench.step();
  if (bench.pending()) bench.fail("tile not taken in the first cycle after abort");
  return bench.run_until_drained(50000) && bench.failures() == 0;
}

// Reset in mid-traffic, and a tile offered in the first cycle after reset
bool run_reset(uint64_t seed, bool fmt) {
  Bench bench(seed);
  std::mt19937_64 rng(seed);
  bench.reset(4);
  bench.set_fmt(fmt);
  bench.starve_percent = 10;
  for (int t = 0; t < 3; ++t) bench.queue_tile(make_random_tile(rng, fmt, true));
  for (int i = 0; i < 120; ++i) bench.step();
  bench.present_in_reset = true;
  bench.reset(3);
  bench.queue_tile(make_random_tile(rng, fmt, true));
  bench.step();
  bench.present_in_reset = false;
  if (bench.pending()) bench.fail("tile not taken in the first cycle after reset");
  if (bench.failures() == 0 && bench.run_until_drained(50000)) return bench.failures() == 0;
  return false;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::vector<uint64_t> seeds;
  const char* seed_file = argc > 1 ? argv[argc - 1] : nullptr;
  if (seed_file) {
    std::ifstream in(seed_file);
    std::string line;
    while (std::getline(in, line)) {
      if (line.empty() || line[0] == '#') continue;
      seeds.push_back(std::stoull(line, nullptr, 0));
    }
  }
  if (seeds.empty()) {
    std::printf("FAIL: no seeds read\n");
    return 1;
  }
  std::printf("decode unit test, %d lanes, %zu seeds\n", kLanes, seeds.size());
  uint64_t base = seeds[0];
  report("all lanes tied, row format, one step per cycle", run_tied(base, kFmtRow, true));
  report("all lanes tied, block format", run_tied(base + 1, kFmtBlock, false));
  report("empty runs, row format", run_runs(base, kFmtRow));
  report("empty runs, block format", run_runs(base, kFmtBlock));
  report("long rows, row format", run_long(base, kFmtRow));
  report("long rows, block format", run_long(base, kFmtBlock));
  for (uint64_t seed : seeds) {
    std::string name = "random seed " + std::to_string(seed);
    report((name + " row").c_str(), run_random(seed, kFmtRow, 12, 25, 20));
    report((name + " block").c_str(), run_random(seed, kFmtBlock, 12, 25, 20));
    report((name + " row, no stalls").c_str(), run_random(seed + 100, kFmtRow, 6, 0, 0));
    report((name + " block, no stalls").c_str(), run_random(seed + 100, kFmtBlock, 6, 0, 0));
  }
  const std::pair<const char*, Fault> faults[] = {
      {"error: nonzero sum over the count", Fault::kNnzLow},
      {"error: nonzero sum short at last entry", Fault::kNnzHigh},
      {"error: rows beyond the row tile", Fault::kRowsOver},
      {"error: rows short at tile end", Fault::kRowsShort},
      {"error: LENGTH over the width", Fault::kWidth},
      {"error: block LENGTH over 8", Fault::kBlockLength},
      {"error: empty run of 0", Fault::kRunZero},
      {"error: continuation after a short block", Fault::kContAfterShort},
      {"error: continuation at tile start", Fault::kContAtStart},
      {"error: continuation in row format", Fault::kContInRow},
  };
  for (uint64_t seed : seeds) {
    for (const auto& fault : faults) {
      std::string name = std::string(fault.first) + ", seed " + std::to_string(seed);
      report(name.c_str(), run_fault(seed + 7, fault.second));
    }
  }
  report("abort in mid-traffic, row format", run_abort(base + 3, kFmtRow));
  report("abort in mid-traffic, block format", run_abort(base + 4, kFmtBlock));
  report("reset in mid-traffic, row format", run_reset(base + 5, kFmtRow));
  report("reset in mid-traffic, block format", run_reset(base + 6, kFmtBlock));
  if (total_failures) {
    std::printf("FAIL: %d case(s) failed\n", total_failures);
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
