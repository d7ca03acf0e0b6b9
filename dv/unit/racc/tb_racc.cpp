// Row accumulator testbench

#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "../host_fp.h"
#include "Vmw_racc.h"
#include "verilated.h"

// Verilator renames the abort port because it is a C library name
#define abort_port __SYM__abort

namespace {

struct Token {
  uint64_t data;
  unsigned row;
  bool first;
  bool last;
  bool tile_end;
};

struct Update {
  uint64_t data;
  unsigned row;
  bool tile_end;
};

// Fixed summation order of one segment
uint64_t segment_sum(bool b32, const std::vector<uint64_t> &products) {
  uint64_t slot[8];
  bool present[8] = {false, false, false, false, false, false, false, false};
  for (size_t k = 0; k < products.size(); ++k) {
    const size_t s = k % 8;
    slot[s] = present[s] ? add_bits(b32, slot[s], products[k]) : products[k];
    present[s] = true;
  }
  for (int width = 1; width < 8; width *= 2) {
    for (int left = 0; left < 8; left += 2 * width) {
      const int right = left + width;
      if (present[left] && present[right]) {
        slot[left] = add_bits(b32, slot[left], slot[right]);
      } else if (present[right]) {
        slot[left] = slot[right];
        present[left] = true;
      }
      present[right] = false;
    }
  }
  return slot[0];
}

struct Profile {
  const char *name;
  unsigned segments;
  unsigned gap_percent;
  unsigned stall_percent;  // output backpressure
  unsigned long_percent;   // segments of 1,000 products
  int shape;               // 0 mixed, 1 singles, 2 adversarial, 3 length sweep
  int ending;              // 0 drain, 1 abort, 2 reset
};

class Bench {
 public:
  Bench(unsigned seed) : rng_(seed) { dut_ = new Vmw_racc; }
  ~Bench() {
    dut_->final();
    delete dut_;
  }

  void reset(unsigned cycles) {
    dut_->rst_n = 0;
    for (unsigned i = 0; i < cycles; ++i) {
      drive_random_inputs();
      step(false);
      if (dut_->s_prod_ready) fail("s_prod_ready high in reset");
      if (dut_->m_upd_valid) fail("m_upd_valid high in reset");
    }
    dut_->rst_n = 1;
    pending_.clear();
    expected_.clear();
    holding_ = false;
  }

  bool run(const Profile &profile, bool b32) {
    std::printf("racc: phase %s %s: %u segments\n", profile.name, b32 ? "b32" : "b64",
                profile.segments);
    dut_->job_prec = b32;
    generate(profile, b32);
    const size_t total = expected_.size();
    size_t stop_at = profile.ending ? total / 2 : total + 1;
    uint64_t stall_cycles = 0;
    uint64_t start = cycle_;
    size_t received = 0;
    while (received < total) {
      if (profile.ending && received >= stop_at) break;
      if (cycle_ - start > 200000) return fail("timeout");
      drive(profile);
      dut_->m_upd_ready = (rng_() % 100) >= profile.stall_percent;
      step(true);
      if (sampled_valid_ && !sampled_ready_) ++stall_cycles;
      if (sampled_out_valid_ && sampled_out_ready_) {
        if (!check_update()) return false;
        ++received;
      }
    }
    if (profile.stall_percent == 0 && stall_cycles != 0) {
      std::printf("racc: %llu input stall cycles with the output always ready\n",
                  static_cast<unsigned long long>(stall_cycles));
      return fail("input stalled");
    }
    if (profile.ending == 1) return abort_mid_traffic();
    if (profile.ending == 2) {
      std::printf("racc: reset in mid-traffic after %zu of %zu updates\n", received, total);
      reset(3);
      return first_access();
    }
    if (!wait_idle()) return false;
    std::printf("racc: %zu updates checked, %llu stall cycles, %llu cycles\n", received,
                static_cast<unsigned long long>(stall_cycles),
                static_cast<unsigned long long>(cycle_ - start));
    return errors_ == 0;
  }

  unsigned errors() const { return errors_; }

 private:
  bool fail(const char *what) {
    std::printf("racc: error at cycle %llu: %s\n", static_cast<unsigned long long>(cycle_), what);
    ++errors_;
    return false;
  }

