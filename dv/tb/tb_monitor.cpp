// Write, record and ordering monitors

#include "tb_monitor.h"

#include <algorithm>

JobMonitor::JobMonitor(Sim &sim, const CaseSetup &setup, unsigned error_grace)
    : sim_(sim),
      setup_(setup),
      error_grace_(error_grace),
      traces_(setup.jobs.size()),
      entries_(std::max<uint32_t>(setup.dring_size, 1)) {
  for (size_t j = 0; j < setup.jobs.size(); j++) {
    traces_[j].y_data.assign(setup.jobs[j].y_bytes(), 0);
    traces_[j].y_written.assign(setup.jobs[j].y_bytes(), 0);
  }

  AxiEvents &events = sim.axi.events();
  events.on_read_address = [this](int port, const AxiAddress &ar, uint64_t cycle) {
    on_read_address(port, ar, cycle);
  };
  events.on_read_beat = [this](int, uint64_t addr, unsigned resp, bool early_last, uint64_t cycle) {
    on_read_beat(addr, resp, early_last, cycle);
  };
  events.on_write_address = [this](const AxiAddress &aw, uint64_t since, uint64_t cycle) {
    on_write_address(aw, since, cycle);
  };
  events.on_write_burst = [this](const AxiAddress &aw, const std::vector<AxiWriteBeat> &beats,
                                 uint64_t cycle) { on_write_burst(aw, beats, cycle); };
  events.on_write_response = [this](const AxiAddress &aw, unsigned resp, uint64_t cycle) {
    on_write_response(aw, resp, cycle);
  };
}

JobMonitor::~JobMonitor() {
  AxiEvents &events = sim_.axi.events();
  events.on_read_address = nullptr;
  events.on_read_beat = nullptr;
  events.on_write_address = nullptr;
  events.on_write_burst = nullptr;
  events.on_write_response = nullptr;
}

// Check reads against fences and the halted ring
void JobMonitor::on_read_address(int port, const AxiAddress &ar, uint64_t cycle) {
  if (quiet_)
    sim_.fail("read issued on port " + std::to_string(port) + " at " + hex(ar.addr) +
              " while the ring is halted");

  // A job that fails validation, its lane table included, or whose descriptor read failed
  // reads no x and no y_old
  uint64_t end = ar.addr + (ar.len + 1) * kBeatBytes;
  for (size_t j = 0; j < setup_.jobs.size() && j < posted_; j++) {
    const JobInfo &job = setup_.jobs[j];
    bool read_failed = entry_read(j).any_failed && j + setup_.dring_size >= posted_;
    if (job.expect_status != MW_ST_DESC_INVALID && !read_failed) continue;
    uint64_t data_start = job.x_addr - job.x_addr % kBeatBytes;
    uint64_t data_end = job.y_addr + job.y_bytes();
    if (ar.addr < data_end && end > data_start)
      sim_.fail("job " + std::to_string(j) + " fails validation but reads " + hex(ar.addr) + " len " +
                std::to_string(ar.len) + " of its x or y on port " + std::to_string(port) + ", cycle " +
                std::to_string(cycle));
  }

  // A FENCE job's tile table and x are read only once it has started, whereas its descriptor and
  // lane table may be read during validation while earlier jobs run
  for (size_t j = 0; j < setup_.jobs.size() && j < posted_; j++) {
    const JobInfo &job = setup_.jobs[j];
    if (!job.fence || traces_[j].fence_checked || job.expect_status == MW_ST_DESC_INVALID) continue;
    uint64_t table_end = job.tile_table + Sim::kLanes * 8;
    uint64_t x_end = job.x_addr + static_cast<uint64_t>(job.n) * job.element_bytes();
    bool table = ar.addr < table_end && end > job.tile_table;
    bool x = ar.addr < x_end && end > job.x_addr;
    if (!table && !x) continue;

    // Use only regions that no other job shares
    bool shared = false;
    for (size_t k = 0; k < setup_.jobs.size(); k++) {
      const JobInfo &other = setup_.jobs[k];
      if (k == j) continue;
      if (table && other.tile_table == job.tile_table) shared = true;
      if (x && other.x_addr == job.x_addr) shared = true;
    }
    if (shared) continue;
    traces_[j].fence_checked = true;
    for (size_t k = 0; k < j; k++) {
      if (!traces_[k].record_done)
        sim_.fail("FENCE job " + std::to_string(j) + " read " + hex(ar.addr) + " before the record of job " +
                  std::to_string(k) + " had its response, cycle " + std::to_string(cycle));
    }
    sim_.note("FENCE job " + std::to_string(j) + " started after every earlier record");
  }
}

