// Case run and completion handler

#ifndef TB_RUN_H
#define TB_RUN_H

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <fstream>
#include <functional>
#include <string>
#include <vector>

#include "tb_case.h"
#include "tb_irq.h"
#include "tb_monitor.h"
#include "tb_sim.h"

// Harness options
struct Options {
  std::vector<std::string> cases;
  std::string mode = "run";
  std::string dump_dir;
  uint32_t seed = 1;
  bool random_latency = false;
  unsigned latency = 200;
  bool backpressure = false;
  // An AW may still rise this many cycles after an injected error response, for the detection pipeline
  unsigned error_grace = 4;
  unsigned bresp_hold = 0;
  unsigned aw_hold = 0;
  unsigned w_hold = 0;
  unsigned record_delay = 0;
  unsigned slow_reader = 0;
  double target = 0.0;
  unsigned reset_reads = 4;
  int rand_reset = 2;
  bool sleep = false;
  uint32_t timeout = 2000;
  uint32_t run_timeout = 0;
  bool spec_bound = false;
};

// Completion bound of one job, in cycles from the cycle it may start
static const uint64_t kBoundFixed = 8000;
static const uint64_t kBoundPerTile = 1000;
static const uint64_t kBoundPerBeat = 16;
static const uint64_t kBoundPerProduct = 2;
static const uint64_t kBoundPerRow = 4;

// Cycles from the cause of a fatal stop to irq where the case does not set the cause's cycle, the same
// four that an injected error response has to reach the write port
static const uint64_t kIrqCycles = RecordIrq::kErrorCycles;

// Cycles between the STATUS reads that watch a held read
static const uint64_t kHoldPoll = 4;

// Write a register while a Q-channel request falls the given number of cycles from the access phase
inline void write_with_request(Sim &sim, uint32_t addr, uint32_t data, int offset, const std::string &what) {
  uint64_t reads_before = sim.axi.read_bursts();
  uint64_t access_cycle = sim.cycle() + 10;
  uint64_t request_cycle = access_cycle + offset;

  // Start the write and drop qreq_n at the chosen cycle
  bool answered = false;
  for (int i = 0; i < 96 && !(answered && sim.cycle() >= access_cycle); i++) {
    if (sim.cycle() == access_cycle - 1) sim.apb_start(true, addr, data);
    if (sim.cycle() >= request_cycle) sim.set_qreq_n(false);
    sim.step();
    answered = sim.cycle() > request_cycle && (!sim.qaccept_n() || sim.qdeny());
  }
  if (!answered) sim.fail("no Q-channel answer around the " + what);

  // Hold an accepted request and check that nothing starts
  if (!sim.qaccept_n()) {
    if (!sim.apb_busy())
      sim.fail("request accepted after the " + what + " write completed with descriptors pending (qactive " +
               std::to_string(sim.qactive()) + ")");
    uint64_t reads_at_accept = sim.axi.read_bursts();
    sim.steps(300);
    if (sim.axi.read_bursts() != reads_at_accept) sim.fail("reads issued while accepted");
    sim.note("accepted around the " + what + ", " + std::to_string(reads_at_accept - reads_before) +
             " reads before it");
  } else {
    sim.note("denied around the " + what);
  }
  sim.set_qreq_n(true);
  sim.wait_apb();
}

// One case run from ring setup to the last record
class CaseRun {
 public:
  CaseRun(Sim &sim, const CaseSetup &setup, const Options &options)
      : sim_(sim),
        setup_(setup),
        options_(options),
        monitor_(sim, setup, options.error_grace),
        irq_check_(sim, setup, monitor_) {
    sim.cycle_hooks.clear();
    sim.cycle_hooks.push_back([this]() {
      if (sim_.irq() && !irq_previous_) irq_rise_cycle_ = sim_.cycle();
      irq_previous_ = sim_.irq();
      irq_check_.cycle();
    });
    std::vector<AxiInjection> injections;
    for (const auto &job : setup.jobs) {
      injections.insert(injections.end(), job.inject.begin(), job.inject.end());
    }
    sim.axi.set_injections(injections);
    hold_index_ = setup.held_job();
    if (hold_index_ >= 0) sim.axi.set_stall(setup.jobs[hold_index_].hold_addr);
  }

  ~CaseRun() { sim_.cycle_hooks.clear(); }
  CaseRun(const CaseRun &) = delete;
  CaseRun &operator=(const CaseRun &) = delete;

  // Program both rings and enable the engine
  void program() {
    sim_.note("programming rings: " + std::to_string(setup_.jobs.size()) + " jobs, dring " +
              std::to_string(setup_.dring_size) + " entries, cring " +
              std::to_string(setup_.cring_size) + " slots");
    sim_.write(MW_REG_DRING_BASE_LO, static_cast<uint32_t>(setup_.dring_base));
    sim_.write(MW_REG_DRING_BASE_HI, static_cast<uint32_t>(setup_.dring_base >> 32));
    sim_.write(MW_REG_DRING_SIZE, setup_.dring_size);
    sim_.write(MW_REG_CRING_BASE_LO, static_cast<uint32_t>(setup_.cring_base));
    sim_.write(MW_REG_CRING_BASE_HI, static_cast<uint32_t>(setup_.cring_base >> 32));
    sim_.write(MW_REG_CRING_SIZE, setup_.cring_size);
    sim_.write(MW_REG_IRQ_ENABLE, kIrqBits);
    if (hold_index_ >= 0) {
      const JobInfo &held = setup_.jobs[hold_index_];
      sim_.note("holding the read burst at " + hex(held.hold_addr) + " of job " + std::to_string(hold_index_) +
                ", TIMEOUT " + std::to_string(held.hold_timeout));
      sim_.write(MW_REG_TIMEOUT, held.hold_timeout);
    } else if (options_.run_timeout != 0) {
      sim_.note("TIMEOUT " + std::to_string(options_.run_timeout));
      sim_.write(MW_REG_TIMEOUT, options_.run_timeout);
    }
    sim_.write(MW_REG_CTRL, MW_CTRL_ENABLE | ctrl_bits_);
    jobs_counted_ = sim_.read(MW_REG_CNT_JOBS);
    busy_counted_ = read_busy();
    ecc_counted_ = sim_.read(MW_REG_CNT_ECC_CORR);
    if (sim_.read(MW_REG_DRING_SIZE) != setup_.dring_size || sim_.read(MW_REG_CRING_SIZE) != setup_.cring_size)
      sim_.fail("ring size registers do not hold the programmed values");
  }

