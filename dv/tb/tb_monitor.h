// Write, record and ordering monitors

#ifndef TB_MONITOR_H
#define TB_MONITOR_H

#include <cstdint>
#include <deque>
#include <vector>

#include "tb_case.h"
#include "tb_sim.h"

struct JobTrace {
  std::vector<uint8_t> y_data;
  std::vector<uint8_t> y_written;
  uint64_t y_bursts = 0;
  uint64_t y_pending = 0;
  uint64_t last_y_addr = 0;
  bool any_y = false;
  bool record_issued = false;
  bool record_done = false;
  uint64_t record_done_cycle = 0;
  unsigned record_resp = 0;
  uint8_t record[MW_RECORD_BYTES] = {};
  bool fence_checked = false;
};

// Responses of the last read of one descriptor ring entry
struct EntryRead {
  bool tag_failed = false;
  bool any_failed = false;
};

class JobMonitor {
 public:
  JobMonitor(Sim &sim, const CaseSetup &setup, unsigned error_grace);
  ~JobMonitor();
  JobMonitor(const JobMonitor &) = delete;
  JobMonitor &operator=(const JobMonitor &) = delete;

  // Software state the monitors compare against
  void set_posted(uint64_t posted) { posted_ = posted; }
  void set_freed(uint64_t freed) { freed_ = freed; }
  void set_quiet(bool quiet) { quiet_ = quiet; }
  void resumed(uint64_t cycle) { resume_cycle_ = cycle; }

  // STATUS.HALTED read set for a job, after which no y burst of the job may issue
  void set_detected(size_t job, uint64_t cycle) {
    detected_job_ = job;
    detected_cycle_ = cycle;
    detected_ = true;
  }

  // Last R beat of a data read, outside the descriptor ring and the lane tables
  uint64_t last_data_beat() const { return last_data_beat_; }

  const JobTrace &trace(size_t job) const { return traces_[job]; }
  const EntryRead &entry_read(size_t job) const { return entries_[job % entries_.size()]; }
  uint64_t records_issued() const { return records_issued_; }
  uint64_t records_done() const { return records_done_; }
  uint64_t y_bursts() const { return y_bursts_; }

 private:
  enum BurstKind { kBurstY, kBurstRecord };
  struct BurstOwner {
    BurstKind kind;
    size_t job;
  };

  void on_read_address(int port, const AxiAddress &ar, uint64_t cycle);
  void on_read_beat(uint64_t addr, unsigned resp, bool early_last, uint64_t cycle);
  void on_write_address(const AxiAddress &aw, uint64_t valid_since, uint64_t cycle);
  void on_write_burst(const AxiAddress &aw, const std::vector<AxiWriteBeat> &beats, uint64_t cycle);
  void on_write_response(const AxiAddress &aw, unsigned resp, uint64_t cycle);
  bool attribute_y(uint64_t addr, size_t &job);
  void check_after_error(size_t job, uint64_t addr, uint64_t valid_since);

  Sim &sim_;
  const CaseSetup &setup_;
  unsigned error_grace_;
  std::vector<JobTrace> traces_;
  std::vector<EntryRead> entries_;
  std::deque<BurstOwner> awaiting_data_;
  std::deque<BurstOwner> awaiting_response_;
  uint64_t posted_ = 0;
  uint64_t freed_ = 0;
  bool quiet_ = false;
  uint64_t resume_cycle_ = 0;
  size_t write_job_ = 0;
  uint64_t records_issued_ = 0;
  uint64_t records_done_ = 0;
  uint64_t y_bursts_ = 0;
  uint64_t last_data_beat_ = 0;
  bool detected_ = false;
  size_t detected_job_ = 0;
  uint64_t detected_cycle_ = 0;
};

#endif
