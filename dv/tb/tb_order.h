// Job order and ENABLE probes

#ifndef TB_ORDER_H
#define TB_ORDER_H

#include <cstdint>
#include <string>
#include <vector>

#include "tb_run.h"

// Address range of one job's tables, streams, x and y
// The packer places them in increasing order from the lane table to y, in the job's own stride, so that
// every read between the lane table and the end of y belongs to the job.
struct JobSpan {
  uint64_t first = 0;
  uint64_t end = 0;

  bool overlaps(const AxiAddress &ar) const {
    uint64_t start = ar.addr & ~static_cast<uint64_t>(kBeatBytes - 1);
    return start < end && start + static_cast<uint64_t>(ar.len + 1) * kBeatBytes > first;
  }
};

inline JobSpan job_span(Sim &sim, const JobInfo &job, const SparseMemory &image) {
  uint64_t x_end = job.x_addr + static_cast<uint64_t>(job.n) * job.element_bytes();
  bool ordered = job.lane_table < job.tile_table && job.tile_table < job.x_addr && x_end <= job.y_addr;
  for (int lane = 0; lane < Sim::kLanes; lane++) {
    uint64_t entry = job.lane_table + static_cast<uint64_t>(lane) * MW_LT_ENTRY_BYTES;
    for (uint32_t field : {MW_LT_VALUES, MW_LT_INDICES, MW_LT_STRUCTURE}) {
      uint64_t stream = image.read_le(entry + field, 8);
      ordered = ordered && stream > job.tile_table && stream < job.x_addr;
    }
  }
  if (!ordered)
    sim.fail("the regions of the job at " + hex(job.desc_addr) + " do not run from its lane table to its y, so its "
             "reads cannot be told apart");
  JobSpan span;
  span.first = job.lane_table;
  span.end = job.y_addr + (job.y_bytes() + kBeatBytes - 1) / kBeatBytes * kBeatBytes;
  return span;
}

inline bool covers_byte(const AxiAddress &address, uint64_t byte) {
  uint64_t start = address.addr & ~static_cast<uint64_t>(kBeatBytes - 1);
  return byte >= start && byte < start + static_cast<uint64_t>(address.len + 1) * kBeatBytes;
}

// One arvalid rise: a new address on a read port
struct ReadRise {
  uint64_t cycle = 0;
  int port = 0;
  AxiAddress ar;
};

// Reads of a job whose fetched descriptor is discarded by clearing ENABLE, and the rest of the ring
class EnableProbe {
 public:
  EnableProbe(Sim &sim, const CaseSetup &setup, size_t held)
      : sim_(sim),
        setup_(setup),
        entry_(setup.dring_base + (held % setup.dring_size) * MW_DESC_BYTES),
        span_(job_span(sim, setup.jobs[held], setup.image)),
        last_y_(setup.jobs[held - 1].y_addr + setup.jobs[held - 1].y_bytes() - 1),
        valid_(Sim::kReadPorts, false),
        fired_(Sim::kReadPorts, 0) {
    AxiEvents &events = sim.axi.events();
    auto monitor_address = events.on_read_address;
    events.on_read_address = [this, monitor_address](int port, const AxiAddress &ar, uint64_t cycle) {
      if (monitor_address) monitor_address(port, ar, cycle);
      fired_[port] = cycle;
      if (covers_byte(ar, entry_)) entry_reads_.push_back(cycle);
    };
    auto monitor_beat = events.on_read_beat;
    events.on_read_beat = [this, monitor_beat](int port, uint64_t addr, unsigned resp, bool early_last, uint64_t cycle) {
      if (monitor_beat) monitor_beat(port, addr, resp, early_last, cycle);
      if (addr >= entry_ && addr < entry_ + MW_DESC_BYTES) entry_beats_.push_back(cycle);
    };
    sim.cycle_hooks.push_back([this]() { on_cycle(); });
  }

  uint64_t entry() const { return entry_; }
  const std::vector<uint64_t> &entry_reads() const { return entry_reads_; }
  const std::vector<uint64_t> &entry_beats() const { return entry_beats_; }
  uint64_t hand_off() const { return hand_off_; }

  // Rises of descriptor ring reads and of the held job's reads in a window of cycles
  std::vector<ReadRise> ring_rises(uint64_t from, uint64_t to) const { return rises_in(ring_rises_, from, to); }
  std::vector<ReadRise> job_rises(uint64_t from, uint64_t to) const { return rises_in(job_rises_, from, to); }

  static std::string describe(const ReadRise &rise) {
    return "arvalid at " + hex(rise.ar.addr) + " len " + std::to_string(rise.ar.len) + " on port " +
           std::to_string(rise.port) + " at cycle " + std::to_string(rise.cycle);
  }

 private:
  static std::vector<ReadRise> rises_in(const std::vector<ReadRise> &rises, uint64_t from, uint64_t to) {
    std::vector<ReadRise> found;
    for (const auto &rise : rises) {
      if (rise.cycle >= from && rise.cycle <= to) found.push_back(rise);
    }
    return found;
  }

