// Cross-lane combiner testbench

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "../host_fp.h"
#include "Vmw_comb.h"
#include "verilated.h"

#ifndef TB_LANES
#error "TB_LANES must be defined"
#endif

// Verilator renames the abort port because it is a C library name
#define abort_port __SYM__abort

namespace {

constexpr int kLanes = TB_LANES;
constexpr int kUpdRate = kLanes > 4 ? 2 : 1;
constexpr int kRowW = 15;
constexpr int kBlock = 8;
constexpr uint64_t kLatency = 30;

// Top-level timing of the paced profile, from the cycle account of make throughput
struct Pacing {
  const char *name;
  uint64_t replay_rate;  // units of finish time the decoder replays per cycle
  uint64_t lead;         // units the decoder may run ahead of the lanes (its lane job queues)
  uint64_t tail;         // cycles from the lanes passing a segment's end to its sum (lane and tree)
};
constexpr unsigned kDecoderQueue = 4;
constexpr unsigned kLaneBuffer = 32;

// The large build's decoder replays one unit per cycle on this matrix, and the small build's
// skips ahead. The tail is the lane's job to first product plus the last product to the sum.
constexpr uint64_t kReplayRate = kLanes > 4 ? 1 : 2;
constexpr uint64_t kTail = kLanes > 4 ? 52 : 53;
constexpr double kRateShare = 0.97;
constexpr uint64_t kPeakWindow = 32;

// Bit access on narrow and wide Verilator signals
template <typename T>
void put(T &sig, int lo, int width, uint64_t value) {
  const uint64_t mask = (width >= 64) ? ~0ULL : ((1ULL << width) - 1);
  uint64_t word = static_cast<uint64_t>(sig);
  word &= ~(mask << lo);
  word |= (value & mask) << lo;
  sig = static_cast<T>(word);
}

template <std::size_t N>
void put(VlWide<N> &sig, int lo, int width, uint64_t value) {
  for (int bit = 0; bit < width; ++bit) {
    const int pos = lo + bit;
    const uint32_t mask = 1u << (pos % 32);
    if ((value >> bit) & 1) {
      sig[pos / 32] |= mask;
    } else {
      sig[pos / 32] &= ~mask;
    }
  }
}

template <typename T>
uint64_t get(const T &sig, int lo, int width) {
  const uint64_t mask = (width >= 64) ? ~0ULL : ((1ULL << width) - 1);
  return (static_cast<uint64_t>(sig) >> lo) & mask;
}

template <std::size_t N>
uint64_t get(const VlWide<N> &sig, int lo, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; ++bit) {
    const int pos = lo + bit;
    value |= static_cast<uint64_t>((sig[pos / 32] >> (pos % 32)) & 1) << bit;
  }
  return value;
}

struct Order {
  uint64_t ready = 0;
  unsigned mask = 0;
  unsigned start = 0;
  unsigned phase = 0;
  unsigned row[kLanes] = {};
  bool tile_end = false;
};

struct Value {
  uint64_t data;
  unsigned row;
  bool tile_end;
  uint64_t ready;
  uint64_t end;
};

struct Segment {
  int lane;
  unsigned row;
  bool start;
  uint64_t value;
  uint64_t first_time;
  uint64_t end_time;
};

struct Tile {
  std::map<unsigned, uint64_t> expected;
  std::map<unsigned, unsigned> merges;
  std::vector<unsigned> rows;
  unsigned segments = 0;
};

struct Profile {
  const char *name;
  int tiles;
  int rows;
  int shape;  // 0 mixed, 1 three segments per row, 2 long rows, 3 single blocks, 4 target, 5 empty,
              // 6 one segment per row
  unsigned order_gap;
  unsigned value_gap;
  unsigned stall;
  bool abort_midway;
  bool paced;  // values and entries arrive when 16 products per cycle would make them
  bool phases;  // entries carry a second phase after their first
};

class Bench {
 public:
  explicit Bench(unsigned seed) : rng_(seed) { dut_ = new Vmw_comb; }
  ~Bench() {
    dut_->final();
    delete dut_;
  }