  uint64_t random_value(bool b32) {
    const unsigned pick = rng_() % 1000;
    const uint64_t sign = rng_() & 1;
    if (b32) {
      uint32_t bits;
      if (pick < 8) bits = 0;                              // zero
      else if (pick < 12) bits = 0x7F800000;               // infinity
      else if (pick < 14) bits = 0x7F800000 | (1 + rng_() % 0x3FFFFF);  // NaN with payload
      else if (pick < 40) bits = rng_() & 0x7FFFFF;        // subnormal
      else if (pick < 60) bits = (1u << 23) | (rng_() & 0x7FFFFF);  // smallest binade
      else bits = ((127 - 8 + rng_() % 16) << 23) | (rng_() & 0x7FFFFF);
      return static_cast<uint64_t>(bits | (sign << 31));
    }
    uint64_t bits;
    if (pick < 8) bits = 0;
    else if (pick < 12) bits = 0x7FF0000000000000ULL;
    else if (pick < 14) bits = 0x7FF0000000000000ULL | (1 + rng_() % 0x7FFFFFFFFFFFFULL);
    else if (pick < 40) bits = rng_() & 0xFFFFFFFFFFFFFULL;
    else if (pick < 60) bits = (1ULL << 52) | (rng_() & 0xFFFFFFFFFFFFFULL);
    else bits = ((1023 - 8 + rng_() % 16) << 52) | (rng_() & 0xFFFFFFFFFFFFFULL);
    return bits | (sign << 63);
  }

  unsigned segment_length(const Profile &profile, unsigned index) {
    if (profile.shape == 1) return 1;
    if (profile.shape == 3) return 2 + (index / 150) % 16;
    if (profile.shape == 2) {
      static const unsigned lengths[] = {1, 1, 1, 2, 2, 3, 5, 8, 9, 9, 16, 17};
      return lengths[rng_() % 12];
    }
    const unsigned pick = rng_() % 100;
    if (pick < profile.long_percent) return 1000;
    if (pick < 35) return 1;
    if (pick < 55) return 2;
    return 3 + rng_() % 38;
  }

  void generate(const Profile &profile, bool b32) {
    pending_.clear();
    expected_.clear();
    for (unsigned s = 0; s < profile.segments; ++s) {
      if (rng_() % 10 == 0) {
        pending_.push_back({rng_(), 0, false, false, true});
        expected_.push_back({0, 0, true});
      }
      const unsigned length = segment_length(profile, s);
      const unsigned row = rng_() & 0x7FFF;
      std::vector<uint64_t> products;
      for (unsigned k = 0; k < length; ++k) {
        products.push_back(random_value(b32));
        pending_.push_back({products.back(), row, k == 0, k + 1 == length, false});
      }
      expected_.push_back({segment_sum(b32, products), row, false});
    }
    pending_.push_back({rng_(), 0, false, false, true});
    expected_.push_back({0, 0, true});
  }

  void drive_random_inputs() {
    dut_->s_prod_valid = rng_() & 1;
    dut_->s_prod_data = rng_();
    dut_->s_prod_row = rng_() & 0x7FFF;
    dut_->s_prod_first = rng_() & 1;
    dut_->s_prod_last = rng_() & 1;
    dut_->s_prod_tile_end = rng_() & 1;
    dut_->m_upd_ready = rng_() & 1;
    dut_->abort_port = 0;
  }

  void present(const Token &token) {
    dut_->s_prod_valid = 1;
    dut_->s_prod_data = token.data;
    dut_->s_prod_row = token.row;
    dut_->s_prod_first = token.first;
    dut_->s_prod_last = token.last;
    dut_->s_prod_tile_end = token.tile_end;
  }

  void drive(const Profile &profile) {
    if (!holding_ && !pending_.empty() && (rng_() % 100) >= profile.gap_percent) {
      holding_ = true;
    }
    if (holding_) {
      present(pending_.front());
    } else {
      dut_->s_prod_valid = 0;
      dut_->s_prod_data = rng_();
    }
  }

  // Sample the handshakes before the edge, then clock
  void step(bool track) {
    dut_->clk = 0;
    dut_->eval();
    sampled_valid_ = dut_->s_prod_valid;
    sampled_ready_ = dut_->s_prod_ready;
    sampled_out_valid_ = dut_->m_upd_valid;
    sampled_out_ready_ = dut_->m_upd_ready;
    sampled_data_ = dut_->m_upd_data;
    sampled_row_ = dut_->m_upd_row;
    sampled_tile_end_ = dut_->m_upd_tile_end;
    if (track && holding_ && sampled_valid_ && sampled_ready_) {
      pending_.pop_front();
      holding_ = false;
    }
    dut_->clk = 1;
    dut_->eval();
    ++cycle_;
  }