  // Place as many descriptors as the ring holds, returning true when any were added
  bool stage() {
    uint64_t before = posted_;
    while (posted_ < std::min(setup_.jobs.size(), post_limit_) && posted_ - records_read_ < setup_.dring_size - 1) {
      const JobInfo &job = setup_.jobs[posted_];

      // Run a job with a SECDED injection alone, so that its counts and the next job's are its own
      bool alone = one_at_a_time_ || job.ecc.present || (posted_ > 0 && setup_.jobs[posted_ - 1].ecc.present);
      if (alone && posted_ > records_read_) break;
      if (before_post_) before_post_(posted_);
      if (job.ecc.present) arm_ecc(posted_);
      uint64_t entry = setup_.dring_base + (posted_ % setup_.dring_size) * MW_DESC_BYTES;
      if (entry != job.desc_addr) {
        for (unsigned i = 0; i < MW_DESC_BYTES; i++) sim_.memory.write(entry + i, setup_.image.read(job.desc_addr + i));
      }
      posted_++;
    }
    monitor_.set_posted(posted_);
    return posted_ != before;
  }

  uint32_t producer_index() const { return static_cast<uint32_t>(posted_ % setup_.dring_size); }

  void doorbell_written() {
    if (doorbell_cycle_ == 0) doorbell_cycle_ = sim_.cycle();
    for (; doorbell_posted_ < posted_; doorbell_posted_++) post_cycle_[doorbell_posted_] = sim_.cycle();
    restart_watchdog();
  }

  // Post descriptors and ring the doorbell
  void post() {
    if (!stage()) return;
    sim_.write(MW_REG_DRING_PROD, producer_index());
    doorbell_written();
  }

  void start() {
    program();
    post();
  }

  // Start, run to the last record and dump y, also when the run fails so that the SciPy check can tell
  // which side is wrong
  void run_to_end(const std::string &dump_path = "") {
    start();
    try {
      finish();
    } catch (const TestFailure &) {
      write_dump(dump_path);
      throw;
    }
    write_dump(dump_path);
  }

  // Run until every job has its record, or until the expected fatal stop
  void finish() {
    uint64_t last_poll = sim_.cycle();
    uint64_t last_sample = sim_.cycle();
    while (records_read_ < setup_.jobs.size() && !fatal_seen_) {
      watch_hold();
      if (options_.spec_bound) check_bounds();
      if (sim_.cycle() - job_start_ > job_bound(records_read_)) {
        std::string state = "STATUS " + hex(sim_.read(MW_REG_STATUS)) + ", DRING_CONS " +
                            std::to_string(sim_.read(MW_REG_DRING_CONS)) + ", CRING_WR " +
                            std::to_string(sim_.read(MW_REG_CRING_WR)) + ", " +
                            std::to_string(sim_.axi.outstanding()) + " bursts outstanding, last AXI handshake at cycle " +
                            std::to_string(sim_.axi.last_handshake());
        sim_.fail("watchdog: job " + std::to_string(records_read_) + " (tag " +
                  hex(setup_.jobs[records_read_].tag) + ") neither completed nor reported an error in " +
                  std::to_string(job_bound(records_read_)) + " cycles (" + state + ")");
      }
      uint64_t poll_interval = halted_ ? 256 : 4096;
      if (sampler_ && sim_.cycle() - last_sample >= sample_interval_) {
        sampler_();
        last_sample = sim_.cycle();
      } else if (sim_.irq() || irq_check_.take_service() || sim_.cycle() - last_poll >= poll_interval) {
        service();
        last_poll = sim_.cycle();
      } else {
        sim_.step();
      }
    }
    if (!fatal_seen_) check_hold();
    if (options_.spec_bound) {
      check_bounds();
      char text[120];
      std::snprintf(text, sizeof(text), "completion bound: the slowest job took %.1f%% of its bound (job %zu)",
                    100.0 * worst_bound_, worst_bound_job_);
      sim_.note(text);
    }
    if (fatal_seen_) return;
    check_interrupts();
    check_idle();
  }