  unsigned errors() const { return errors_; }

  void reset(unsigned cycles) {
    dut_->rst_n = 0;
    dut_->abort_port = 0;
    for (unsigned i = 0; i < cycles; ++i) {
      drive_random();
      step();
    }
    quiet();
    step();
    dut_->rst_n = 1;
  }

  bool pass_through() {
    std::printf("comb: row format, %d ports passed straight through\n", kLanes);
    dut_->job_fmt = 0;
    dut_->abort_port = 0;
    uint64_t held = 0;
    for (int cycle = 0; cycle < 2000; ++cycle) {
      drive_held(held);
      dut_->clk = 0;
      dut_->eval();
      for (int lane = 0; lane < kLanes; ++lane) {
        bool same = get(dut_->m_upd_valid, lane, 1) == get(dut_->s_upd_valid, lane, 1) &&
                    get(dut_->s_upd_ready, lane, 1) == get(dut_->m_upd_ready, lane, 1) &&
                    get(dut_->m_upd_tile_end, lane, 1) == get(dut_->s_upd_tile_end, lane, 1) &&
                    get(dut_->m_upd_data, lane * 64, 64) == get(dut_->s_upd_data, lane * 64, 64) &&
                    get(dut_->m_upd_row, lane * kRowW, kRowW) ==
                        get(dut_->s_upd_row, lane * kRowW, kRowW);
        if (!same) return fail("row format port differs from its input");
      }
      held = get(dut_->s_upd_valid, 0, kLanes) & ~get(dut_->s_upd_ready, 0, kLanes);
      dut_->clk = 1;
      dut_->eval();
      ++cycle_;
    }

    // Let the stalled transfers go before the inputs fall
    drive_held(held);
    put(dut_->m_upd_ready, 0, kLanes, (1ULL << kLanes) - 1);
    step();
    quiet();
    step();
    if (!dut_->idle) return fail("not idle in the row format");
    std::printf("comb: row format passed, 2000 cycles\n");
    return true;
  }

  bool run(const Profile &profile, bool b32, const Pacing *pacing = nullptr) {
    dut_->job_fmt = 1;
    dut_->job_prec = b32;
    pacing_ = profile.paced ? pacing : nullptr;
    replay_ = 0;
    lanes_ = 0;
    decoder_halts_ = 0;
    lane_holds_ = 0;
    for (int lane = 0; lane < kLanes; ++lane) stamped_[lane] = 0;
    generate(profile, b32);
    std::printf("comb: phase %s %s: %d tiles, %zu order entries, %u segments (%u in phase 1), "
                "%u rows\n",
                profile.name, b32 ? "b32" : "b64", profile.tiles, orders_.size(),
                total_segments_, late_segments_, total_rows_);
    const uint64_t start = cycle_;
    rows_out_ = 0;
    merges_out_ = 0;
    recent_rows_.clear();
    peak_rows_ = 0;
    const unsigned abort_after = profile.abort_midway ? total_rows_ / 2 : ~0u;
    unsigned rows_seen = 0;
    while (current_tile_ < tiles_.size()) {
      if (cycle_ - start > 400000) return fail("timeout");
      drive(profile, cycle_ - start);
      step();
      for (int port = 0; port < kLanes; ++port) {
        if (!out_fire_[port]) continue;
        if (!check_output(port)) return false;
        if (!out_tile_end_[port]) ++rows_seen;
      }
      if (rows_seen >= abort_after) return abort_midway(rows_seen);
    }
    const uint64_t cycles = cycle_ - start;
    if (!wait_idle()) return false;
    std::printf("comb: %u rows checked in %llu cycles: %.2f segments, %.2f merges, %.2f rows "
                "per cycle\n",
                total_rows_, static_cast<unsigned long long>(cycles),
                double(total_segments_) / cycles,
                double(total_segments_ - total_rows_) / cycles, double(total_rows_) / cycles);
    last_merge_rate_ = double(window_end_.second - window_start_.second) /
                       double(window_end_.first - window_start_.first);
    last_row_rate_ = double(total_rows_ * 9 / 10 - total_rows_ / 10) /
                     double(window_end_.first - window_start_.first);
    if (pacing_) {
      std::printf("comb: paced arrival, %s: %llu cycles against %llu for the lanes alone (%.1f%%), "
                  "decoder halted %llu cycles, lanes held %llu cycles\n",
                  pacing_->name, static_cast<unsigned long long>(cycles),
                  static_cast<unsigned long long>(ideal_cycles_), 100.0 * ideal_cycles_ / cycles,
                  static_cast<unsigned long long>(decoder_halts_),
                  static_cast<unsigned long long>(lane_holds_));
      last_paced_ = double(ideal_cycles_) / cycles;
    }
    return errors_ == 0;
  }

