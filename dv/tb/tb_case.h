// Test case setup and expected results

#ifndef TB_CASE_H
#define TB_CASE_H

#include <cstdint>
#include <string>
#include <vector>

#include "mw_spmv_regs.h"
#include "tb_axi.h"
#include "tb_util.h"

// SECDED injection armed before the job is posted
struct EccInjection {
  bool present = false;
  uint32_t entry = 0;
  uint32_t inject = 0;
  uint32_t corrected_min = 0;
  uint32_t corrected_max = 0;
  bool uncorrectable = false;
  uint32_t reads = 0;
};

// Transfer of one job held for a watchdog case, until the fatal stop or for a given number of cycles
struct WatchHold {
  bool present = false;
  size_t job = 0;
  std::string transfer;
  HoldKind kind = HoldKind::kNone;
  uint64_t addr = 0;
  unsigned skip = 0;
  uint32_t timeout = 0;
  uint64_t release = 0;
  bool fatal = false;
  int records = -1;
  int consumed = -1;
  bool error = false;

  // Release so that the held transfer completes one cycle before its watch reaches TIMEOUT
  bool edge = false;

  // TIMEOUT written while the transfer is held, this many cycles after it was taken, either a set value or
  // the watch's count in the cycle after the write less a distance
  int64_t timeout_after = -1;
  uint32_t timeout_value = 0;
  int64_t below_count = -1;

  // Release so that the held transfer completes in the cycle in which its watch reaches TIMEOUT
  bool late_event = false;

  // Write RESUME while the ring is halted and the held job runs, then watch every register through the drain
  bool resume_halted = false;

  // Write that RESUME instead once the ring is halted and idle, while a denied quiescence request holds it
  bool resume_qreq = false;

  // Rewrite both ring sizes with ENABLE clear after the stop
  bool ring_sizes = false;

  // Check STATUS.FATAL and irq to the cycle around a record error response held to a set cycle
  bool error_cycle = false;

  // Register writes after the stop, a reset and a fresh run, and a quiescence request around the stop
  bool after_stop = false;
  bool reset = false;
  bool qreq = false;
  int64_t qreq_offset = 0;

  // Post this job once the job before it writes y, and answer that job's record with SLVERR this many
  // cycles from the descriptor watch's TIMEOUT
  bool post_after_y = false;
  bool race = false;
  int64_t race_offset = 0;

  // Judge the raced cause to the cycle: the record error wins up to the cycle in which the watch reaches TIMEOUT
  bool race_exact = false;

  // Freeze port 0 and the write port, then let one write handshake through and one descriptor beat this
  // many cycles after it, so that the two watches' last events lie this far apart
  bool meet = false;
  int64_t meet_offset = 0;

  bool descriptor() const { return kind == HoldKind::kReadAddress || kind == HoldKind::kReadData; }
};

// Job status of the case file for a job that gets no record
static const int kNoRecord = 0xFF;

struct JobInfo {
  // Setup from the case file
  uint64_t desc_addr = 0;
  uint32_t tag = 0;
  bool b32 = false;
  bool block = false;
  uint32_t m = 0;
  uint64_t y_addr = 0;
  int expect_status = 0;
  bool or_discarded = false;
  bool or_no_record = false;
  std::vector<AxiInjection> inject;
  EccInjection ecc;
  bool has_detail = false;
  uint64_t expect_detail = 0;
  bool has_unit = false;
  unsigned expect_unit = 0;
  bool write_detail = false;
  std::vector<SlowRegion> slow_reads;
  std::vector<uint64_t> lane_nnz;
  uint64_t beats = 0;
  uint64_t tiles = 0;

  // Read burst held until the ring halts, with the TIMEOUT programmed for it
  bool hold = false;
  uint64_t hold_addr = 0;
  uint32_t hold_timeout = 0;

  // Fields of the descriptor
  bool fence = false;
  bool irq = false;
  uint32_t n = 0;
  uint64_t x_addr = 0;
  uint64_t lane_table = 0;
  uint64_t tile_table = 0;

  // Reference results
  uint64_t nnz = 0;
  int model_status = 0;
  std::vector<uint8_t> expected_y;

  int element_bytes() const { return b32 ? 4 : 8; }
  uint64_t y_bytes() const { return static_cast<uint64_t>(m) * element_bytes(); }
  bool y_contains(uint64_t addr) const { return addr >= y_addr && addr < y_addr + y_bytes(); }
  uint64_t busiest_lane_nnz() const {
    uint64_t most = 0;
    for (uint64_t count : lane_nnz) most = count > most ? count : most;
    return most;
  }
};

struct CaseSetup {
  std::string name;
  std::string build;
  uint64_t dring_base = 0;
  uint32_t dring_size = 0;
  uint64_t cring_base = 0;
  uint32_t cring_size = 0;
  std::vector<JobInfo> jobs;
  SparseMemory image;
  WatchHold watch;
  bool ecc_saturate = false;

  bool any_ecc() const {
    for (const auto &job : jobs) {
      if (job.ecc.present) return true;
    }
    return false;
  }

  // Index of the job with a held read, or -1
  int held_job() const {
    for (size_t j = 0; j < jobs.size(); j++) {
      if (jobs[j].hold) return static_cast<int>(j);
    }
    return -1;
  }

  uint64_t total_nnz() const {
    uint64_t total = 0;
    for (const auto &job : jobs) total += job.nnz;
    return total;
  }
};

// Load <base>.json and <base>.img and run the reference model over every job
bool load_case(const std::string &base, int lanes, int tile_entries, CaseSetup &setup,
               std::string &error);

#endif