  // Dump every job's y in the format of the SciPy check
  void write_dump(const std::string &path) {
    if (path.empty()) return;
    std::ofstream file(path, std::ios::binary);
    for (size_t index = 0; index < setup_.jobs.size(); index++) {
      const JobInfo &job = setup_.jobs[index];
      uint32_t count = statuses_[index] == MW_ST_OK ? job.m : 0;
      uint8_t header[32] = {'M', 'W', 'Y', '1'};
      uint32_t job_index = static_cast<uint32_t>(index);
      std::memcpy(header + 4, &job_index, 4);
      header[8] = static_cast<uint8_t>(statuses_[index] < 0 ? 0xFF : statuses_[index]);
      header[9] = job.b32 ? 1 : 0;
      std::memcpy(header + 12, &count, 4);
      std::memcpy(header + 16, &job.y_addr, 8);
      std::memcpy(header + 24, &record_nnz_[index], 8);
      file.write(reinterpret_cast<const char *>(header), sizeof header);
      file.write(reinterpret_cast<const char *>(monitor_.trace(index).y_data.data()),
                 static_cast<std::streamsize>(count) * job.element_bytes());
    }
    if (!file) {
      std::printf("  cannot write %s\n", path.c_str());
      return;
    }
    sim_.note("y written to " + path);
  }

  void set_resume_request(int offset) { resume_request_ = offset; }
  void set_ctrl_bits(uint32_t bits) { ctrl_bits_ = bits; }
  uint32_t ctrl_bits() const { return ctrl_bits_; }

  // Post each job only after the record of the one before
  void set_one_at_a_time(bool value) { one_at_a_time_ = value; }

  // Post no job from this index on until the limit is raised
  void set_post_limit(size_t limit) { post_limit_ = limit; }
  void set_before_post(const std::function<void(size_t)> &action) { before_post_ = action; }
  void set_after_record(const std::function<void(size_t, int)> &action) { after_record_ = action; }
  void set_sampler(const std::function<void()> &action, uint64_t interval) {
    sampler_ = action;
    sample_interval_ = interval;
  }

  // Keep the final CNT_JOBS and CNT_BUSY checks valid after CTRL.CNT_CLEAR, which is written with the engine idle
  void counters_cleared() {
    jobs_counted_ = 0U - static_cast<uint32_t>(records_read_);
    busy_counted_ = 0;
    busy_from_ = records_read_;
  }
  void set_before_resume(const std::function<void()> &action) { before_resume_ = action; }
  // Leave the ring halted after an error record, for a test that writes RESUME itself
  void set_auto_resume(bool value) { auto_resume_ = value; }
  void expect_fatal() { fatal_expected_ = true; }
  bool fatal_seen() const { return fatal_seen_; }
  bool fatal_irq_pin() const { return fatal_irq_pin_; }
  uint64_t records_read() const { return records_read_; }
  uint64_t doorbell_cycle() const { return doorbell_cycle_; }
  uint64_t irq_rise_cycle() const { return irq_rise_cycle_; }
  JobMonitor &monitor() { return monitor_; }

 private:
  // Completion bound of a job, stated in the verification document
  uint64_t spec_bound(size_t index) const {
    const JobInfo &job = setup_.jobs[index];
    uint64_t bound = kBoundFixed + kBoundPerTile * job.tiles + kBoundPerBeat * job.beats +
                     kBoundPerProduct * job.busiest_lane_nnz() + kBoundPerRow * job.m;
    for (const auto &region : job.slow_reads)
      bound += static_cast<uint64_t>(region.extra) * ((region.bytes + kBeatBytes - 1) / kBeatBytes);
    return bound + hold_window(index) + options_.bresp_hold + 2ULL * options_.record_delay + options_.slow_reader +
           irq_check_.held_cycles(index);
  }

  // Cycles a held read may add: TIMEOUT, and the work the job can still do after its last handshake
  uint64_t hold_slack(const JobInfo &job) const {
    return kBoundPerTile + kBoundPerProduct * job.busiest_lane_nnz() + kBoundPerRow * job.m;
  }

  uint64_t hold_window(size_t index) const {
    const JobInfo &job = setup_.jobs[index];
    return (job.hold ? job.hold_timeout + hold_slack(job) : 0) + watch_window(index);
  }

  // Cycles a held transfer of a watchdog case may add to its job, the job before and those after
  uint64_t watch_window(size_t index) const {
    const WatchHold &watch = setup_.watch;
    if (!watch.present || index + 1 < watch.job) return 0;
    return watch.timeout + watch.release + hold_slack(setup_.jobs[index]);
  }

  // Last event of the job watch that the ports show: an R or W beat of any kind on any port
  // Retired products and tiles are not visible, so they only move the watch's last restart later, by
  // at most the work that the job can do without the bus.
  uint64_t hold_progress() const { return sim_.axi.last_beat(); }

  // Release the held read once the ring halts, judging the cycle against TIMEOUT
  // HALTED may not be set before TIMEOUT cycles have passed since the last R or W beat, and must be
  // set TIMEOUT cycles after that beat plus the work left after it.
  void watch_hold() {
    if (hold_index_ < 0 || hold_released_ || !sim_.axi.stall_taken() || sim_.cycle() < next_hold_poll_) return;
    const JobInfo &job = setup_.jobs[hold_index_];
    uint32_t status = sim_.read(MW_REG_STATUS);
    uint64_t read_cycle = sim_.apb_last().end_cycle;
    next_hold_poll_ = sim_.cycle() + kHoldPoll;
    uint64_t progress = hold_progress();
    uint64_t latest = progress + job.hold_timeout + hold_slack(job);
    if (status & MW_STATUS_HALTED) {
      sim_.note("ring halted with job " + std::to_string(hold_index_) + " on the held read, STATUS read at cycle " +
                std::to_string(read_cycle) + ", " + std::to_string(read_cycle - progress) +
                " cycles after the last R or W beat");
      if (read_cycle + 2 < progress + job.hold_timeout)
        sim_.fail("job " + std::to_string(hold_index_) + " halted the ring by cycle " + std::to_string(read_cycle) +
                  ", only " + std::to_string(read_cycle - progress) + " cycles after the last R or W beat at cycle " +
                  std::to_string(progress) + ", with TIMEOUT " + std::to_string(job.hold_timeout));
      monitor_.set_detected(static_cast<size_t>(hold_index_), read_cycle);
    } else if (read_cycle > latest) {
      hold_late_cycle_ = read_cycle;
      hold_quiet_since_ = progress;
      sim_.note("ring not halted by cycle " + std::to_string(read_cycle) + ", releasing the held read");
    } else {
      return;
    }
    sim_.axi.release_stall();
    hold_released_ = true;
  }