  double last_merge_rate() const { return last_merge_rate_; }
  double last_row_rate() const { return last_row_rate_; }
  double peak_row_rate() const { return double(peak_rows_) / kPeakWindow; }
  double last_paced() const { return last_paced_; }

 private:
  // Stop at the first error when MW_STOP_AT_FAILURE is set, as a mutant run does
  bool fail(const char *what) {
    std::printf("comb: error at cycle %llu: %s\n", static_cast<unsigned long long>(cycle_), what);
    ++errors_;
    const char *stop = std::getenv("MW_STOP_AT_FAILURE");
    if (stop && *stop && std::string(stop) != "0") {
      std::printf("comb: FAIL, stopping after the first error\n");
      std::exit(1);
    }
    return false;
  }

  uint64_t random_value(bool b32) {
    const unsigned pick = rng_() % 1000;
    const uint64_t sign = rng_() & 1;
    if (b32) {
      uint32_t bits;
      if (pick < 10) {
        bits = 0;
      } else if (pick < 16) {
        bits = 0x7F800000;
      } else if (pick < 20) {
        bits = 0x7F800000 | (1 + rng_() % 0x3FFFFF);
      } else if (pick < 60) {
        bits = rng_() & 0x7FFFFF;
      } else if (pick < 80) {
        bits = 0x7F000000 | (rng_() & 0x7FFFFF);
      } else {
        bits = ((127 - 6 + rng_() % 12) << 23) | (rng_() & 0x7FFFFF);
      }
      return static_cast<uint64_t>(bits | (sign << 31));
    }
    uint64_t bits;
    if (pick < 10) {
      bits = 0;
    } else if (pick < 16) {
      bits = 0x7FF0000000000000ULL;
    } else if (pick < 20) {
      bits = 0x7FF0000000000000ULL | (1 + rng_() % 0x7FFFFFFFFFFFFULL);
    } else if (pick < 60) {
      bits = rng_() & 0xFFFFFFFFFFFFFULL;
    } else if (pick < 80) {
      bits = 0x7FE0000000000000ULL | (rng_() & 0xFFFFFFFFFFFFFULL);
    } else {
      bits = ((1023 - 6 + rng_() % 12) << 52) | (rng_() & 0xFFFFFFFFFFFFFULL);
    }
    return bits | (sign << 63);
  }

  unsigned row_length(const Profile &profile, int index, int long_row) {
    if (index == long_row && profile.shape == 4) return profile.rows * 28 / 3;
    if (index == long_row) return kLanes * kBlock * (2 + rng_() % 3) + rng_() % kBlock;
    switch (profile.shape) {
      case 1:
        return 2 * kBlock + 1 + rng_() % kBlock;
      case 2:
        return (rng_() % 3 == 0) ? kLanes * kBlock + rng_() % (kLanes * kBlock) : rng_() % 20;
      case 3:
        return (rng_() % 8 == 0) ? 0 : 1 + rng_() % kBlock;
      case 4:
        return 8 + rng_() % 41;
      case 5:
        return 0;
      case 6:
        return 1 + rng_() % kBlock;
      default:
        break;
    }
    const unsigned pick = rng_() % 100;
    if (pick < 15) return 0;
    if (pick < 40) return 1 + rng_() % kBlock;
    return rng_() % 101;
  }

