// Structure decoder unit testbench

#include <algorithm>
#include <climits>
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
#include "mw_spmv_regs.h"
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
constexpr int kBlock = MW_SE_BLOCK_MAX;
constexpr int kMaxRun = MW_SE_MAX_RUN;
constexpr bool kFmtRow = false;
constexpr bool kFmtBlock = true;
// Items a held lane absorbs (job FIFO and hold register) and order entries a held order port
// absorbs, before the decoder halts with the next one in its item stage
constexpr int kJobRoom = 5;
constexpr int kOrderRoom = 4;
constexpr int kNever = INT_MAX;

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
  long index;     // global position of the entry in the tile
  int deal_rec;   // decoder record that deals the entry
  int close_rec;  // record from which seg_last is known
};

// One combiner order entry, and the record that completes its step
struct Order {
  uint32_t mask = 0;
  uint32_t start = 0;
  uint32_t phase = 0;  // segments dealt one unit after the record's first time
  int row[kLanes] = {};
  bool tile_end = false;
  int rec = 0;
};

// One step of the combiner order, for runs whose input gaps can keep two steps from pairing
struct Step {
  uint64_t time = 0;
  uint32_t mask = 0;
  uint32_t start = 0;
  int row[kLanes] = {};
  bool pair_next = false;  // the step can share a record with the next one
  bool tile_end = false;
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
  std::vector<int> stream_rec[kLanes];
  uint64_t nnz[kLanes] = {};
  uint64_t str[kLanes] = {};
  std::vector<Job> jobs[kLanes];
  std::vector<bool> row_set;
  std::vector<Order> order;
  std::vector<Step> steps_order;
  int records = 0;
  int steps = 0;  // distinct finish times served
  std::vector<bool> gated;  // the record's first lane takes an entry, so input can stop it
  std::vector<bool> paired;  // the record holds two steps
  long bad_index = -1;  // first entry that must not be dealt
  bool expect_error = false;
  int error_lane = -1;
};