  // Log every arvalid rise in the ring or in the held job's range, and the hand-off to the held job
  void on_cycle() {
    uint64_t now = sim_.cycle();
    uint64_t ring_bytes = static_cast<uint64_t>(setup_.dring_size) * MW_DESC_BYTES;
    for (int p = 0; p < Sim::kReadPorts; p++) {
      const AxiAddress &ar = sim_.read_out[p].ar;
      bool rise = ar.valid && (!valid_[p] || fired_[p] + 1 == now);
      valid_[p] = ar.valid;
      if (!rise) continue;
      ReadRise entry{now, p, ar};
      if (ar.addr >= setup_.dring_base && ar.addr < setup_.dring_base + ring_bytes) ring_rises_.push_back(entry);
      if (span_.overlaps(ar)) job_rises_.push_back(entry);
    }
    const AxiAddress &aw = sim_.write_out.aw;
    if (hand_off_ == 0 && aw.valid && covers_byte(aw, last_y_)) hand_off_ = now;
  }

  Sim &sim_;
  const CaseSetup &setup_;
  uint64_t entry_;
  JobSpan span_;
  uint64_t last_y_;
  std::vector<bool> valid_;
  std::vector<uint64_t> fired_;
  std::vector<ReadRise> ring_rises_;
  std::vector<ReadRise> job_rises_;
  std::vector<uint64_t> entry_reads_;
  std::vector<uint64_t> entry_beats_;
  uint64_t hand_off_ = 0;
};

// First read of the job after the one whose last y burst address the memory model holds
class OrderProbe {
 public:
  OrderProbe(Sim &sim, const CaseSetup &setup, CaseRun &run) : sim_(sim), run_(run) {
    const WatchHold &watch = setup.watch;
    if (!watch.present || watch.transfer != "y_address" || watch.release == 0 || watch.fatal)
      sim.fail(setup.name + " holds no y_address transfer for a set number of cycles");
    job_ = watch.job;
    if (job_ + 1 >= setup.jobs.size()) sim.fail(setup.name + " has no job after the held one");
    const JobInfo &job = setup.jobs[job_];
    last_y_ = job.y_addr + job.y_bytes() - 1;
    if (watch.addr != (last_y_ & ~static_cast<uint64_t>(kBeatBytes - 1)))
      sim.fail(setup.name + " holds the AW at " + hex(watch.addr) + ", not that of the last y element at " +
               hex(last_y_));
    span_ = job_span(sim, setup.jobs[job_ + 1], setup.image);
    sim.cycle_hooks.push_back([this]() { on_cycle(); });
  }

  // The next job's first read rises once the held address is presented and before it is accepted
  void finish() {
    const TransferHold &hold = sim_.axi.hold();
    std::string next = "job " + std::to_string(job_ + 1);
    if (!hold.taken || !hold.done) sim_.fail("the AW of job " + std::to_string(job_) + "'s last y burst was not held");
    if (first_read_ == 0) sim_.fail(next + " made no read of its tables, streams, x or y");
    sim_.note("AW of job " + std::to_string(job_) + "'s last y burst at " + hex(hold.burst_addr) + " presented at cycle " +
              std::to_string(hold.valid_cycle) + ", released at cycle " + std::to_string(hold.release_cycle) +
              " and accepted at cycle " + std::to_string(hold.done_cycle) + "; first read of " + next + " at " +
              hex(first_ar_.addr) + " on port " + std::to_string(first_port_) + " at cycle " +
              std::to_string(first_read_));
    if (first_read_ < hold.valid_cycle)
      sim_.fail(next + "'s first read at " + hex(first_ar_.addr) + " rose at cycle " + std::to_string(first_read_) +
                ", before job " + std::to_string(job_) + "'s last y burst address was presented at cycle " +
                std::to_string(hold.valid_cycle));
    if (first_read_ > hold.release_cycle || first_read_ >= hold.done_cycle)
      sim_.fail(next + "'s first read rose at cycle " + std::to_string(first_read_) + ", not while job " +
                std::to_string(job_) + "'s last y burst address was held from cycle " + std::to_string(hold.valid_cycle) +
                " to its acceptance at cycle " + std::to_string(hold.done_cycle));
    if (run_.monitor().trace(job_).y_bursts != bursts_at_accept_)
      sim_.fail("job " + std::to_string(job_) + " wrote y bursts after the one that holds its last element at " +
                hex(last_y_));
  }

 private:
  void on_cycle() {
    uint64_t now = sim_.cycle();
    for (int p = 0; p < Sim::kReadPorts && first_read_ == 0; p++) {
      const AxiAddress &ar = sim_.read_out[p].ar;
      if (!ar.valid || !span_.overlaps(ar)) continue;
      first_read_ = now;
      first_port_ = p;
      first_ar_ = ar;
    }
    const TransferHold &hold = sim_.axi.hold();
    if (hold.done && !accepted_) {
      accepted_ = true;
      bursts_at_accept_ = run_.monitor().trace(job_).y_bursts;
    }
  }

  Sim &sim_;
  CaseRun &run_;
  size_t job_ = 0;
  uint64_t last_y_ = 0;
  JobSpan span_;
  uint64_t first_read_ = 0;
  int first_port_ = 0;
  AxiAddress first_ar_;
  bool accepted_ = false;
  uint64_t bursts_at_accept_ = 0;
};

#endif