  // Deal one tile and list its segments in global order
  void deal_tile(const Profile &profile, bool b32) {
    std::vector<unsigned> finish(kLanes, 0);
    std::vector<int> lane_row(kLanes, -1);
    std::vector<Segment> segments;
    std::vector<std::vector<size_t>> lane_segments(kLanes);
    const bool has_long = profile.shape == 0 || profile.shape == 1 || profile.shape == 4;
    const int long_row = has_long ? int(rng_() % profile.rows) : -1;
    for (int row = 0; row < profile.rows; ++row) {
      unsigned left = row_length(profile, row, long_row);
      bool first = true;
      while (left > 0) {
        const unsigned length = std::min<unsigned>(left, kBlock);
        left -= length;
        int lane = 0;
        for (int other = 1; other < kLanes; ++other) {
          if (finish[other] < finish[lane]) lane = other;
        }
        const uint64_t begin = finish[lane];
        finish[lane] += length;
        if (lane_row[lane] != row) {
          lane_row[lane] = row;
          lane_segments[lane].push_back(segments.size());
          segments.push_back({lane, unsigned(row), first, random_value(b32), begin, 0});
        }
        segments[lane_segments[lane].back()].end_time = finish[lane];
        first = false;
      }
    }

    // Fold every row left to right in global order
    Tile tile;
    tile.segments = segments.size();
    for (const Segment &segment : segments) {
      auto found = tile.expected.find(segment.row);
      if (found == tile.expected.end()) {
        tile.expected[segment.row] = segment.value;
        tile.merges[segment.row] = 0;
      } else {
        found->second = add_bits(b32, found->second, segment.value);
        ++tile.merges[segment.row];
      }
    }
    for (const auto &row : tile.expected) tile.rows.push_back(row.first);
    total_segments_ += segments.size();
    total_rows_ += tile.expected.size();
    tiles_.push_back(tile);

    // Cut the global order into entries of two phases, with lanes rising inside each phase
    // and at most one segment per lane. Lanes without a segment carry a random phase bit.
    Order entry;
    int last_lane = -1;
    bool late = false;
    uint64_t entry_window = 0;
    const bool random_cuts = profile.shape != 1 && profile.shape != 4 && profile.shape != 6;
    const bool two_units = pacing_ && pacing_->replay_rate == 2;
    for (const Segment &segment : segments) {
      const unsigned bit = 1u << segment.lane;
      bool cut = (entry.mask & bit) != 0;
      bool switch_phase = false;
      if (two_units) {
        // One entry per two units of finish time, the later unit in phase 1
        const bool odd = segment.first_time % 2 == 1;
        cut = cut || (entry.mask != 0 && segment.first_time / 2 != entry_window) ||
              (segment.lane <= last_lane && late == odd);
        switch_phase = odd && !late;
      } else if (!cut && segment.lane <= last_lane) {
        if (profile.phases && !late && rng_() % 4 != 0) {
          switch_phase = true;
        } else {
          cut = true;
        }
      } else if (!cut && profile.phases && !late && entry.mask != 0 && rng_() % 8 == 0) {
        switch_phase = true;
      }
      if (random_cuts && rng_() % 4 == 0) cut = true;
      if (entry.mask != 0 && cut) {
        orders_.push_back(entry);
        entry = Order();
        entry.phase = rng_() & ((1u << kLanes) - 1);
        late = false;
        switch_phase = two_units ? segment.first_time % 2 == 1
                                 : profile.phases && rng_() % 8 == 0;
      }
      entry_window = segment.first_time / 2;
      if (switch_phase) late = true;
      entry.ready = std::max(entry.ready, time_base_ + segment.first_time);
      entry.mask |= bit;
      if (segment.start) entry.start |= bit;
      entry.phase = late ? (entry.phase | bit) : (entry.phase & ~bit);
      if (late) ++late_segments_;
      entry.row[segment.lane] = segment.row;
      last_lane = segment.lane;
    }
    if (entry.mask != 0) orders_.push_back(entry);
    const uint64_t span = *std::max_element(finish.begin(), finish.end());
    Order end;
    end.tile_end = true;
    end.phase = rng_() & ((1u << kLanes) - 1);
    end.ready = time_base_ + span;
    orders_.push_back(end);

    // Each lane sends its segment sums in its own order, then a tile end
    for (int lane = 0; lane < kLanes; ++lane) {
      for (size_t index : lane_segments[lane]) {
        values_[lane].push_back({segments[index].value, segments[index].row, false,
                                 time_base_ + segments[index].end_time + kLatency,
                                 time_base_ + segments[index].end_time});
      }
      values_[lane].push_back(
          {rng_(), 0, true, time_base_ + finish[lane] + kLatency, time_base_ + finish[lane]});
    }
    time_base_ += span;
  }