// Follow the reads of every descriptor ring entry, the first beat holding the tag
// A beat that carries an early RLAST before the entry's final beat fails like an error beat,
// but its data passes as it arrived, so an entry cut after its first beat keeps its tag.
void JobMonitor::on_read_beat(uint64_t addr, unsigned resp, bool early_last, uint64_t cycle) {
  uint64_t ring_bytes = static_cast<uint64_t>(setup_.dring_size) * MW_DESC_BYTES;
  if (addr < setup_.dring_base || addr >= setup_.dring_base + ring_bytes) {
    bool lane_table = false;
    for (const auto &job : setup_.jobs) {
      lane_table = lane_table || (addr >= job.lane_table &&
                                  addr < job.lane_table + static_cast<uint64_t>(Sim::kLanes) * MW_LT_ENTRY_BYTES);
    }
    if (!lane_table) last_data_beat_ = cycle;
    return;
  }
  uint64_t offset = addr - setup_.dring_base;
  EntryRead &entry = entries_[offset / MW_DESC_BYTES];
  bool ended_early = early_last && offset % MW_DESC_BYTES + kBeatBytes < MW_DESC_BYTES;
  bool failed = resp != kRespOkay || ended_early;
  if (offset % MW_DESC_BYTES == 0) {
    entry.tag_failed = resp != kRespOkay;
    entry.any_failed = failed;
  } else {
    entry.any_failed = entry.any_failed || failed;
  }
}

// Give a y burst to a job: rows of one job are written in increasing address order
bool JobMonitor::attribute_y(uint64_t addr, size_t &job) {
  size_t first = std::max<size_t>(write_job_, records_issued_);
  for (size_t j = first; j < setup_.jobs.size() && j < posted_; j++) {
    if (!setup_.jobs[j].y_contains(addr)) continue;
    if (j == first && traces_[j].any_y && addr <= traces_[j].last_y_addr) continue;
    job = j;
    write_job_ = j;
    return true;
  }
  return false;
}

// No y burst of an aborted job issues after its error is seen
void JobMonitor::check_after_error(size_t job, uint64_t addr, uint64_t valid_since) {
  for (const auto &injection : sim_.axi.injections()) {
    if (injection.fired_cycle == 0 || injection.fired_cycle < resume_cycle_) continue;
    size_t first = static_cast<size_t>(injection.job);
    size_t last = injection.write ? first + 1 : first;
    if (job < first || job > last) continue;
    if (valid_since > injection.fired_cycle + error_grace_) {
      sim_.fail("y write of job " + std::to_string(job) + " at " + hex(addr) + " issued at cycle " +
                std::to_string(valid_since) + ", after the injected error response at cycle " +
                std::to_string(injection.fired_cycle));
    }
  }
}

