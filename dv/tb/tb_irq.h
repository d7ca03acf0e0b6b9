// Record interrupt check

#ifndef TB_IRQ_H
#define TB_IRQ_H

#include <algorithm>
#include <cstdint>
#include <string>
#include <vector>

#include "tb_case.h"
#include "tb_monitor.h"
#include "tb_sim.h"

// Judge the IRQ_STATUS bits of every record on their own. After each record's write response the
// check reads IRQ_STATUS, clears the bits it finds by writing ones and reads it again. The memory
// model keeps the next record's response back until then, so no two records share a reading.
class RecordIrq {
 public:
  // The pin may rise this many cycles after the response, the allowance of an injected error response
  static const uint64_t kRiseCycles = 4;

  RecordIrq(Sim &sim, const CaseSetup &setup, JobMonitor &monitor)
      : sim_(sim), setup_(setup), monitor_(monitor), held_cycles_(setup.jobs.size(), 0) {
    sim_.axi.events().hold_response = [this](const AxiAddress &aw) { return hold_response(aw); };
  }

  ~RecordIrq() {
    sim_.axi.events().hold_response = nullptr;
    sim_.apb_drop_queue();
  }

  RecordIrq(const RecordIrq &) = delete;
  RecordIrq &operator=(const RecordIrq &) = delete;

  // Follow the pin and start the reads, once per cycle from a cycle hook
  void cycle() {
    uint64_t now = sim_.cycle();
    if (state_ == kIdle && judged_ < monitor_.records_done()) {
      response_ = monitor_.trace(judged_).record_done_cycle;
      pin_at_response_ = sim_.irq();
      pin_rise_ = 0;
      pin_rose_ = false;
      state_ = kWatch;
    }
    if (state_ == kIdle) return;
    if (now > response_ && sim_.irq()) {
      pin_rose_ = true;
      if (pin_rise_ == 0) pin_rise_ = now;
    }
    if (state_ == kWatch && now >= response_ + kRiseCycles) {
      state_ = kReading;
      sim_.apb_queue(false, MW_REG_IRQ_STATUS, 0, [this](const ApbTransfer &read) { judge(read); });
    }
  }

  // Every record that has its response is judged
  bool idle() const { return state_ == kIdle && judged_ == monitor_.records_done(); }
  uint64_t judged() const { return judged_; }
  size_t pending_job() const { return static_cast<size_t>(judged_); }

  // Cycles the response of a job's record was kept back, which its completion bound allows
  uint64_t held_cycles(size_t job) const { return held_cycles_[job]; }

  // The handler saw IRQ_STATUS.FATAL, which it clears before a later reading here can show it
  void stop_seen() { stopped_ = true; }

  // A record set a bit since the handler last looked
  bool take_service() {
    bool due = service_due_;
    service_due_ = false;
    return due;
  }

  std::string summary() const {
    return "interrupt: " + std::to_string(judged_) + " records judged on their own, " + std::to_string(done_) +
           " set DONE, " + std::to_string(error_) + " set ERROR, " + std::to_string(none_) +
           " set neither; irq rose at most " + std::to_string(worst_rise_) + " cycles after a response; " +
           std::to_string(held_records_) + " record responses kept back " + std::to_string(held_total_) +
           " cycles in all while the record before was judged";
  }

 private:
  enum State { kIdle, kWatch, kReading, kClearing };

  // IRQ_STATUS bits that the write response of a record sets
  // A descriptor whose first beat fails has its flags taken as 0, so it sets ERROR alone.
  uint32_t raised_bits(size_t index) const {
    const JobTrace &trace = monitor_.trace(index);
    int status = trace.record[MW_REC_STATUS];
    bool tag_failed = status == MW_ST_READ_ERROR && monitor_.entry_read(index).tag_failed;
    uint32_t bits = status != MW_ST_OK ? MW_IRQ_ERROR : 0;
    if (setup_.jobs[index].irq && !tag_failed) bits |= MW_IRQ_DONE;
    return bits;
  }

  std::string record_name(size_t index) const {
    const JobTrace &trace = monitor_.trace(index);
    return "job " + std::to_string(index) + "'s record (status " + std::to_string(trace.record[MW_REC_STATUS]) +
           ", IRQ flag " + std::to_string(setup_.jobs[index].irq ? 1 : 0) + ", response at cycle " +
           std::to_string(response_) + ")";
  }