  void generate(const Profile &profile, bool b32) {
    orders_.clear();
    tiles_.clear();
    for (int lane = 0; lane < kLanes; ++lane) values_[lane].clear();
    total_segments_ = 0;
    total_rows_ = 0;
    late_segments_ = 0;
    current_tile_ = 0;
    received_.clear();
    ended_ = 0;
    for (int port = 0; port < kUpdRate; ++port) port_rows_[port] = 0;
    time_base_ = 0;
    for (int tile = 0; tile < profile.tiles; ++tile) deal_tile(profile, b32);
    ideal_cycles_ = time_base_ + (pacing_ ? pacing_->tail : kLatency);
  }

  void quiet() {
    dut_->s_order_valid = 0;
    dut_->s_upd_valid = 0;
    put(dut_->m_upd_ready, 0, kLanes, (1ULL << kLanes) - 1);
    order_holding_ = false;
    for (int lane = 0; lane < kLanes; ++lane) value_holding_[lane] = false;
  }

  void drive_random() {
    put(dut_->s_upd_valid, 0, kLanes, rng_());
    put(dut_->s_upd_tile_end, 0, kLanes, rng_());
    put(dut_->m_upd_ready, 0, kLanes, rng_());
    for (int lane = 0; lane < kLanes; ++lane) {
      put(dut_->s_upd_data, lane * 64, 64, rng_());
      put(dut_->s_upd_row, lane * kRowW, kRowW, rng_());
      put(dut_->s_order_row, lane * kRowW, kRowW, rng_());
    }
    dut_->s_order_valid = rng_() & 1;
    put(dut_->s_order_mask, 0, kLanes, rng_());
    put(dut_->s_order_start, 0, kLanes, rng_());
    put(dut_->s_order_phase, 0, kLanes, rng_());
    dut_->s_order_tile_end = rng_() & 1;
  }

  // Random inputs that keep every stalled transfer in place
  void drive_held(uint64_t held) {
    for (int lane = 0; lane < kLanes; ++lane) {
      if ((held >> lane) & 1) continue;
      put(dut_->s_upd_valid, lane, 1, rng_() & 1);
      put(dut_->s_upd_tile_end, lane, 1, rng_() & 1);
      put(dut_->s_upd_data, lane * 64, 64, rng_());
      put(dut_->s_upd_row, lane * kRowW, kRowW, rng_());
    }
    put(dut_->m_upd_ready, 0, kLanes, rng_());
    dut_->s_order_valid = 0;
  }

  // Move the decoder and the lanes on by one cycle of the top level's timeline
  void pace(uint64_t now) {
    bool backlog = false;
    for (int lane = 0; lane < kLanes; ++lane) {
      std::deque<Value> &queue = values_[lane];
      while (stamped_[lane] < queue.size() && queue[stamped_[lane]].end <= lanes_) {
        queue[stamped_[lane]].ready = now + pacing_->tail;
        ++stamped_[lane];
      }
      unsigned waiting = 0;
      for (size_t index = 0; index < stamped_[lane]; ++index) {
        if (queue[index].ready <= now) ++waiting;
      }
      backlog = backlog || waiting > kLaneBuffer;
    }

    // The lanes take the next unit once the decoder has dealt it and their sums can leave
    if (lanes_ < replay_ && !backlog) {
      ++lanes_;
    } else if (lanes_ < time_base_) {
      ++lane_holds_;
    }

    // The decoder halts while its order queue is full, and otherwise runs up to its lead ahead
    unsigned pending = 0;
    for (const Order &entry : orders_) {
      if (entry.ready >= replay_ || pending >= kDecoderQueue) break;
      ++pending;
    }
    if (pending >= kDecoderQueue) {
      ++decoder_halts_;
    } else if (lanes_ + pacing_->lead > replay_) {
      replay_ += std::min(pacing_->replay_rate, lanes_ + pacing_->lead - replay_);
    }
  }

