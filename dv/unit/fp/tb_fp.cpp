// Floating-point unit testbench

#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "Vdut.h"
#include "verilated.h"

namespace {

struct Vector {
  unsigned prec;
  uint64_t a;
  uint64_t b;
  uint64_t expect;
};

struct Bench {
  Vdut *dut;
  uint64_t cycle = 0;

  void tick() {
    dut->clk = 0;
    dut->eval();
    dut->clk = 1;
    dut->eval();
    ++cycle;
  }
};

bool load(const char *path, std::vector<Vector> &vectors) {
  FILE *file = std::fopen(path, "r");
  if (!file) {
    std::fprintf(stderr, "tb_fp: cannot open %s\n", path);
    return false;
  }
  Vector v;
  while (std::fscanf(file, "%u %" SCNx64 " %" SCNx64 " %" SCNx64, &v.prec, &v.a, &v.b,
                     &v.expect) == 4) {
    vectors.push_back(v);
  }
  std::fclose(file);
  return !vectors.empty();
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  if (argc < 4) {
    std::fprintf(stderr, "usage: %s NAME LATENCY VECTORS [SEED]\n", argv[0]);
    return 2;
  }
  const std::string name = argv[1];
  const unsigned latency = std::atoi(argv[2]);
  const unsigned seed = argc > 4 ? std::atoi(argv[4]) : 1;
  std::vector<Vector> vectors;
  if (!load(argv[3], vectors)) {
    std::printf("%s: FAIL (no vectors)\n", name.c_str());
    return 1;
  }
  std::mt19937_64 rng(seed);

  Bench bench;
  bench.dut = new Vdut;
  Vdut *dut = bench.dut;

  // Reset with garbage on the inputs
  dut->rst_n = 0;
  dut->in_valid = 1;
  dut->prec = 0;
  dut->a = rng();
  dut->b = rng();
  for (int i = 0; i < 4; ++i) bench.tick();
  dut->rst_n = 1;

  // Mid-traffic resets are placed at fixed fractions of the run
  const size_t reset_points[] = {vectors.size() / 3, (2 * vectors.size()) / 3};
  size_t next_reset = 0;
  std::deque<std::pair<size_t, uint64_t>> in_flight;  // vector index, issue cycle
  size_t issued = 0;
  size_t checked = 0;
  size_t errors = 0;
  size_t dropped = 0;
  unsigned gap_percent = 0;
  bool first_after_reset = true;
  size_t report_step = vectors.size() / 4;

  while (checked < vectors.size()) {
    // Reset in mid-traffic, then reissue what was in flight
    if (next_reset < 2 && issued >= reset_points[next_reset] && !in_flight.empty()) {
      const size_t lost = in_flight.size();
      dropped += lost;
      issued = in_flight.front().first;
      in_flight.clear();
      dut->rst_n = 0;
      for (int i = 0; i < 3; ++i) {
        dut->in_valid = rng() & 1;
        dut->a = rng();
        dut->b = rng();
        bench.tick();
        if (dut->out_valid) {
          std::printf("%s: out_valid during reset at cycle %" PRIu64 "\n", name.c_str(),
                      bench.cycle);
          ++errors;
        }
      }
      dut->rst_n = 1;
      ++next_reset;
      first_after_reset = true;
      std::printf("%s: reset in mid-traffic, %zu operations in flight reissued\n", name.c_str(),
                  lost);
    }

    // Drive the next operation, with random gaps after the first cycle out of reset
    if (issued % 2000 == 0) gap_percent = (rng() % 4) * 20;
    bool drive = issued < vectors.size() &&
                 (first_after_reset || (rng() % 100) >= gap_percent);
    first_after_reset = false;
    if (drive) {
      const Vector &v = vectors[issued];
      uint64_t junk = rng() & 0xFFFFFFFF00000000ULL;
      dut->in_valid = 1;
      dut->prec = v.prec;
      dut->a = v.prec ? (v.a | junk) : v.a;
      dut->b = v.prec ? (v.b | (rng() & 0xFFFFFFFF00000000ULL)) : v.b;
      in_flight.emplace_back(issued, bench.cycle);
      ++issued;
    } else {
      dut->in_valid = 0;
      dut->prec = rng() & 1;
      dut->a = rng();
      dut->b = rng();
    }
    bench.tick();

    // Check the result against the expected bits and the fixed latency
    if (dut->out_valid) {
      if (in_flight.empty()) {
        std::printf("%s: unexpected out_valid at cycle %" PRIu64 "\n", name.c_str(),
                    bench.cycle);
        ++errors;
      } else {
        const size_t index = in_flight.front().first;
        const uint64_t start = in_flight.front().second;
        in_flight.pop_front();
        const Vector &v = vectors[index];
        if (bench.cycle - start != latency) {
          std::printf("%s: latency %" PRIu64 " for vector %zu\n", name.c_str(),
                      bench.cycle - start, index);
          ++errors;
        }
        if (dut->out_data != v.expect) {
          if (errors < 20) {
            std::printf("%s: mismatch prec %u a %016" PRIx64 " b %016" PRIx64
                        " got %016" PRIx64 " want %016" PRIx64 "\n",
                        name.c_str(), v.prec, v.a, v.b, (uint64_t)dut->out_data, v.expect);
          }
          ++errors;
        }
        ++checked;
        if (report_step && checked % report_step == 0) {
          std::printf("%s: %zu of %zu checked\n", name.c_str(), checked, vectors.size());
        }
      }
    } else if (!in_flight.empty() && bench.cycle - in_flight.front().second > latency) {
      std::printf("%s: missing result for vector %zu\n", name.c_str(), in_flight.front().first);
      ++errors;
      break;
    }
  }

  dut->final();
  delete dut;
  std::printf("%s: %zu vectors, %zu dropped by reset and reissued, %zu errors\n", name.c_str(),
              checked, dropped, errors);
  std::printf("%s: %s\n", name.c_str(), errors ? "FAIL" : "PASS");
  return errors ? 1 : 0;
}