  bool check_update() {
    if (expected_.empty()) return fail("unexpected update");
    const Update want = expected_.front();
    expected_.pop_front();
    if (sampled_tile_end_ != want.tile_end) return fail("tile_end out of order");
    if (!want.tile_end && (sampled_data_ != want.data || sampled_row_ != want.row)) {
      std::printf("racc: update got %016llx row %u, want %016llx row %u\n",
                  static_cast<unsigned long long>(sampled_data_), sampled_row_,
                  static_cast<unsigned long long>(want.data), want.row);
      return fail("update mismatch");
    }
    return true;
  }

  bool wait_idle() {
    for (int i = 0; i < 100; ++i) {
      dut_->s_prod_valid = 0;
      dut_->m_upd_ready = 1;
      step(false);
      if (sampled_out_valid_) return fail("update after the last expected one");
      if (dut_->idle) return true;
    }
    return fail("idle not reached");
  }

  bool abort_mid_traffic() {
    std::printf("racc: abort in mid-traffic with %zu updates outstanding\n", expected_.size());
    dut_->abort_port = 1;
    bool reached = false;
    for (int i = 0; i < 40 && !reached; ++i) {
      drive_random_inputs();
      dut_->abort_port = 1;
      step(false);
      if (sampled_out_valid_) return fail("m_upd_valid during abort");
      reached = dut_->idle && i >= 2;
    }
    if (!reached) return fail("idle not reached after abort");
    dut_->abort_port = 0;
    pending_.clear();
    expected_.clear();
    holding_ = false;
    return first_access();
  }

  // A one-product segment and a tile end in the first cycles after reset or abort
  bool first_access() {
    const bool b32 = dut_->job_prec;
    const uint64_t value = random_value(b32);
    pending_.push_back({value, 7, true, true, false});
    pending_.push_back({0, 0, false, false, true});
    expected_.push_back({value, 7, false});
    expected_.push_back({0, 0, true});
    holding_ = true;
    size_t received = 0;
    for (int i = 0; i < 50 && received < 2; ++i) {
      if (!holding_ && !pending_.empty()) holding_ = true;
      if (holding_) present(pending_.front());
      else dut_->s_prod_valid = 0;
      dut_->m_upd_ready = 1;
      step(true);
      if (i == 0 && !sampled_ready_) return fail("first access after reset or abort refused");
      if (sampled_out_valid_) {
        if (!check_update()) return false;
        ++received;
      }
    }
    if (received != 2) return fail("first access lost");
    std::printf("racc: first access after the end of reset or abort passed\n");
    return wait_idle();
  }

  Vmw_racc *dut_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  unsigned errors_ = 0;
  std::deque<Token> pending_;
  std::deque<Update> expected_;
  bool holding_ = false;
  bool sampled_valid_ = false;
  bool sampled_ready_ = false;
  bool sampled_out_valid_ = false;
  bool sampled_out_ready_ = false;
  uint64_t sampled_data_ = 0;
  unsigned sampled_row_ = 0;
  bool sampled_tile_end_ = false;
};

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  const unsigned seed = argc > 1 ? std::atoi(argv[1]) : 1;
  std::printf("racc: seed %u\n", seed);

  static const Profile profiles[] = {
      {"full-rate-mixed", 3000, 0, 0, 2, 0, 0},
      {"singles", 3000, 0, 0, 0, 1, 0},
      {"adversarial", 3000, 0, 0, 0, 2, 0},
      {"length-sweep", 2400, 0, 0, 0, 3, 0},
      {"gaps-backpressure", 2000, 30, 50, 1, 0, 0},
      {"heavy-backpressure", 1000, 0, 90, 0, 2, 0},
      {"abort", 1000, 10, 20, 1, 0, 1},
      {"reset", 1000, 10, 20, 1, 0, 2},
  };

  Bench bench(seed);
  bench.reset(4);
  bool ok = true;
  for (int b32 = 0; b32 < 2 && ok; ++b32) {
    for (const Profile &profile : profiles) {
      if (!bench.run(profile, b32)) {
        ok = false;
        break;
      }
    }
  }
  ok = ok && bench.errors() == 0;
  std::printf("racc: %s\n", ok ? "PASS" : "FAIL");
  return ok ? 0 : 1;
}