  // After the last record: the held read was issued, and released by the halt
  void check_hold() {
    if (hold_index_ < 0) return;
    if (!sim_.axi.stall_taken()) sim_.fail("the read burst to hold at " + hex(setup_.jobs[hold_index_].hold_addr) +
                                           " was never issued");
    if (hold_late_cycle_ != 0)
      sim_.fail("STATUS.HALTED still clear at cycle " + std::to_string(hold_late_cycle_) + ", more than TIMEOUT " +
                std::to_string(setup_.jobs[hold_index_].hold_timeout) + " and " +
                std::to_string(hold_slack(setup_.jobs[hold_index_])) + " cycles after the last R or W beat (cycle " +
                std::to_string(hold_quiet_since_) + "), with job " + std::to_string(hold_index_) +
                " stalled on the held read");
  }

  // First cycle a job may run: posted, its predecessor's record answered, the ring resumed and a slot free
  uint64_t bound_start(size_t index, uint64_t before) const {
    uint64_t start = post_cycle_[index];
    if (index > 0) start = std::max(start, monitor_.trace(index - 1).record_done_cycle);
    for (uint64_t cycle : resume_cycles_) {
      if (cycle <= before) start = std::max(start, cycle);
    }
    uint64_t reads_needed = index + 2 > setup_.cring_size ? index + 2 - setup_.cring_size : 0;
    if (reads_needed > 0 && reads_needed <= freed_cycles_.size())
      start = std::max(start, freed_cycles_[reads_needed - 1]);
    return start;
  }

  // Every posted job completes or reports an error within its bound
  void check_bounds() {
    if (setup_.jobs[0].beats == 0) sim_.fail("the case file gives no beats for the completion bound");
    size_t done = static_cast<size_t>(monitor_.records_done());
    for (; bound_checked_ < done; bound_checked_++) {
      uint64_t end = monitor_.trace(bound_checked_).record_done_cycle;
      uint64_t taken = end - std::min(end, bound_start(bound_checked_, end));
      double share = static_cast<double>(taken) / static_cast<double>(spec_bound(bound_checked_));
      if (share > worst_bound_) {
        worst_bound_ = share;
        worst_bound_job_ = bound_checked_;
      }
      if (taken > spec_bound(bound_checked_)) bound_failure(bound_checked_, taken);
    }
    if (done < setup_.jobs.size() && done < doorbell_posted_) {
      uint64_t taken = sim_.cycle() - std::min(sim_.cycle(), bound_start(done, sim_.cycle()));
      if (taken > spec_bound(done)) bound_failure(done, taken);
    }
  }

  void bound_failure(size_t index, uint64_t taken) {
    const JobInfo &job = setup_.jobs[index];
    sim_.fail("job " + std::to_string(index) + " (tag " + hex(job.tag) + ") took " + std::to_string(taken) +
              " cycles to its record response, over its completion bound of " + std::to_string(spec_bound(index)) +
              " (" + std::to_string(job.tiles) + " tiles, " + std::to_string(job.beats) + " beats, " +
              std::to_string(job.busiest_lane_nnz()) + " nonzeros on the busiest lane, " + std::to_string(job.m) +
              " rows)");
  }

  uint64_t job_bound(size_t index) const {
    const JobInfo &job = setup_.jobs[index];
    uint64_t factor = 1;
    if (options_.random_latency) factor = 2;
    if (options_.backpressure) factor = 3;
    uint64_t bound = 20000 + 50 * job.nnz / Sim::kLanes + 20ULL * job.m;
    return bound * factor + hold_window(index) + options_.bresp_hold + 2ULL * options_.record_delay +
           options_.slow_reader;
  }

  void restart_watchdog() { job_start_ = sim_.cycle(); }

  // Interrupt handler
  void service() {
    // DONE and ERROR belong to the record interrupt check, which clears them itself
    uint32_t irq_status = sim_.read(MW_REG_IRQ_STATUS);
    bool irq_pin = sim_.irq();
    if (irq_status & MW_IRQ_FATAL) irq_check_.stop_seen();
    if (irq_status & MW_IRQ_FATAL) sim_.write(MW_REG_IRQ_STATUS, MW_IRQ_FATAL);
    if ((irq_status & MW_IRQ_FATAL) && !fatal_expected_) {
      sim_.fail("fatal stop: FATAL_TAG " + hex(sim_.read(MW_REG_FATAL_TAG)) + ", FATAL_STATUS " +
                hex(sim_.read(MW_REG_FATAL_STATUS)));
    }

    uint32_t write_index = sim_.read(MW_REG_CRING_WR) & MW_RING_INDEX_MASK;
    uint64_t available = (write_index + setup_.cring_size - records_read_ % setup_.cring_size) %
                         setup_.cring_size;
    if (records_read_ + available > monitor_.records_done())
      sim_.fail("CRING_WR " + std::to_string(write_index) + " counts a record before its write response");

    bool error = false;
    for (uint64_t i = 0; i < available; i++) {
      if (process_record(records_read_)) error = true;
      records_read_++;
      restart_watchdog();
      if (options_.slow_reader != 0 || i + 1 == available) {
        sim_.steps(options_.slow_reader);
        sim_.write(MW_REG_CRING_RD, static_cast<uint32_t>(records_read_ % setup_.cring_size));
        monitor_.set_freed(records_read_);
        freed_cycles_.resize(records_read_, sim_.cycle());
      }
    }

    // Collect the records written before an expected fatal stop, then stop servicing
    if (irq_status & MW_IRQ_FATAL) {
      fatal_seen_ = true;
      fatal_irq_pin_ = irq_pin;
      return;
    }

    if (error) halted_ = true;
    if (halted_ && auto_resume_ && records_read_ < setup_.jobs.size()) resume_after_halt();
    post();
  }