  void drive(const Profile &profile, uint64_t now) {
    if (pacing_) pace(now);
    if (!order_holding_ && !orders_.empty() && rng_() % 100 >= profile.order_gap &&
        (!pacing_ || orders_.front().ready < replay_)) {
      order_holding_ = true;
    }
    if (order_holding_) {
      const Order &entry = orders_.front();
      dut_->s_order_valid = 1;
      put(dut_->s_order_mask, 0, kLanes, entry.mask);
      put(dut_->s_order_start, 0, kLanes, entry.start);
      put(dut_->s_order_phase, 0, kLanes, entry.phase);
      for (int lane = 0; lane < kLanes; ++lane) {
        put(dut_->s_order_row, lane * kRowW, kRowW, entry.row[lane]);
      }
      dut_->s_order_tile_end = entry.tile_end;
    } else {
      dut_->s_order_valid = 0;
    }
    for (int lane = 0; lane < kLanes; ++lane) {
      if (!value_holding_[lane] && !values_[lane].empty() &&
          rng_() % 100 >= profile.value_gap &&
          (!pacing_ || (stamped_[lane] > 0 && values_[lane].front().ready <= now))) {
        value_holding_[lane] = true;
      }
      if (value_holding_[lane]) {
        const Value &value = values_[lane].front();
        put(dut_->s_upd_valid, lane, 1, 1);
        put(dut_->s_upd_data, lane * 64, 64, value.data);
        put(dut_->s_upd_row, lane * kRowW, kRowW, value.row);
        put(dut_->s_upd_tile_end, lane, 1, value.tile_end);
      } else {
        put(dut_->s_upd_valid, lane, 1, 0);
        put(dut_->s_upd_data, lane * 64, 64, rng_());
      }
      put(dut_->m_upd_ready, lane, 1, rng_() % 100 >= profile.stall);
    }
  }

  // Sample the handshakes before the edge, then clock
  void step() {
    dut_->clk = 0;
    dut_->eval();
    if (dut_->s_order_valid && dut_->s_order_ready && order_holding_) {
      orders_.pop_front();
      order_holding_ = false;
    }
    for (int lane = 0; lane < kLanes; ++lane) {
      if (value_holding_[lane] && get(dut_->s_upd_valid, lane, 1) &&
          get(dut_->s_upd_ready, lane, 1)) {
        values_[lane].pop_front();
        value_holding_[lane] = false;
        if (stamped_[lane] > 0) --stamped_[lane];
      }
      out_fire_[lane] = get(dut_->m_upd_valid, lane, 1) && get(dut_->m_upd_ready, lane, 1);
      out_tile_end_[lane] = get(dut_->m_upd_tile_end, lane, 1);
      out_data_[lane] = get(dut_->m_upd_data, lane * 64, 64);
      out_row_[lane] = get(dut_->m_upd_row, lane * kRowW, kRowW);
    }
    out_any_valid_ = get(dut_->m_upd_valid, 0, kLanes) != 0;
    dut_->clk = 1;
    dut_->eval();
    ++cycle_;
  }