void JobMonitor::on_write_address(const AxiAddress &aw, uint64_t valid_since, uint64_t cycle) {
  uint64_t ring_bytes = static_cast<uint64_t>(setup_.cring_size) * MW_RECORD_BYTES;

  // Completion records
  if (aw.addr >= setup_.cring_base && aw.addr < setup_.cring_base + ring_bytes) {
    size_t job = records_issued_;
    uint64_t slot_addr = setup_.cring_base + (job % setup_.cring_size) * MW_RECORD_BYTES;
    if (job >= posted_)
      sim_.fail("record written at " + hex(aw.addr) + " with no descriptor posted for it");
    if (aw.addr != slot_addr || aw.len != 0)
      sim_.fail("record of job " + std::to_string(job) + " written at " + hex(aw.addr) + " len " +
                std::to_string(aw.len) + ", expected one beat at " + hex(slot_addr));
    if (records_issued_ + 1 - freed_ > setup_.cring_size - 1)
      sim_.fail("record of job " + std::to_string(job) + " overwrites an unread completion slot");
    for (size_t k = 0; k <= job; k++) {
      if (traces_[k].y_pending != 0)
        sim_.fail("record of job " + std::to_string(job) + " issued at cycle " +
                  std::to_string(cycle) + " while job " + std::to_string(k) + " has " +
                  std::to_string(traces_[k].y_pending) + " y writes without response");
    }
    traces_[job].record_issued = true;
    records_issued_++;
    awaiting_data_.push_back({kBurstRecord, job});
    return;
  }

  // y rows of a posted job
  size_t job = 0;
  if (!attribute_y(aw.addr, job))
    sim_.fail("stray write burst at " + hex(aw.addr) + " len " + std::to_string(aw.len) +
              ", cycle " + std::to_string(cycle));
  check_after_error(job, aw.addr, valid_since);
  if (detected_ && job == detected_job_ && valid_since > detected_cycle_)
    sim_.fail("y write of job " + std::to_string(job) + " at " + hex(aw.addr) + " issued at cycle " +
              std::to_string(valid_since) + ", after STATUS.HALTED read set at cycle " +
              std::to_string(detected_cycle_));
  JobTrace &trace = traces_[job];
  trace.any_y = true;
  trace.last_y_addr = aw.addr;
  trace.y_bursts++;
  trace.y_pending++;
  y_bursts_++;
  awaiting_data_.push_back({kBurstY, job});
}

void JobMonitor::on_write_burst(const AxiAddress &aw, const std::vector<AxiWriteBeat> &beats,
                                uint64_t cycle) {
  BurstOwner owner = awaiting_data_.front();
  awaiting_data_.pop_front();
  awaiting_response_.push_back(owner);
  uint64_t base = aw.addr & ~static_cast<uint64_t>(kBeatBytes - 1);

  // Record data
  if (owner.kind == kBurstRecord) {
    if (beats[0].strb != 0xFFFFFFFFU)
      sim_.fail("record of job " + std::to_string(owner.job) + " written with partial strobes");
    std::copy(beats[0].data, beats[0].data + MW_RECORD_BYTES, traces_[owner.job].record);
    return;
  }

  // y data, each byte once per job
  const JobInfo &job = setup_.jobs[owner.job];
  JobTrace &trace = traces_[owner.job];
  for (size_t b = 0; b < beats.size(); b++) {
    for (int i = 0; i < kBeatBytes; i++) {
      if (!((beats[b].strb >> i) & 1U)) continue;
      uint64_t addr = base + b * kBeatBytes + i;
      if (!job.y_contains(addr))
        sim_.fail("write strobe outside the y rows of job " + std::to_string(owner.job) + " at " +
                  hex(addr) + ", cycle " + std::to_string(cycle));
      uint64_t offset = addr - job.y_addr;
      if (trace.y_written[offset])
        sim_.fail("y row " + std::to_string(offset / job.element_bytes()) + " of job " +
                  std::to_string(owner.job) + " written twice, cycle " + std::to_string(cycle));
      trace.y_written[offset] = 1;
      trace.y_data[offset] = beats[b].data[i];
    }
  }
}

void JobMonitor::on_write_response(const AxiAddress &aw, unsigned resp, uint64_t cycle) {
  BurstOwner owner = awaiting_response_.front();
  awaiting_response_.pop_front();
  if (owner.kind == kBurstRecord) {
    traces_[owner.job].record_done = true;
    traces_[owner.job].record_done_cycle = cycle;
    traces_[owner.job].record_resp = resp;
    records_done_++;
    return;
  }
  traces_[owner.job].y_pending--;
}