  // Write the entry first, then the injection
  void arm_ecc(size_t index) {
    const EccInjection &ecc = setup_.jobs[index].ecc;
    sim_.note("job " + std::to_string(index) + ": ECC_ENTRY " + std::to_string(ecc.entry) + ", ECC_INJECT " +
              hex(ecc.inject));
    sim_.write(MW_REG_ECC_ENTRY, ecc.entry);
    sim_.write(MW_REG_ECC_INJECT, ecc.inject);
  }

  // Corrected count and uncorrectable flag of one job, then clear them
  void check_ecc_status(size_t index, const std::string &name) {
    if (setup_.ecc_saturate) {
      check_ecc_saturation(index, name);
      return;
    }
    const EccInjection &ecc = setup_.jobs[index].ecc;
    uint32_t value = sim_.read(MW_REG_ECC_STATUS);
    uint32_t corrected = MW_ECC_STAT_COUNT(value);
    bool seen = (value & MW_ECC_STAT_FAIL) != 0;
    bool expect_seen = ecc.present && ecc.uncorrectable;
    uint32_t low = ecc.present ? ecc.corrected_min : 0;
    uint32_t high = ecc.present ? ecc.corrected_max : 0;
    sim_.note(name + ": ECC_STATUS " + hex(value));
    if (corrected < low || corrected > high)
      sim_.fail(name + ": ECC_STATUS counts " + std::to_string(corrected) + " corrected reads, expected " +
                (low == high ? std::to_string(low) : std::to_string(low) + " to " + std::to_string(high)));
    if (seen != expect_seen)
      sim_.fail(name + ": ECC_STATUS[16] is " + std::to_string(seen) + ", expected " + std::to_string(expect_seen));
    if (ecc.present) {
      uint32_t inject = sim_.read(MW_REG_ECC_INJECT);
      if (inject & kEccInjectKinds) sim_.fail(name + ": ECC_INJECT still reads " + hex(inject) + " after the job");
    }
    sim_.write(MW_REG_ECC_STATUS, MW_ECC_STAT_COUNT_MASK | MW_ECC_STAT_FAIL);
    if (sim_.read(MW_REG_ECC_STATUS) != 0) sim_.fail(name + ": ECC_STATUS not cleared by writing ones");
  }

  // Keep ECC_STATUS over the case and compare it with CNT_ECC_CORR, which counts the same
  // words without saturating. The count must pass 0xFFFF by the last job.
  void check_ecc_saturation(size_t index, const std::string &name) {
    const EccInjection &ecc = setup_.jobs[index].ecc;
    uint32_t counted = sim_.read(MW_REG_CNT_ECC_CORR);
    uint32_t corrected = counted - ecc_counted_;
    ecc_counted_ = counted;
    ecc_total_ += corrected;
    uint32_t low = ecc.present ? ecc.corrected_min : 0;
    uint32_t high = ecc.present ? ecc.corrected_max : 0;
    if (corrected < low || corrected > high)
      sim_.fail(name + ": CNT_ECC_CORR counts " + std::to_string(corrected) + " corrected reads, expected " +
                std::to_string(low) + " to " + std::to_string(high));

    uint32_t value = sim_.read(MW_REG_ECC_STATUS);
    uint64_t expected = std::min<uint64_t>(ecc_total_, MW_ECC_STAT_COUNT_MASK);
    sim_.note(name + ": ECC_STATUS " + hex(value) + ", " + std::to_string(ecc_total_) + " corrected reads in the case");
    if (MW_ECC_STAT_COUNT(value) != expected)
      sim_.fail(name + ": ECC_STATUS counts " + std::to_string(MW_ECC_STAT_COUNT(value)) + ", expected " +
                std::to_string(expected) + " from CNT_ECC_CORR");
    if (value & MW_ECC_STAT_FAIL) sim_.fail(name + ": ECC_STATUS[16] set without an uncorrectable error");
    uint32_t inject = sim_.read(MW_REG_ECC_INJECT);
    if (ecc.present && (inject & kEccInjectKinds))
      sim_.fail(name + ": ECC_INJECT still reads " + hex(inject) + " after the job");
    if (index + 1 == setup_.jobs.size() && ecc_total_ <= MW_ECC_STAT_COUNT_MASK)
      sim_.fail(name + ": the case counts " + std::to_string(ecc_total_) + " corrected reads, too few to saturate " +
                "ECC_STATUS");
  }