  bool check_output(int port) {
    if (current_tile_ >= tiles_.size()) return fail("output after the last tile");
    Tile &tile = tiles_[current_tile_];
    if (out_tile_end_[port]) {
      if (ended_ & (1u << port)) return fail("second tile end on one port");
      if (received_.size() != tile.expected.size()) {
        std::printf("comb: tile %zu ended on port %d after %zu of %zu rows\n", current_tile_, port,
                    received_.size(), tile.expected.size());
        return fail("tile end before the tile's rows");
      }
      ended_ |= 1u << port;
      if (ended_ == (1u << kLanes) - 1) {
        ++current_tile_;
        ended_ = 0;
        received_.clear();
        for (int row_port = 0; row_port < kUpdRate; ++row_port) port_rows_[row_port] = 0;
      }
      return true;
    }
    if (port >= kUpdRate) return fail("row update on a port above the update rate");
    if (ended_ != 0) return fail("row sent between the end tokens of a tile");
    const auto found = tile.expected.find(out_row_[port]);
    if (found == tile.expected.end()) {
      std::printf("comb: row %u is not in tile %zu\n", out_row_[port], current_tile_);
      return fail("unexpected row");
    }
    if (received_.count(out_row_[port])) return fail("row sent twice");

    // Row k of the tile in increasing order goes out on port k mod the update rate
    const unsigned index = port_rows_[port] * kUpdRate + port;
    if (index >= tile.rows.size() || tile.rows[index] != out_row_[port]) {
      std::printf("comb: tile %zu port %d sent row %u as its row %u, want row %u\n", current_tile_,
                  port, out_row_[port], port_rows_[port],
                  index < tile.rows.size() ? tile.rows[index] : ~0u);
      return fail("row out of order");
    }
    ++port_rows_[port];
    received_.insert({out_row_[port], true});
    merges_out_ += tile.merges[out_row_[port]];
    ++rows_out_;
    recent_rows_.push_back(cycle_);
    while (cycle_ - recent_rows_.front() >= kPeakWindow) recent_rows_.pop_front();
    peak_rows_ = std::max(peak_rows_, recent_rows_.size());
    if (rows_out_ == total_rows_ / 10) {
      window_start_ = {cycle_, merges_out_};
    }
    if (rows_out_ == total_rows_ * 9 / 10) {
      window_end_ = {cycle_, merges_out_};
    }
    if (found->second != out_data_[port]) {
      std::printf("comb: tile %zu row %u got %016llx, want %016llx\n", current_tile_,
                  out_row_[port], static_cast<unsigned long long>(out_data_[port]),
                  static_cast<unsigned long long>(found->second));
      return fail("row sum mismatch");
    }
    return true;
  }

  bool wait_idle() {
    quiet();
    for (int i = 0; i < 100; ++i) {
      step();
      if (out_any_valid_) return fail("update after the last tile");
      if (dut_->idle) return true;
    }
    return fail("idle not reached");
  }

  bool abort_midway(unsigned rows_seen) {
    std::printf("comb: abort after %u rows, in tile %zu\n", rows_seen, current_tile_);
    bool reached = false;
    for (int i = 0; i < 40 && !reached; ++i) {
      drive_random();
      dut_->job_fmt = 1;
      dut_->abort_port = 1;
      step();
      if (out_any_valid_) return fail("update offered during abort");
      reached = dut_->idle && i >= 2;
    }
    if (!reached) return fail("idle not reached after abort");
    dut_->abort_port = 0;
    quiet();
    step();
    if (!dut_->idle) return fail("not idle after abort");
    std::printf("comb: idle after abort\n");
    return true;
  }