  // Keep a record's response back while the record before it is still being judged
  bool hold_response(const AxiAddress &aw) {
    uint64_t ring_bytes = static_cast<uint64_t>(setup_.cring_size) * MW_RECORD_BYTES;
    bool record = aw.addr >= setup_.cring_base && aw.addr < setup_.cring_base + ring_bytes;
    if (!record || idle()) return false;
    size_t job = static_cast<size_t>(monitor_.records_done());
    if (job < held_cycles_.size()) {
      if (held_cycles_[job] == 0) held_records_++;
      held_cycles_[job]++;
      held_total_++;
    }
    return true;
  }

  // First reading: exactly the bits of this record, and the pin as they ask
  void judge(const ApbTransfer &read) {
    size_t index = static_cast<size_t>(judged_);
    uint32_t value = read.rdata;
    uint32_t found = value & (MW_IRQ_DONE | MW_IRQ_ERROR);
    uint32_t want = raised_bits(index);
    uint32_t enabled = sim_.irq_enable();
    bool fatal = (value & MW_IRQ_FATAL) != 0 || stopped_;

    // After a fatal stop a late response changes no register, so its bits may be missing
    bool bits_ok = fatal ? (found & ~want) == 0 : found == want;
    if (!bits_ok)
      sim_.fail("IRQ_STATUS reads " + hex(value) + " at cycle " + std::to_string(read.end_cycle) + " after " +
                record_name(index) + ", expected DONE and ERROR to read " + hex(want));

    // The pin rises for an enabled bit of this record and stays low otherwise
    bool other = (value & enabled & ~(MW_IRQ_DONE | MW_IRQ_ERROR)) != 0;
    if (!other && !fatal) {
      if (pin_at_response_)
        sim_.fail("irq high at the write response of " + record_name(index) + " with IRQ_STATUS clear before it");
      if ((want & enabled) != 0 && (pin_rise_ == 0 || pin_rise_ > response_ + kRiseCycles))
        sim_.fail("irq not high within " + std::to_string(kRiseCycles) + " cycles of the write response of " +
                  record_name(index));
      if ((want & enabled) == 0 && pin_rose_)
        sim_.fail("irq rose at cycle " + std::to_string(pin_rise_) + " after " + record_name(index) +
                  ", which sets no enabled bit");
    }
    if ((want & enabled) != 0 && pin_rise_ != 0) worst_rise_ = std::max(worst_rise_, pin_rise_ - response_);
    if (found & MW_IRQ_DONE) done_++;
    if (found & MW_IRQ_ERROR) error_++;
    if (found == 0) none_++;
    if (found != 0) service_due_ = true;

    if (found == 0) {
      close();
      return;
    }

    // Clear what was found and read it back
    state_ = kClearing;
    cleared_ = found;
    sim_.apb_queue(true, MW_REG_IRQ_STATUS, found, nullptr);
    sim_.apb_queue(false, MW_REG_IRQ_STATUS, 0, [this](const ApbTransfer &again) { check_clear(again); });
  }

  void check_clear(const ApbTransfer &read) {
    size_t index = static_cast<size_t>(judged_);
    if (read.rdata & cleared_)
      sim_.fail("IRQ_STATUS reads " + hex(read.rdata) + " at cycle " + std::to_string(read.end_cycle) +
                " after writing " + hex(cleared_) + " to clear the bits of " + record_name(index));
    close();
  }

  void close() {
    judged_++;
    state_ = kIdle;
  }

  Sim &sim_;
  const CaseSetup &setup_;
  JobMonitor &monitor_;
  State state_ = kIdle;
  uint64_t judged_ = 0;
  uint64_t response_ = 0;
  bool pin_at_response_ = false;
  bool pin_rose_ = false;
  uint64_t pin_rise_ = 0;
  uint32_t cleared_ = 0;
  bool service_due_ = false;
  bool stopped_ = false;
  uint64_t done_ = 0;
  uint64_t error_ = 0;
  uint64_t none_ = 0;
  uint64_t worst_rise_ = 0;
  std::vector<uint64_t> held_cycles_;
  uint64_t held_records_ = 0;
  uint64_t held_total_ = 0;
};

#endif