  // Detail of the record: a given value, or the address of the first failing y burst
  void check_detail(size_t index, int status, const std::string &name) {
    const JobInfo &job = setup_.jobs[index];
    uint64_t slot = setup_.cring_base + (index % setup_.cring_size) * MW_RECORD_BYTES;
    uint64_t detail = sim_.memory.read_le(slot + MW_REC_DETAIL, 8);
    if (job.has_detail && status == job.expect_status && detail != job.expect_detail)
      sim_.fail(name + ": record detail " + hex(detail) + ", expected " + hex(job.expect_detail));
    unsigned unit = sim_.memory.read(slot + MW_REC_UNIT);
    if (job.has_unit && status == job.expect_status && unit != job.expect_unit)
      sim_.fail(name + ": record unit " + std::to_string(unit) + ", expected lane " + std::to_string(job.expect_unit));
    if (!job.write_detail || status != MW_ST_WRITE_ERROR) return;
    const AxiInjection *first = nullptr;
    for (const auto &injection : sim_.axi.injections()) {
      if (!injection.write || injection.job != static_cast<int>(index) || injection.fired_cycle == 0) continue;
      if (first == nullptr || injection.fired_cycle < first->fired_cycle) first = &injection;
    }
    if (first == nullptr) sim_.fail(name + ": WRITE_ERROR with no failing write response of the job");
    if (detail != first->burst_addr)
      sim_.fail(name + ": record detail " + hex(detail) + ", expected the failing burst address " +
                hex(first->burst_addr));
  }

  // Cycles and nonzeros of a job that a column index stopped in the datapath
  void check_column_range(const JobInfo &job, uint64_t cycles, uint64_t nnz, const std::string &name) {
    if (job.lane_nnz.empty()) sim_.fail(name + ": the case gives no lane nonzero counts to bound the record");
    uint64_t dealt = 0;
    for (uint64_t count : job.lane_nnz) dealt += count;
    if (cycles == 0) sim_.fail(name + ": COLUMN_RANGE record counts 0 cycles for a job that started");
    if (nnz > dealt)
      sim_.fail(name + ": COLUMN_RANGE record counts " + std::to_string(nnz) + " nonzeros, more than the " +
                std::to_string(dealt) + " of its streams");
  }

  // Record of a descriptor that was read with an error and never started
  void check_descriptor_error(size_t index, const uint8_t *record, const std::string &name) {
    uint64_t entry = setup_.dring_base + (index % setup_.dring_size) * MW_DESC_BYTES;
    uint64_t detail = 0;
    uint64_t cycles = 0;
    uint64_t nnz = 0;
    std::memcpy(&detail, record + MW_REC_DETAIL, 8);
    std::memcpy(&cycles, record + MW_REC_CYCLES, 8);
    std::memcpy(&nnz, record + MW_REC_NONZEROS, 8);
    if (record[MW_REC_STATUS] != MW_ST_READ_ERROR)
      sim_.fail(name + ": status " + std::to_string(record[MW_REC_STATUS]) +
                " after a descriptor read error, expected " + std::to_string(MW_ST_READ_ERROR));
    if (record[MW_REC_UNIT] != 0)
      sim_.fail(name + ": record unit " + std::to_string(record[MW_REC_UNIT]) + " after a descriptor read error");
    if (detail != entry)
      sim_.fail(name + ": record detail " + hex(detail) + ", expected the descriptor entry " + hex(entry));
    if (cycles != 0 || nnz != 0)
      sim_.fail(name + ": record counts " + std::to_string(cycles) + " cycles and " + std::to_string(nnz) +
                " nonzeros for a descriptor that never started");
  }

  // Check one completion record and the job it reports
  bool process_record(size_t index) {
    const JobInfo &job = setup_.jobs[index];
    const JobTrace &trace = monitor_.trace(index);
    uint64_t slot = setup_.cring_base + (index % setup_.cring_size) * MW_RECORD_BYTES;
    uint8_t record[MW_RECORD_BYTES];
    for (unsigned i = 0; i < MW_RECORD_BYTES; i++) record[i] = sim_.memory.read(slot + i);
    std::string name = setup_.name + " job " + std::to_string(index);

    if (!trace.record_done) sim_.fail(name + ": record counted by CRING_WR but never written");
    if (std::memcmp(record, trace.record, MW_RECORD_BYTES) != 0)
      sim_.fail(name + ": record in memory differs from the record written on the bus");

    uint32_t tag = static_cast<uint32_t>(sim_.memory.read_le(slot + MW_REC_TAG, 4));
    int status = record[MW_REC_STATUS];
    uint16_t flags = static_cast<uint16_t>(sim_.memory.read_le(slot + MW_REC_FLAGS, 2));
    uint64_t cycles = sim_.memory.read_le(slot + MW_REC_CYCLES, 8);
    uint64_t nnz = sim_.memory.read_le(slot + MW_REC_NONZEROS, 8);
    sim_.note(name + ": record tag " + hex(tag) + " status " + std::to_string(status) + " unit " +
              std::to_string(record[MW_REC_UNIT]) + " detail " + hex(sim_.memory.read_le(slot + MW_REC_DETAIL, 8)) +
              " nnz " + std::to_string(nnz) + " cycles " + std::to_string(cycles));

    // Expect tag 0 when the descriptor beat holding the tag was read with an error
    const EntryRead &entry = monitor_.entry_read(index);
    uint32_t expect_tag = entry.tag_failed ? 0 : job.tag;
    if (tag != expect_tag) sim_.fail(name + ": record tag " + hex(tag) + ", expected " + hex(expect_tag));
    if (entry.any_failed) check_descriptor_error(index, record, name);
    if (flags != MW_RECORD_VALID)
      sim_.fail(name + ": record flags read " + hex(flags) + ", expected " + hex(MW_RECORD_VALID));
    // A job that started before its predecessor's write error was reported is aborted with
    // PRIOR_WRITE_ERROR, and one that had not started runs after the resume, so either is legal.
    bool discarded_ok = job.or_discarded && status == MW_ST_OK;
    bool prior_ok = status == MW_ST_PRIOR_WRITE_ERROR && index > 0 && statuses_[index - 1] == MW_ST_WRITE_ERROR;
    if (status != job.expect_status && !discarded_ok && !prior_ok)
      sim_.fail(name + ": status " + std::to_string(status) + ", expected " +
                std::to_string(job.expect_status));
    statuses_[index] = status;
    record_nnz_[index] = nnz;
    record_cycles_[index] = cycles;
    check_detail(index, status, name);
    if (status == MW_ST_COLUMN_RANGE && status == job.expect_status) check_column_range(job, cycles, nnz, name);
    if (job.hold && status == MW_ST_TIMEOUT) {
      if (cycles < job.hold_timeout)
        sim_.fail(name + ": TIMEOUT record counts " + std::to_string(cycles) + " cycles, fewer than TIMEOUT " +
                  std::to_string(job.hold_timeout));
      if (nnz > job.nnz)
        sim_.fail(name + ": TIMEOUT record counts " + std::to_string(nnz) + " nonzeros, more than the job's " +
                  std::to_string(job.nnz));
    }
    if (after_record_) after_record_(index, status);
    if (setup_.any_ecc()) check_ecc_status(index, name);
    if (status != MW_ST_OK) return true;

    if (nnz != job.nnz)
      sim_.fail(name + ": record counts " + std::to_string(nnz) + " nonzeros, expected " +
                std::to_string(job.nnz));
    check_y(index, name);
    return false;
  }