Entry make_entry(uint16_t word) {
  Entry e;
  e.word = word;
  bool cont = (word & MW_SE_CONT) != 0;
  bool empty = MW_SE_IS_RUN(word);
  if (empty) {
    e.len = 0;
    e.rows = MW_SE_RUN_ROWS(word);
    e.zero = true;
  } else {
    e.len = MW_SE_LENGTH(word);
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
    uint64_t time;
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
    uint64_t time = finish[lane];
    finish[lane] += e.len;
    int row = static_cast<int>(e.rows > 0 ? started : started - 1);
    started += e.rows;
    lane_list[lane].push_back(static_cast<int>(dealt.size()));
    dealt.push_back({lane, row, e, i, time});
    tile.stream[lane].push_back(entries[i]);
    tile.str[lane]++;
    if (e.block) tile.nnz[lane] += e.len;
    if (e.block && !(e.word & MW_SE_CONT)) {
      if (static_cast<long>(tile.row_set.size()) <= row) tile.row_set.resize(row + 1, false);
      tile.row_set[row] = true;
    }
  }
  tile.rows = static_cast<int>(started);
  tile.row_set.resize(tile.rows, false);

  // Replay the steps as the decoder records them. A lane whose window shows four zero-type
  // entries with more to come takes them in a record of their own, and the step goes on in
  // the next record. A step that fits in one record shares it with the step one unit later
  // when that step fits in one record too and no lane is served in both, and the record
  // then deals the earlier step's entries ahead of the later step's.
  std::vector<uint64_t> times;
  for (const Dealt& d : dealt) times.push_back(d.time);
  for (int l = 0; l < kLanes; ++l) times.push_back(finish[l]);
  std::sort(times.begin(), times.end());
  times.erase(std::unique(times.begin(), times.end()), times.end());
  tile.steps = static_cast<int>(times.size());
  std::vector<int> rec_of(dealt.size(), 0);
  std::vector<int> leave_rec(kLanes, 0);
  std::vector<std::size_t> pos(kLanes, 0);
  std::vector<int> step_end_rec;  // per time
  int rec = 0;
  tile.gated.clear();

  // Lanes served at a time, with the end of their entries and whether the step splits. A
  // split step can still pair in its last record when no lane was dealt before it, that is
  // when only the first lane served splits.
  struct Serve {
    bool served[kLanes] = {};
    std::size_t end[kLanes] = {};
    bool split = false;
    bool pairable = true;
  };
  auto plan = [&](uint64_t time) {
    Serve plan;
    for (int l = 0; l < kLanes; ++l) {
      const auto& list = lane_list[l];
      std::size_t end = pos[l];
      while (end < list.size() && dealt[list[end]].time == time) ++end;
      plan.served[l] = end > pos[l] || (pos[l] == list.size() && finish[l] == time);
      plan.end[l] = end;
      int zeros = 0;
      for (std::size_t k = pos[l]; k < end; ++k) {
        if (!dealt[list[k]].e.block) ++zeros;
      }
      if (plan.served[l] && zeros >= kWin && static_cast<long>(list.size() - pos[l]) > kWin) {
        for (int below = 0; below < l; ++below) {
          if (plan.served[below]) plan.pairable = false;
        }
        plan.split = true;
      }
    }
    return plan;
  };
  // Deal one planned step into the current record
  auto take = [&](const Serve& plan) {
    for (int l = 0; l < kLanes; ++l) {
      if (!plan.served[l]) continue;
      const auto& list = lane_list[l];
      std::size_t end = plan.end[l];
      if (static_cast<int>(tile.gated.size()) == rec) tile.gated.push_back(end > pos[l]);
      long left = static_cast<long>(list.size() - pos[l]);
      int zeros = 0;
      bool nonzero = false;
      for (std::size_t k = pos[l]; k < end; ++k) {
        if (dealt[list[k]].e.block) {
          nonzero = true;
        } else {
          ++zeros;
        }
      }
      std::size_t k = pos[l];
      while (zeros >= kWin && left > kWin) {
        for (int j = 0; j < kWin; ++j) rec_of[list[k++]] = rec;
        zeros -= kWin;
        left -= kWin;
        ++rec;
        tile.gated.push_back(true);
      }
      for (; k < end; ++k) rec_of[list[k]] = rec;
      if (!nonzero) leave_rec[l] = rec;
      pos[l] = end;
    }
  };
  // Whether each step can share a record with the next one
  std::vector<bool> eligible(times.size(), false);
  for (std::size_t t = 0; t < times.size(); ++t) {
    Serve first = plan(times[t]);
    for (int l = 0; l < kLanes; ++l) pos[l] = first.end[l];
    if (!first.pairable || t + 1 == times.size() || times[t + 1] != times[t] + 1) continue;
    Serve second = plan(times[t + 1]);
    bool pairs = !second.split;
    for (int l = 0; l < kLanes && pairs; ++l) {
      if (first.served[l] && second.served[l]) pairs = false;
    }
    eligible[t] = pairs;
  }
  std::fill(pos.begin(), pos.end(), 0);

  // Pair from the first step, as the decoder does with every window full. The decoder
  // decides from the windows of the cycle before. It therefore pairs neither the first record
  // of a tile nor a split step, and a lane dealt in the record of the cycle before must have
  // shown its next serve in that record's window.
  std::vector<std::size_t> record_pos(kLanes, 0);
  std::vector<bool> record_went(kLanes, false);
  std::vector<int> pair_recs;
  uint64_t last_time = 0;
  auto seen_before = [&](const Serve& first, const Serve& second) {
    for (int l = 0; l < kLanes; ++l) {
      if (!record_went[l] || (!first.served[l] && !second.served[l])) continue;
      std::size_t end = first.served[l] ? first.end[l] : second.end[l];
      if (end - record_pos[l] > static_cast<std::size_t>(kWin)) return false;
    }
    return true;
  };
  auto note_record = [&](const std::vector<std::size_t>& before) {
    for (int l = 0; l < kLanes; ++l) {
      record_went[l] = false;
      for (std::size_t k = before[l]; k < pos[l]; ++k) {
        if (rec_of[lane_list[l][k]] == rec) {
          record_went[l] = true;
          record_pos[l] = k;
          break;
        }
      }
    }
  };
  for (std::size_t t = 0; t < times.size(); ++t) {
    std::vector<std::size_t> before = pos;
    Serve first = plan(times[t]);
    bool pairs = eligible[t] && t > 0 && !first.split;
    if (pairs && times[t] == last_time + 1) {
      for (int l = 0; l < kLanes; ++l) pos[l] = first.end[l];
      Serve second = plan(times[t + 1]);
      pos = before;
      pairs = seen_before(first, second);
    }
    if (pairs) {
      take(first);
      Serve second = plan(times[t + 1]);
      take(second);
      step_end_rec.push_back(rec);
      step_end_rec.push_back(rec);
      pair_recs.push_back(rec);
      note_record(before);
      last_time = times[t + 1];
      ++t;
      ++rec;
      continue;
    }
    // A step with nothing one unit later still advances time by two when it could have paired
    bool alone = t + 1 == times.size() || times[t + 1] != times[t] + 1;
    bool skip = alone && t > 0 && !first.split && (times[t] != last_time + 1 || seen_before(first, Serve()));
    take(first);
    step_end_rec.push_back(rec);
    note_record(before);
    last_time = skip ? times[t] + 1 : times[t];
    ++rec;
  }
  tile.records = rec;
  tile.paired.assign(rec, false);
  for (int r : pair_recs) tile.paired[r] = true;
  for (int l = 0; l < kLanes; ++l) {
    for (int index : lane_list[l]) tile.stream_rec[l].push_back(rec_of[index]);
  }

  // Record of the first row-starting entry after each entry
  std::vector<int> row_end_rec(dealt.size(), kNever);
  int next_start = kNever;
  for (long i = static_cast<long>(dealt.size()) - 1; i >= 0; --i) {
    row_end_rec[i] = next_start;
    if (dealt[i].e.rows > 0) next_start = rec_of[i];
  }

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
      job.deal_rec = rec_of[list[k]];
      job.close_rec = job.deal_rec;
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
        if (d.e.len == kBlock) job.close_rec = row_end_rec[list[k]];
      }
      tile.jobs[l].push_back(job);
    }
    Job end{};
    end.tile_end = true;
    end.index = -1;
    end.deal_rec = leave_rec[l];
    end.close_rec = leave_rec[l];
    tile.jobs[l].push_back(end);
    // A held full block is settled at the latest by the lane's next item
    for (std::size_t k = 0; k + 1 < tile.jobs[l].size(); ++k) {
      Job& job = tile.jobs[l][k];
      job.close_rec = std::min(job.close_rec, tile.jobs[l][k + 1].deal_rec);
    }
  }

  // Visit the block entries dealt at one time that open a segment
  // The cursor and the lanes' job positions move past every entry of that time.
  auto segment_starts = [&](std::size_t& i, std::vector<std::size_t>& job_pos, uint64_t time,
                            const auto& visit) {
    for (; i < dealt.size() && dealt[i].time == time; ++i) {
      const Dealt& d = dealt[i];
      if (!d.e.block) continue;
      const Job& job = tile.jobs[d.lane][job_pos[d.lane]++];
      if (job.seg_first) visit(d);
    }
  };

  // Steps of the combiner order, empty ones included, then the tile end
  tile.steps_order.clear();
  if (tile.fmt == kFmtBlock) {
    std::vector<std::size_t> job_pos(kLanes, 0);
    std::size_t i = 0;
    for (std::size_t t = 0; t < times.size(); ++t) {
      Step step;
      step.time = times[t];
      step.pair_next = eligible[t];
      segment_starts(i, job_pos, times[t], [&](const Dealt& d) {
        step.mask |= 1u << d.lane;
        if (!(d.e.word & MW_SE_CONT)) step.start |= 1u << d.lane;
        step.row[d.lane] = d.row;
      });
      tile.steps_order.push_back(step);
    }
    Step end;
    end.tile_end = true;
    tile.steps_order.push_back(end);
  }

  // Combiner order: one entry per record that ends a step and starts a segment, then the tile
  // end. Entries are dealt in time order, so each record is a run of them, and the segments of
  // the record's later time are marked as phase 1.
  tile.order.clear();
  if (tile.fmt == kFmtBlock) {
    std::vector<std::size_t> job_pos(kLanes, 0);
    std::size_t i = 0;
    for (std::size_t t = 0; t < times.size(); ++t) {
      Order entry;
      entry.rec = step_end_rec[t];
      std::vector<int> dealt_lanes;
      for (; t < times.size() && step_end_rec[t] == entry.rec; ++t) {
        bool late = t > 0 && step_end_rec[t - 1] == entry.rec;
        segment_starts(i, job_pos, times[t], [&](const Dealt& d) {
          entry.mask |= 1u << d.lane;
          if (late) entry.phase |= 1u << d.lane;
          if (!(d.e.word & MW_SE_CONT)) entry.start |= 1u << d.lane;
          entry.row[d.lane] = d.row;
          dealt_lanes.push_back(d.lane);
        });
      }
      --t;
      // The entry's reading order, phase 0 lanes rising then phase 1 lanes rising, must be the
      // dealing order
      std::vector<int> read_lanes;
      for (int pass = 0; pass < 2; ++pass) {
        for (int l = 0; l < kLanes; ++l) {
          if (((entry.mask >> l) & 1) && (((entry.phase >> l) & 1) == static_cast<uint32_t>(pass))) {
            read_lanes.push_back(l);
          }
        }
      }
      if (read_lanes != dealt_lanes) {
        std::printf("FAIL: model order entry of record %d does not read in dealing order\n", entry.rec);
        std::exit(1);
      }
      if (entry.mask) tile.order.push_back(entry);
    }
    Order end;
    end.tile_end = true;
    end.rec = tile.records - 1;
    tile.order.push_back(end);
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
          entries.push_back(MW_SE_EMPTY_RUN(take));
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
        entries.push_back(static_cast<uint16_t>((first ? 0 : MW_SE_CONT) | take));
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

  // Reset for four cycles, then take jobs in one format
  Bench(uint64_t seed, bool fmt) : Bench(seed) {
    reset(4);
    set_fmt(fmt);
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
  int hold_lane = -1;
  bool hold_order = false;
  bool present_in_reset = false;

  void set_fmt(bool fmt) { fmt_ = fmt; }

  // Queue a tile, numbering its records after those of the tiles before it
  void queue_tile(const Tile& tile) {
    auto shift = [&](int rec) { return rec == kNever ? kNever : rec + rec_base_; };
    tiles_.push_back(tile);
    pending_.push_back(tiles_.size() - 1);
    for (int l = 0; l < kLanes; ++l) {
      for (uint16_t word : tile.stream[l]) stream_[l].push_back(word);
      for (int rec : tile.stream_rec[l]) stream_rec_[l].push_back(shift(rec));
      for (Job job : tile.jobs[l]) {
        job.deal_rec = shift(job.deal_rec);
        job.close_rec = shift(job.close_rec);
        expect_job_[l].push_back({tiles_.size() - 1, job});
      }
    }
    if (tile.last_col) mark_tiles_.push_back(tiles_.size() - 1);
    for (Order entry : tile.order) {
      entry.rec = shift(entry.rec);
      expect_order_.push_back(entry);
    }
    for (const Step& step : tile.steps_order) expect_steps_.push_back(step);
    rec_base_ += tile.records;
  }

  // Find the record at which the held port halts the decoder
  void arm_halt() {
    halt_rec_ = kNever;
    if (hold_lane >= 0 && expect_job_[hold_lane].size() > static_cast<std::size_t>(kJobRoom)) {
      halt_rec_ = expect_job_[hold_lane][kJobRoom].job.deal_rec;
    }
    if (hold_order && expect_order_.size() > static_cast<std::size_t>(kOrderRoom)) {
      halt_rec_ = expect_order_[kOrderRoom].rec;
    }
  }

  // Run until nothing has moved for a while
  void run_until_quiet(uint64_t quiet, uint64_t limit) {
    uint64_t start = cycle_;
    last_activity_ = cycle_;
    while (cycle_ - last_activity_ < quiet && cycle_ - start < limit && failures_ == 0) step();
    if (cycle_ - start >= limit) fail("decoder still busy while a port is held");
  }

  // Every segment closed by a record up to the halted one has been sent
  void check_halt() {
    for (int l = 0; l < kLanes; ++l) {
      if (l == hold_lane) continue;
      for (const Expected& want : expect_job_[l]) {
        if (want.job.deal_rec < halt_rec_ && want.job.close_rec <= halt_rec_) {
          char text[160];
          std::snprintf(text, sizeof text,
                        "lane %d job of row %d (end=%d) settled by record %d but not sent, halted at %d", l,
                        want.job.row, want.job.tile_end, want.job.close_rec, halt_rec_);
          fail(text);
          break;
        }
      }
    }
    if (!hold_order && !expect_order_.empty() && expect_order_.front().rec < halt_rec_) {
      fail("order entry of record " + std::to_string(expect_order_.front().rec) + " not sent, halted at " +
           std::to_string(halt_rec_));
    }
  }

  // Show only the entries of the records up to a limit, so that the decoder waits on input
  void starve_after(int rec) { deal_limit_ = rec; }

  // Every segment settled by the records dealt so far has been sent
  void check_settled() {
    for (int l = 0; l < kLanes; ++l) {
      if (!expect_job_[l].empty() && expect_job_[l].front().job.close_rec <= deal_limit_) {
        const Job& job = expect_job_[l].front().job;
        char text[160];
        std::snprintf(text, sizeof text,
                      "lane %d job of row %d (end=%d) settled by record %d but not sent, input stops after %d",
                      l, job.row, job.tile_end, job.close_rec, deal_limit_);
        fail(text);
      }
    }
    if (!expect_order_.empty() && expect_order_.front().rec <= deal_limit_) {
      fail("order entry of record " + std::to_string(expect_order_.front().rec) + " not sent, input stops after " +
           std::to_string(deal_limit_));
    }
  }

  void release() {
    hold_lane = -1;
    hold_order = false;
    halt_rec_ = -1;
    deal_limit_ = -1;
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
      stream_rec_[l].clear();
      expect_job_[l].clear();
      kept_[l] = 0;
    }
    tiles_.clear();
    pending_.clear();
    mark_tiles_.clear();
    expect_order_.clear();
    expect_steps_.clear();
    rec_base_ = 0;
    halt_rec_ = -1;
    deal_limit_ = -1;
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
    bool order_done = starve_percent ? expect_steps_.empty() : expect_order_.empty();
    return mark_tiles_.empty() && order_done && dut_->idle;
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

  bool passes(uint64_t limit) { return run_until_drained(limit) && failures_ == 0; }

  // Error cases
  bool error_seen_ = false;
  int error_lane_seen_ = -1;
  long bad_index_ = -1;

  uint64_t first_pop = 0;
  uint64_t last_pop = 0;
  uint64_t pop_cycles = 0;
  uint64_t first_order = 0;
  uint64_t first_job = 0;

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
      if (deal_limit_ >= 0) {
        int shown = 0;
        while (shown < visible && stream_rec_[l][shown] <= deal_limit_) ++shown;
        visible = shown;
      }
      // Starve only the entries not yet shown. The stream FIFO never takes back an entry it
      // has shown, and the decoder's pairing decision relies on that.
      if (starve_percent && static_cast<int>(rng_() % 100) < starve_percent) {
        visible = std::max(kept_[l], std::min<int>(visible, static_cast<int>(rng_() % (kWin + 1))));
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
      put(dut_->m_ljob_ready, l, 1, ready && l != hold_lane);
    }
    dut_->m_rmark_ready = !(mark_stall_percent && static_cast<int>(rng_() % 100) < mark_stall_percent);
    dut_->m_order_ready = !(order_stall_percent && static_cast<int>(rng_() % 100) < order_stall_percent) &&
                          !hold_order;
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
      kept_[l] = std::max(0, visible_[l] - pop);
      for (int j = 0; j < pop && !stream_[l].empty(); ++j) {
        stream_[l].pop_front();
        stream_rec_[l].pop_front();
      }
      if (pop) any_pop = true;
    }
    if (any_pop) {
      last_activity_ = cycle_;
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
      last_activity_ = cycle_;
      if (!first_job) first_job = cycle_;
      if (halt_rec_ >= 0 && (want.deal_rec >= halt_rec_ || want.close_rec > halt_rec_)) {
        fail("lane " + std::to_string(l) + " sent a job past the halted record " + std::to_string(halt_rec_));
      }
      if (deal_limit_ >= 0 && want.close_rec > deal_limit_) {
        fail("lane " + std::to_string(l) + " sent a job not settled by record " + std::to_string(deal_limit_));
      }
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
    if (dut_->m_rmark_valid && dut_->m_rmark_ready) {
      last_activity_ = cycle_;
      check_mark();
    }
    // Combiner order
    if (dut_->m_order_valid && dut_->m_order_ready) check_order();
    // Errors
    if (dut_->m_err_valid) {
      if (error_seen_) fail("second error pulse");
      error_seen_ = true;
      error_lane_seen_ = dut_->m_err_lane;
    }
  }

  // Match one part of an order entry with a step
  bool step_matches(const Step& step, uint32_t part, uint64_t start) {
    if (step.tile_end || step.mask != part || step.start != (start & part)) return false;
    for (int l = 0; l < kLanes; ++l) {
      if (((part >> l) & 1) && static_cast<int>(get(dut_->m_order_row, l * kRowW, kRowW)) != step.row[l]) {
        return false;
      }
    }
    return true;
  }

  // With input gaps the decoder pairs fewer steps than the model, and a step left unpaired can
  // pair with the step after it. An entry is therefore checked step by step. Its phase 0
  // segments are one step and its phase 1 segments the step one unit later, and the two steps
  // must be able to share a record.
  void check_order_steps(uint32_t mask, uint64_t start, uint32_t phase, bool tile_end) {
    auto skip_empty = [&]() {
      while (!expect_steps_.empty() && !expect_steps_.front().tile_end && expect_steps_.front().mask == 0) {
        last_step_ = expect_steps_.front();
        expect_steps_.pop_front();
      }
    };
    auto take = [&]() {
      last_step_ = expect_steps_.front();
      expect_steps_.pop_front();
    };
    skip_empty();
    if (expect_steps_.empty()) {
      fail("unexpected combiner order entry");
      return;
    }
    if (tile_end) {
      if (!expect_steps_.front().tile_end || mask) fail("order tile end out of place");
      take();
      last_step_ = Step();
      return;
    }
    uint32_t early = mask & ~phase;
    uint32_t late = mask & phase;
    if (early) {
      Step first = expect_steps_.front();
      if (!step_matches(first, early, start)) {
        fail("order entry phase 0 segments differ from the step at time " + std::to_string(first.time));
        return;
      }
      take();
      if (!late) return;
      if (expect_steps_.empty() || !first.pair_next || expect_steps_.front().time != first.time + 1 ||
          !step_matches(expect_steps_.front(), late, start)) {
        fail("order entry phase 1 segments differ from a step that can pair with time " + std::to_string(first.time));
        return;
      }
      take();
      return;
    }
    Step previous = last_step_;
    if (!step_matches(expect_steps_.front(), late, start) || previous.mask != 0 || !previous.pair_next ||
        previous.time + 1 != expect_steps_.front().time) {
      fail("order entry with phase 1 segments only differs from the model at time " +
           std::to_string(expect_steps_.front().time));
      return;
    }
    take();
  }

  void check_order() {
    last_activity_ = cycle_;
    if (!first_order) first_order = cycle_;
    uint64_t mask = get(dut_->m_order_mask, 0, kLanes);
    uint64_t start = get(dut_->m_order_start, 0, kLanes);
    uint64_t phase = get(dut_->m_order_phase, 0, kLanes);
    bool tile_end = dut_->m_order_tile_end;
    if (starve_percent) {
      check_order_steps(static_cast<uint32_t>(mask), start, static_cast<uint32_t>(phase), tile_end);
      return;
    }
    if (expect_order_.empty()) {
      fail("unexpected combiner order entry");
      return;
    }
    Order want = expect_order_.front();
    expect_order_.pop_front();
    if (halt_rec_ >= 0 && want.rec >= halt_rec_) {
      fail("order entry sent past the halted record " + std::to_string(halt_rec_));
    }
    if (deal_limit_ >= 0 && want.rec > deal_limit_) {
      fail("order entry sent before its step was dealt, input stops after " + std::to_string(deal_limit_));
    }
    bool match = mask == want.mask && start == want.start && phase == want.phase && tile_end == want.tile_end;
    for (int l = 0; l < kLanes && match; ++l) {
      if ((mask >> l) & 1) match = static_cast<int>(get(dut_->m_order_row, l * kRowW, kRowW)) == want.row[l];
    }
    if (!match) {
      std::string text = "order entry got mask " + std::to_string(mask) + " start " + std::to_string(start) +
                         " phase " + std::to_string(phase) + " end " + std::to_string(tile_end) + " rows";
      for (int l = 0; l < kLanes; ++l) {
        if ((mask >> l) & 1) text += " " + std::to_string(get(dut_->m_order_row, l * kRowW, kRowW));
      }
      text += ", want mask " + std::to_string(want.mask) + " start " + std::to_string(want.start) + " phase " +
              std::to_string(want.phase) + " end " + std::to_string(want.tile_end) + " rows";
      for (int l = 0; l < kLanes; ++l) {
        if ((want.mask >> l) & 1) text += " " + std::to_string(want.row[l]);
      }
      fail(text);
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
  std::deque<int> stream_rec_[kLanes];
  std::deque<Expected> expect_job_[kLanes];
  std::deque<std::size_t> mark_tiles_;
  std::deque<Order> expect_order_;
  std::deque<Step> expect_steps_;
  Step last_step_;
  int rec_base_ = 0;
  int halt_rec_ = -1;
  int deal_limit_ = -1;
  uint64_t last_activity_ = 0;
  int visible_[kLanes] = {};
  int kept_[kLanes] = {};  // entries shown last cycle and not popped
  int mark_upto_ = 0;
  std::vector<bool> mark_reported_;
};

int total_failures = 0;

// Stop at the first failed case when MW_STOP_AT_FAILURE is set, as a mutant run does
void report(const char* name, bool ok) {
  std::printf("  %-56s %s\n", name, ok ? "ok" : "FAILED");
  std::fflush(stdout);
  if (ok) return;
  ++total_failures;
  const char* stop = std::getenv("MW_STOP_AT_FAILURE");
  if (stop && *stop && std::string(stop) != "0") {
    std::printf("FAIL: stopping after the first failed case\n");
    std::exit(1);
  }
}

Tile tile_of(bool fmt, const std::vector<uint16_t>& entries) {
  Tile tile;
  tile.fmt = fmt;
  tile.width = 64;
  tile.xbase = 32;
  tile.last_col = true;
  deal(tile, entries);
  return tile;
}

// Random multi-tile jobs in one format
bool run_random(uint64_t seed, bool fmt, int tiles, int starve, int stall) {
  Bench bench(seed, fmt);
  std::mt19937_64 rng(seed * 7919 + 1);
  bench.starve_percent = starve;
  bench.job_stall_percent = stall;
  bench.mark_stall_percent = stall;
  bench.order_stall_percent = stall;
  for (int t = 0; t < tiles; ++t) bench.queue_tile(make_random_tile(rng, fmt, rng() % 2));
  return bench.passes(200000);
}

// Empty runs of 1 and 16,383 rows at the ends of a tile and of a lane
bool run_runs(uint64_t seed, bool fmt) {
  Bench bench(seed, fmt);
  bench.starve_percent = 20;
  bench.job_stall_percent = 10;
  bench.order_stall_percent = 30;
  uint16_t one = MW_SE_EMPTY_RUN(1);
  uint16_t most = MW_SE_EMPTY_RUN(kMaxRun);
  uint16_t row = fmt == kFmtRow ? 20 : 8;
  std::vector<uint16_t> lane_start;
  for (int l = 0; l < kLanes - 1; ++l) lane_start.push_back(static_cast<uint16_t>(3 + l % 6));
  // Tile start and end, and the start and end of lanes 0 and 1
  bench.queue_tile(tile_of(fmt, {most, 5}));
  bench.queue_tile(tile_of(fmt, {3, most}));
  bench.queue_tile(tile_of(fmt, {one, 5, 7, one}));
  // Lane start: runs as the first entry of the last lane
  {
    std::vector<uint16_t> entries = lane_start;
    entries.push_back(one);
    entries.push_back(row);
    entries.push_back(4);
    bench.queue_tile(tile_of(fmt, entries));
    // Keep the row tile within 16,384 rows
    entries = lane_start;
    entries.push_back(MW_SE_EMPTY_RUN(kMaxRun - kLanes));
    entries.push_back(2);
    bench.queue_tile(tile_of(fmt, entries));
  }
  // Lane end: a lane whose last entry is a run, after others finished
  {
    std::vector<uint16_t> entries;
    for (int l = 0; l < kLanes; ++l) entries.push_back(static_cast<uint16_t>(1 + l % 8));
    entries.push_back(one);
    entries.push_back(2);
    entries.push_back(one);
    bench.queue_tile(tile_of(fmt, entries));
    entries.pop_back();
    entries.push_back(MW_SE_EMPTY_RUN(kMaxRun - kLanes - 2));
    bench.queue_tile(tile_of(fmt, entries));
  }
  // Zero-length rows among runs
  bench.queue_tile(tile_of(fmt, {0, 0, one, 0, 6, 0, one, 0}));
  return bench.passes(400000);
}

// Rows longer than the others and many zero-type entries on one lane
bool run_long(uint64_t seed, bool fmt) {
  Bench bench(seed, fmt);
  std::mt19937_64 rng(seed);
  bench.starve_percent = 10;
  bench.order_stall_percent = 20;
  std::vector<int> rows;
  rows.push_back(fmt == kFmtRow ? 256 : 200);
  for (int r = 0; r < 60; ++r) rows.push_back(r % 3 == 0 ? 0 : 1 + r % 5);
  rows.push_back(fmt == kFmtRow ? 250 : 97);
  for (int r = 0; r < 40; ++r) rows.push_back(0);
  for (int r = 0; r < 30; ++r) rows.push_back(1);
  bench.queue_tile(make_tile(rng, fmt, rows, 256, 0, true));
  bench.queue_tile(make_tile(rng, fmt, rows, 256, 100, true));
  bench.queue_tile(make_tile(rng, fmt, rows, 256, 30, false));
  return bench.passes(100000);
}

// Every lane tied on every step: one step per cycle in either format
bool run_tied(uint64_t seed, bool fmt) {
  Bench bench(seed, fmt);
  std::mt19937_64 rng(seed);
  const int steps = 64;
  std::vector<int> rows(steps * kLanes, 1);
  bench.queue_tile(make_tile(rng, fmt, rows, 32, 0, true));
  bool ok = bench.passes(10000);
  uint64_t span = bench.last_pop - bench.first_pop + 1;
  std::printf("    %d lanes tied, %s format: %d steps in %llu cycles\n", kLanes,
              fmt == kFmtBlock ? "block" : "row", steps, static_cast<unsigned long long>(span));
  if (fmt == kFmtBlock) {
    std::printf("    first order entry offered %llu cycles and first lane job %llu cycles after the first step\n",
                static_cast<unsigned long long>(bench.first_order - bench.first_pop),
                static_cast<unsigned long long>(bench.first_job - bench.first_pop));
  }
  return ok && span == static_cast<uint64_t>(steps);
}

// Full blocks on lanes whose finish times cover the residues modulo eight, so that nearly
// every unit of time serves a lane. The decoder must pop its entries in exactly the model's
// records that hold entries, one per cycle, and most of them hold two steps.
bool run_blocks(uint64_t seed) {
  Bench bench(seed, kFmtBlock);
  std::vector<uint16_t> entries;
  for (int l = 0; l < kLanes; ++l) entries.push_back(static_cast<uint16_t>(1 + l % kBlock));
  for (int r = 0; r < 24 * kLanes; ++r) {
    entries.push_back(0x0008);
    entries.push_back(0x8008);
  }
  Tile tile = tile_of(kFmtBlock, entries);
  bench.queue_tile(tile);
  bool ok = bench.passes(20000);
  std::vector<int> popping;
  for (int l = 0; l < kLanes; ++l) popping.insert(popping.end(), tile.stream_rec[l].begin(), tile.stream_rec[l].end());
  std::sort(popping.begin(), popping.end());
  popping.erase(std::unique(popping.begin(), popping.end()), popping.end());
  int steps = 0;
  for (const Step& step : tile.steps_order) steps += step.tile_end ? 0 : 1;
  std::printf("    %d lanes on blocks of eight: %d steps in %llu serving cycles (model %zu), %.2f steps per cycle\n",
              kLanes, steps, static_cast<unsigned long long>(bench.pop_cycles), popping.size(),
              static_cast<double>(steps) / static_cast<double>(bench.pop_cycles));
  return ok && bench.pop_cycles == popping.size() && 2 * bench.pop_cycles < static_cast<uint64_t>(steps) + 16;
}

// Hold one lane's jobs or the order port until the decoder halts, check that every segment
// settled by a record up to the halted one has been sent, then release and drain
bool run_held(uint64_t seed, bool fmt, const std::vector<Tile>& tiles, int lane, bool order) {
  Bench bench(seed, fmt);
  bench.hold_lane = lane;
  bench.hold_order = order;
  for (const Tile& tile : tiles) bench.queue_tile(tile);
  bench.arm_halt();
  bench.run_until_quiet(600, 100000);
  bench.check_halt();
  bench.release();
  return bench.passes(100000);
}

// The lanes holding full blocks of row A wait for their next entries at time 8. The row ends
// at time 1, when the last lane starts the next row with a row start, a zero-length row or an
// empty run, and that lane's held jobs halt the decoder at time 5.
bool run_close_lane(uint64_t seed, uint16_t ender) {
  std::vector<uint16_t> entries = {0x0008};
  for (int l = 1; l < kLanes - 1; ++l) entries.push_back(0x8008);
  entries.push_back(0x8001);
  if (ender != 0x0001) entries.push_back(ender);
  for (int r = 0; r < 8; ++r) entries.push_back(0x0001);
  for (int r = 0; r < 2 * kLanes; ++r) entries.push_back(0x0003);
  return run_held(seed, kFmtBlock, {tile_of(kFmtBlock, entries)}, kLanes - 1, false);
}

// One row of full blocks on every lane for eight rounds. Lane 0 halts the decoder in the
// sixth round, whose entries continue the segments the other lanes hold open.
bool run_close_next(uint64_t seed) {
  std::vector<uint16_t> entries = {0x0008};
  for (int b = 1; b < 8 * kLanes; ++b) entries.push_back(0x8008);
  for (int r = 0; r < 2 * kLanes; ++r) entries.push_back(0x0005);
  return run_held(seed, kFmtBlock, {tile_of(kFmtBlock, entries)}, 0, false);
}

// Lanes 0 to 2 take full blocks of row A at times 1 to 3 and wait until time 9. Lane 3 ends
// the row at time 8 in the fifth order entry, which halts on a full order queue.
bool run_close_order(uint64_t seed) {
  std::vector<uint16_t> entries = {0x0001, 0x0002, 0x0003};
  for (int l = 3; l < kLanes; ++l) entries.push_back(0x0008);
  entries.push_back(0x0008);
  entries.push_back(0x8008);
  entries.push_back(0x8008);
  for (int l = 3; l < kLanes; ++l) entries.push_back(0x0001);
  for (int r = 0; r < 3 * kLanes; ++r) entries.push_back(0x0002);
  return run_held(seed, kFmtBlock, {tile_of(kFmtBlock, entries)}, -1, true);
}

// Stop the input after random records and check that nothing settled waits for more input
bool run_starved(uint64_t seed, bool fmt) {
  std::mt19937_64 rng(seed * 15485863 + 5);
  Bench bench(seed, fmt);
  std::vector<bool> gated;
  std::vector<bool> paired;
  for (int t = 0; t < 3; ++t) {
    Tile tile = make_random_tile(rng, fmt, rng() % 2);
    gated.insert(gated.end(), tile.gated.begin(), tile.gated.end());
    paired.insert(paired.end(), tile.paired.begin(), tile.paired.end());
    bench.queue_tile(tile);
  }
  // Stop only where the next record needs an entry; a lane with nothing left leaves without one.
  // The lane that waits for input is not ready in the cycle its entry arrives, so the decoder
  // cannot pair there, and a record of two steps is not a place to stop.
  int records = static_cast<int>(gated.size());
  for (int stop = static_cast<int>(rng() % 8); stop + 1 < records && bench.failures() == 0;
       stop += 1 + static_cast<int>(rng() % 24)) {
    if (!gated[stop + 1] || paired[stop + 1]) continue;
    bench.starve_after(stop);
    bench.run_until_quiet(600, 100000);
    bench.check_settled();
  }
  bench.release();
  return bench.passes(100000);
}

// Random tiles with one lane or the order port held
bool run_close_random(uint64_t seed, bool fmt, bool order) {
  std::mt19937_64 rng(seed * 104729 + 3);
  std::vector<Tile> tiles;
  for (int t = 0; t < 3; ++t) tiles.push_back(make_random_tile(rng, fmt, rng() % 2));
  int lane = order ? -1 : static_cast<int>(rng() % kLanes);
  return run_held(seed, fmt, tiles, lane, order);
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

// Wait up to 100 cycles for the raised abort to leave the decoder idle, then release it
void release_abort_at_idle(Bench& bench) {
  int wait = 0;
  while (!bench.idle() && wait < 100) {
    bench.step();
    ++wait;
  }
  bench.step();
  bench.set_abort(false);
  if (!bench.idle()) bench.fail("not idle after abort");
}

// Length errors are reported before the bad entry's job
bool run_fault(uint64_t seed, Fault fault) {
  bool fmt = (fault == Fault::kBlockLength || fault == Fault::kContAfterShort ||
              fault == Fault::kContAtStart)
                 ? kFmtBlock
                 : kFmtRow;
  Bench bench(seed, fmt);
  std::mt19937_64 rng(seed);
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
      entries[middle] = static_cast<uint16_t>((entries[middle] & MW_SE_CONT) | 9);
      bad = static_cast<long>(middle);
      break;
    case Fault::kRunZero:
      entries.insert(entries.begin() + middle, MW_SE_EMPTY_RUN(0));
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
  // A short row count belongs to no lane, so its record's unit detail is 0
  if (fault == Fault::kRowsShort) lane = 0;
  if (bench.error_lane_seen_ != lane) {
    bench.fail("error on lane " + std::to_string(bench.error_lane_seen_) + " want " + std::to_string(lane));
  }
  // Give queued jobs time to appear, then abort
  for (int i = 0; i < 60; ++i) bench.step();
  bench.set_abort(true);
  release_abort_at_idle(bench);
  bench.clear_model();
  bench.bad_index_ = -1;
  // The decoder must run again after the abort
  bench.queue_tile(make_tile(rng, fmt, rows, 64, 30, true));
  return bench.passes(20000);
}

// Abort with the model cleared, wait for idle and release the abort
void abort_to_idle(Bench& bench) {
  bench.set_abort(true);
  bench.clear_model();
  release_abort_at_idle(bench);
  bench.clear_model();
}

// Abort in mid-traffic, then a clean job
bool run_abort(uint64_t seed, bool fmt) {
  Bench bench(seed, fmt);
  std::mt19937_64 rng(seed);
  bench.starve_percent = 20;
  bench.job_stall_percent = 20;
  bench.order_stall_percent = 20;
  for (int t = 0; t < 3; ++t) bench.queue_tile(make_random_tile(rng, fmt, true));
  for (int i = 0; i < 150; ++i) bench.step();
  abort_to_idle(bench);
  bench.queue_tile(make_random_tile(rng, fmt, true));
  bench.step();
  if (bench.pending()) bench.fail("tile not taken in the first cycle after abort");
  return bench.passes(50000);
}

// Abort while lanes hold a row that spans them, then the same tile again
// The lanes take their jobs slowly, so the replay halts on full job queues while every
// lane's last row is still row 0. In the rerun the lanes above lane 0 start with a
// continuation of row 0, which must open a new segment.
bool run_abort_span(uint64_t seed) {
  Bench bench(seed, kFmtBlock);
  std::mt19937_64 rng(seed);
  std::vector<int> rows = {256, 12, 5, 20, 9, 30, 3, 16};
  Tile tile = make_tile(rng, kFmtBlock, rows, 256, 0, true);
  bench.job_stall_percent = 95;
  bench.queue_tile(tile);
  for (int i = 0; i < 60; ++i) bench.step();
  abort_to_idle(bench);
  bench.job_stall_percent = 0;
  bench.queue_tile(tile);
  return bench.passes(20000);
}

// Reset in mid-traffic, and a tile offered in the first cycle after reset
bool run_reset(uint64_t seed, bool fmt) {
  Bench bench(seed, fmt);
  std::mt19937_64 rng(seed);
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
  report("all lanes tied, row format, one step per cycle", run_tied(base, kFmtRow));
  report("all lanes tied, block format, one step per cycle", run_tied(base + 1, kFmtBlock));
  report("blocks of eight, two steps per cycle", run_blocks(base));
  report("close: row ended by a row start, lane held", run_close_lane(base, 0x0001));
  report("close: row ended by a zero-length row, lane held", run_close_lane(base, 0x0000));
  report("close: row ended by an empty run, lane held", run_close_lane(base, 0xC002));
  report("close: row ended in the halted step, order held", run_close_order(base));
  report("close: segments continued in the halted step, lane held", run_close_next(base));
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
    report((name + " row, lane held").c_str(), run_close_random(seed, kFmtRow, false));
    report((name + " block, lane held").c_str(), run_close_random(seed, kFmtBlock, false));
    report((name + " block, order held").c_str(), run_close_random(seed, kFmtBlock, true));
    report((name + " row, input stopped by record").c_str(), run_starved(seed, kFmtRow));
    report((name + " block, input stopped by record").c_str(), run_starved(seed, kFmtBlock));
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
  report("abort with a row held on every lane, then the same tile", run_abort_span(base + 7));
  report("reset in mid-traffic, row format", run_reset(base + 5, kFmtRow));
  report("reset in mid-traffic, block format", run_reset(base + 6, kFmtBlock));
  if (total_failures) {
    std::printf("FAIL: %d case(s) failed\n", total_failures);
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