  Vmw_comb *dut_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  unsigned errors_ = 0;
  std::deque<Order> orders_;
  std::deque<Value> values_[kLanes];
  std::vector<Tile> tiles_;
  std::map<unsigned, bool> received_;
  size_t current_tile_ = 0;
  unsigned ended_ = 0;
  unsigned port_rows_[kUpdRate] = {};
  unsigned total_segments_ = 0;
  unsigned total_rows_ = 0;
  unsigned late_segments_ = 0;
  bool order_holding_ = false;
  bool value_holding_[kLanes] = {};
  bool out_fire_[kLanes] = {};
  bool out_tile_end_[kLanes] = {};
  uint64_t out_data_[kLanes] = {};
  unsigned out_row_[kLanes] = {};
  bool out_any_valid_ = false;
  double last_merge_rate_ = 0.0;
  double last_row_rate_ = 0.0;
  std::deque<uint64_t> recent_rows_;
  size_t peak_rows_ = 0;
  double last_paced_ = 0.0;
  uint64_t time_base_ = 0;
  uint64_t ideal_cycles_ = 0;
  const Pacing *pacing_ = nullptr;
  uint64_t replay_ = 0;
  uint64_t lanes_ = 0;
  uint64_t decoder_halts_ = 0;
  uint64_t lane_holds_ = 0;
  size_t stamped_[kLanes] = {};
  unsigned rows_out_ = 0;
  uint64_t merges_out_ = 0;
  std::pair<uint64_t, uint64_t> window_start_;
  std::pair<uint64_t, uint64_t> window_end_;
};

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  const unsigned seed = argc > 1 ? std::atoi(argv[1]) : 1;
  std::printf("comb: %d lanes, seed %u\n", kLanes, seed);

  static const Profile profiles[] = {
      {"mixed", 6, 120, 0, 0, 0, 0, false, false, false},
      {"mixed-two-phase", 6, 120, 0, 0, 0, 0, false, false, true},
      {"mixed-gaps-backpressure", 6, 120, 0, 30, 40, 40, false, false, true},
      {"long-rows", 4, 60, 2, 10, 20, 20, false, false, true},
      {"single-blocks", 4, 300, 3, 0, 10, 10, false, false, true},
      {"empty-tiles", 3, 20, 5, 20, 20, 20, false, false, true},
      {"heavy-backpressure", 3, 80, 0, 0, 0, 85, false, false, true},
      {"abort", 4, 120, 0, 10, 10, 10, true, false, true},
      {"after-abort", 2, 80, 0, 10, 10, 10, false, false, true},
  };
  static const Profile rate = {"merge-rate", 2, 3000, 1, 0, 0, 0, false, false, false};
  static const Profile target = {"target-paced", 3, 670, 4, 0, 0, 0, false, true, false};
  static const Profile one_segment = {"row-rate", 2, 3000, 6, 0, 0, 0, false, false, false};
  const double rate_need = kLanes > 4 ? 2.0 : 1.0;

  Bench bench(seed);
  bench.reset(4);
  bool ok = bench.pass_through();
  for (int b32 = 0; b32 < 2 && ok; ++b32) {
    for (const Profile &profile : profiles) {
      if (!bench.run(profile, b32)) {
        ok = false;
        break;
      }
    }
  }
  if (ok && bench.run(rate, false)) {
    const double merges = bench.last_merge_rate();
    std::printf("comb: merge rate %.2f per cycle from the 10%% to the 90%% row on three-segment "
                "rows (peak %.2f)\n",
                merges, rate_need);
  } else {
    ok = false;
  }
  // Paced arrival with the top level's decoder, and with a decoder that runs ahead
  static const Pacing current = {"top-level decoder", kReplayRate, 4 * kBlock, kTail};
  static const Pacing ahead = {"decoder of two units per cycle and 16 jobs per lane", 2,
                               16 * kBlock, kTail};
  ok = ok && bench.run(target, false, &current);
  ok = ok && bench.run(target, false, &ahead);

  // Rows of one segment need no merge, so the row ports set the peak rate
  if (ok && bench.run(one_segment, false)) {
    const double peak = bench.peak_row_rate();
    std::printf("comb: row rate on one-segment rows %.2f per cycle from the 10%% to the 90%% row, "
                "%.2f at the peak over %llu cycles (need %.2f of %d)\n",
                bench.last_row_rate(), peak, static_cast<unsigned long long>(kPeakWindow),
                kRateShare * kUpdRate, kUpdRate);
    if (peak < kRateShare * kUpdRate) {
      std::printf("comb: error: peak row rate below the update rate\n");
      ok = false;
    }
  } else {
    ok = false;
  }
  ok = ok && bench.errors() == 0;
  std::printf("comb: %s\n", ok ? "PASS" : "FAIL");
  return ok ? 0 : 1;
}