  // Compare y bit for bit with the reference model
  void check_y(size_t index, const std::string &name) {
    const JobInfo &job = setup_.jobs[index];
    const JobTrace &trace = monitor_.trace(index);
    if (job.expected_y.size() != job.y_bytes())
      sim_.fail(name + ": the reference model has no y for this job (it predicts status " +
                std::to_string(job.model_status) + ")");

    int size = job.element_bytes();
    for (uint32_t row = 0; row < job.m; row++) {
      uint64_t offset = static_cast<uint64_t>(row) * size;
      uint64_t expected = 0;
      uint64_t got = 0;
      bool written = true;
      for (int i = 0; i < size; i++) {
        expected |= static_cast<uint64_t>(job.expected_y[offset + i]) << (8 * i);
        got |= static_cast<uint64_t>(trace.y_data[offset + i]) << (8 * i);
        written = written && trace.y_written[offset + i];
      }
      if (!written) sim_.fail(name + ": y row " + std::to_string(row) + " was never written");
      if (expected != got) {
        double expected_value = 0.0;
        double got_value = 0.0;
        if (size == 8) {
          std::memcpy(&expected_value, &expected, 8);
          std::memcpy(&got_value, &got, 8);
        } else {
          float narrow = 0.0f;
          uint32_t bits = static_cast<uint32_t>(expected);
          std::memcpy(&narrow, &bits, 4);
          expected_value = narrow;
          bits = static_cast<uint32_t>(got);
          std::memcpy(&narrow, &bits, 4);
          got_value = narrow;
        }
        char text[160];
        std::snprintf(text, sizeof(text), "first wrong y row %u: expected %s (%.17g), got %s (%.17g)",
                      row, hex(expected).c_str(), expected_value, hex(got).c_str(), got_value);
        sim_.fail(name + ": " + text);
      }
    }
  }

  // Wait for every started job's record, check the ring stays halted, then resume
  void resume_after_halt() {
    uint32_t status = sim_.read(MW_REG_STATUS);
    if (!(status & MW_STATUS_HALTED)) return;
    uint32_t consumer = sim_.read(MW_REG_DRING_CONS) & MW_RING_INDEX_MASK;
    uint64_t in_ring = (posted_ % setup_.dring_size + setup_.dring_size - consumer) % setup_.dring_size;
    uint64_t started = posted_ - in_ring;
    if (records_read_ < started) return;

    sim_.note("ring halted after " + std::to_string(records_read_) + " records, checking it stays quiet");
    monitor_.set_quiet(true);
    uint64_t writes_before = monitor_.y_bursts();
    sim_.steps(500);
    monitor_.set_quiet(false);
    if (monitor_.y_bursts() != writes_before) sim_.fail("y written while the ring is halted");
    if ((sim_.read(MW_REG_DRING_CONS) & MW_RING_INDEX_MASK) != consumer) sim_.fail("DRING_CONS moved while halted");
    if (!(sim_.read(MW_REG_STATUS) & MW_STATUS_HALTED)) sim_.fail("STATUS.HALTED cleared without a resume");

    if (before_resume_) before_resume_();
    sim_.note("resuming");
    if (resume_request_ == kNoRequest) {
      sim_.write(MW_REG_CTRL, MW_CTRL_ENABLE | MW_CTRL_RESUME | ctrl_bits_);
    } else {
      write_with_request(sim_, MW_REG_CTRL, MW_CTRL_ENABLE | MW_CTRL_RESUME | ctrl_bits_, resume_request_, "resume");
      resume_request_ = kNoRequest;
    }
    monitor_.resumed(sim_.cycle());
    resume_cycles_.push_back(sim_.cycle());
    if (sim_.read(MW_REG_CTRL) & MW_CTRL_RESUME) sim_.fail("CTRL.RESUME reads 1");
    halted_ = false;
    restart_watchdog();
  }

  // Final state: ring drained, engine idle, counters agree, halted after a final error
  void check_idle() {
    uint64_t start = sim_.cycle();
    while (sim_.read(MW_REG_STATUS) & MW_STATUS_BUSY) {
      if (sim_.cycle() - start > 1000) sim_.fail("STATUS.BUSY still set 1000 cycles after the last record");
    }
    uint32_t status = sim_.read(MW_REG_STATUS);
    if (MW_STATUS_LAST(status) != static_cast<uint32_t>(statuses_.back()))
      sim_.fail("STATUS[15:8] reads " + hex(MW_STATUS_LAST(status)) + ", last record status " +
                hex(static_cast<uint64_t>(statuses_.back())));
    if ((sim_.read(MW_REG_DRING_CONS) & MW_RING_INDEX_MASK) != posted_ % setup_.dring_size)
      sim_.fail("DRING_CONS does not reach DRING_PROD");
    if ((sim_.read(MW_REG_CNT_JOBS) - jobs_counted_) != setup_.jobs.size())
      sim_.fail("CNT_JOBS did not count every record");
    check_busy();
    if (halted_) {
      if (!(status & MW_STATUS_HALTED)) sim_.fail("STATUS.HALTED not set after the final error record");
      monitor_.set_quiet(true);
      sim_.steps(500);
      monitor_.set_quiet(false);
    }
  }

  // Read CNT_BUSY, low half first
  uint64_t read_busy() {
    uint64_t value = sim_.read(MW_REG_CNT_BUSY_LO);
    return value | (static_cast<uint64_t>(sim_.read(MW_REG_CNT_BUSY_HI)) << 32);
  }

  // CNT_BUSY advances by exactly the cycles of each record, so over the run it moves by their sum
  void check_busy() {
    uint64_t cycles = 0;
    for (size_t index = busy_from_; index < setup_.jobs.size(); index++) cycles += record_cycles_[index];
    uint64_t counted = read_busy() - busy_counted_;
    std::string since = busy_from_ == 0 ? "the start" : "the CNT_CLEAR before job " + std::to_string(busy_from_);
    sim_.note("CNT_BUSY moved by " + std::to_string(counted) + " since " + since + ", the records of that time give " +
              std::to_string(cycles) + " cycles");
    if (counted != cycles)
      sim_.fail("CNT_BUSY moved by " + std::to_string(counted) + " from " + since + " to the idle engine after the " +
                "last record, expected " + std::to_string(cycles) + ", the sum of the cycles of the records");
  }

  // Every record's interrupt was judged before the run ends
  void check_interrupts() {
    uint64_t start = sim_.cycle();
    while (!irq_check_.idle()) {
      if (sim_.cycle() - start > 1000)
        sim_.fail("the interrupt of job " + std::to_string(irq_check_.pending_job()) +
                  "'s record was not judged 1000 cycles after the last record");
      sim_.step();
    }
    if (irq_check_.judged() != monitor_.records_done())
      sim_.fail(std::to_string(irq_check_.judged()) + " record interrupts judged for " +
                std::to_string(monitor_.records_done()) + " records");
    sim_.note(irq_check_.summary());
  }

  Sim &sim_;
  const CaseSetup &setup_;
  const Options &options_;
  JobMonitor monitor_;
  RecordIrq irq_check_;
  uint64_t posted_ = 0;
  uint64_t doorbell_posted_ = 0;
  uint64_t records_read_ = 0;
  std::vector<uint64_t> post_cycle_ = std::vector<uint64_t>(setup_.jobs.size(), 0);
  std::vector<uint64_t> resume_cycles_;
  std::vector<uint64_t> freed_cycles_;
  size_t bound_checked_ = 0;
  double worst_bound_ = 0.0;
  size_t worst_bound_job_ = 0;
  uint64_t doorbell_cycle_ = 0;
  uint64_t irq_rise_cycle_ = 0;
  uint64_t job_start_ = 0;
  uint32_t jobs_counted_ = 0;
  bool irq_previous_ = false;
  int hold_index_ = -1;
  bool hold_released_ = false;
  uint64_t next_hold_poll_ = 0;
  uint64_t hold_late_cycle_ = 0;
  uint64_t hold_quiet_since_ = 0;
  std::vector<int> statuses_ = std::vector<int>(setup_.jobs.size(), -1);
  std::vector<uint64_t> record_nnz_ = std::vector<uint64_t>(setup_.jobs.size(), 0);
  std::vector<uint64_t> record_cycles_ = std::vector<uint64_t>(setup_.jobs.size(), 0);
  uint64_t busy_counted_ = 0;
  size_t busy_from_ = 0;
  bool halted_ = false;
  bool fatal_expected_ = false;
  bool fatal_seen_ = false;
  bool fatal_irq_pin_ = false;
  std::function<void()> before_resume_;
  std::function<void(size_t)> before_post_;
  std::function<void(size_t, int)> after_record_;
  std::function<void()> sampler_;
  uint64_t sample_interval_ = 0;
  uint32_t ctrl_bits_ = 0;
  bool one_at_a_time_ = false;
  bool auto_resume_ = true;
  size_t post_limit_ = SIZE_MAX;
  uint32_t ecc_counted_ = 0;
  uint64_t ecc_total_ = 0;
  static const int kNoRequest = 1000;
  int resume_request_ = kNoRequest;
};

#endif
