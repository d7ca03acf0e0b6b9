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
// A record with an OKAY response also gets one reading of CRING_WR, STATUS or IRQ_STATUS placed next to
// the cycle in which the register takes the record's value. The records take turns between the first
// cycle after the B handshake, which must show the old value, and the second, which must show the new.
class RecordIrq {
 public:
  // A record's registers read new from this cycle after its B handshake, and irq rises in the next
  static const uint64_t kNewCycle = 2;
  static const uint64_t kRiseCycle = 3;

  // An error response to a record is a fatal stop with its own timing. Its IRQ_STATUS is read from
  // this cycle after the handshake, and irq may rise up to this cycle.
  static const uint64_t kErrorCycles = 4;

  RecordIrq(Sim &sim, const CaseSetup &setup, JobMonitor &monitor)
      : sim_(sim), setup_(setup), monitor_(monitor), held_cycles_(setup.jobs.size(), 0) {
    sim_.axi.events().hold_response = [this](const AxiAddress &aw, unsigned resp, bool timed) {
      return hold_response(aw, resp, timed);
    };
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
    if (state_ == kIdle && judged_ < monitor_.records_done()) begin();
    if (state_ == kIdle) return;
    if (now > response_ && sim_.irq() && pin_rise_ == 0) pin_rise_ = now;
    advance();
    if (state_ == kDone && now >= response_ + kRiseCycle) close();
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
    std::string text = "interrupt: " + std::to_string(judged_) + " records judged on their own, " +
                       std::to_string(done_) + " set DONE, " + std::to_string(error_) + " set ERROR, " +
                       std::to_string(none_) + " set neither; irq rose in the third cycle after the handshake for " +
                       std::to_string(exact_rises_) + " records";
    for (int phase = 0; phase < 2; phase++) {
      text += phase == 0 ? "; old values read in the first cycle after the handshake: "
                         : "; new values read in the second: ";
      for (int i = 0; i < 3; i++) {
        text += std::string(i == 0 ? "" : ", ") + register_name(kPlaced[i]) + " " + std::to_string(on_cycle_[phase][i]);
      }
    }
    text += "; " + std::to_string(early_) + " placed readings before the handshake, " + std::to_string(off_cycle_) +
            " after it off their cycle, " + std::to_string(waived_) + " waived after a fatal stop; " +
            std::to_string(held_records_) + " record responses kept back " + std::to_string(held_total_) +
            " cycles in all while the record before was judged, and " + std::to_string(placing_total_) +
            " cycles to place a reading";
    return text;
  }

 private:
  enum State { kIdle, kReading, kClearing, kDone };

  struct Reading {
    uint32_t addr = 0;
    uint64_t cycle = 0;
    uint32_t value = 0;
  };

  struct Plan {
    bool made = false;
    bool old_value = false;
    uint32_t addr = MW_REG_CRING_WR;
    uint64_t release = 0;
  };

  // Registers that take turns for the placed reading
  static constexpr uint32_t kPlaced[3] = {MW_REG_CRING_WR, MW_REG_STATUS, MW_REG_IRQ_STATUS};

  static const char *register_name(uint32_t addr) {
    return addr == MW_REG_CRING_WR ? "CRING_WR" : addr == MW_REG_STATUS ? "STATUS" : "IRQ_STATUS";
  }

  static int placed_slot(uint32_t addr) { return addr == MW_REG_CRING_WR ? 0 : addr == MW_REG_STATUS ? 1 : 2; }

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

  // Field of a placed register that the record changes, before or after its response
  uint32_t field(uint32_t addr, uint32_t value) const {
    if (addr == MW_REG_CRING_WR) return value & MW_RING_INDEX_MASK;
    if (addr == MW_REG_STATUS) return MW_STATUS_LAST(value);
    return value & (MW_IRQ_DONE | MW_IRQ_ERROR);
  }

  uint32_t expected(uint32_t addr, size_t index, bool new_value) const {
    if (addr == MW_REG_CRING_WR) return static_cast<uint32_t>((index + (new_value ? 1 : 0)) % setup_.cring_size);
    if (addr == MW_REG_STATUS) return monitor_.trace(new_value ? index : index - 1).record[MW_REC_STATUS];
    return new_value ? raised_bits(index) : 0;
  }

  // The old and new values differ, so a reading can tell them apart
  // STATUS before the first record of a run holds whatever an earlier run left, so it is not placed there.
  bool shows_change(uint32_t addr, size_t index) const {
    if (addr == MW_REG_STATUS && index == 0) return false;
    return expected(addr, index, false) != expected(addr, index, true);
  }

  // Take turns between the old and the new value, and rotate the register among those the record changes
  void make_plan(size_t index) {
    plan_ = Plan();
    plan_.made = true;
    plan_.old_value = plans_ % 2 == 1;
    for (int i = 0; i < 3; i++) {
      uint32_t addr = kPlaced[(plans_ + i) % 3];
      if (shows_change(addr, index)) {
        plan_.addr = addr;
        break;
      }
    }
    plans_++;
  }

  void place_read() {
    placed_in_flight_ = true;
    placed_number_ = sim_.apb_queue(false, plan_.addr, 0, [this](const ApbTransfer &read) { placed(read); });
  }

  // Keep a record's response back while the record before it is still being judged, or until its reading
  // is placed. For the old value the response goes in the setup phase of the queued read, so the access
  // phase falls in the first cycle after the handshake. For the new value it goes when a read queued at
  // the handshake starts in the next cycle, so the access phase falls in the second.
  bool hold_response(const AxiAddress &aw, unsigned resp, bool timed) {
    uint64_t ring_bytes = static_cast<uint64_t>(setup_.cring_size) * MW_RECORD_BYTES;
    bool record = aw.addr >= setup_.cring_base && aw.addr < setup_.cring_base + ring_bytes;
    if (!record) return false;
    size_t job = static_cast<size_t>(monitor_.records_done());
    if (job >= held_cycles_.size()) return false;
    if (!idle()) {
      if (held_cycles_[job] == 0) held_records_++;
      held_cycles_[job]++;
      held_total_++;
      return true;
    }
    if (resp != kRespOkay || timed) return false;

    if (!plan_.made) make_plan(job);
    bool release = plan_.old_value ? placed_in_flight_ && sim_.apb_in_setup(placed_number_) : sim_.apb_starts_next();
    if (plan_.old_value && !placed_in_flight_) place_read();
    if (release) {
      plan_.release = sim_.cycle();
      return false;
    }
    held_cycles_[job]++;
    placing_total_++;
    return true;
  }

  // Take the handshake of the record next in line
  void begin() {
    const JobTrace &trace = monitor_.trace(judged_);
    response_ = trace.record_done_cycle;
    error_response_ = trace.record_resp != kRespOkay;
    pin_at_response_ = sim_.irq();
    pin_rise_ = 0;
    judge_queued_ = false;
    state_ = kReading;

    // Queue the reading of a new value in the handshake cycle
    if (plan_.made && !plan_.old_value && !error_response_) place_read();
  }

  // Read IRQ_STATUS once the placed reading has completed
  void advance() {
    if (state_ != kReading || judge_queued_ || placed_in_flight_) return;
    if (error_response_ && sim_.cycle() < response_ + kErrorCycles) return;
    judge_queued_ = true;
    sim_.apb_queue(false, MW_REG_IRQ_STATUS, 0, [this](const ApbTransfer &read) { judge(read); });
  }

  // Keep a placed reading for the judgement. One that came before the handshake is placed again.
  void placed(const ApbTransfer &read) {
    placed_in_flight_ = false;
    Reading reading;
    reading.addr = plan_.addr;
    reading.cycle = read.end_cycle;
    reading.value = read.rdata;
    readings_.push_back(reading);
    if (judged_ == monitor_.records_done()) return;

    // A new IRQ_STATUS is also the reading that the bits are judged on
    bool due = state_ == kReading && !judge_queued_ && read.end_cycle >= response_ + kNewCycle;
    if (due && plan_.addr == MW_REG_IRQ_STATUS) {
      judge_queued_ = true;
      judge(read);
      return;
    }
    advance();
  }

  std::string distance(uint64_t cycle) const {
    if (cycle == response_) return "in the cycle of";
    uint64_t apart = cycle < response_ ? response_ - cycle : cycle - response_;
    return std::to_string(apart) + (apart == 1 ? " cycle " : " cycles ") + (cycle < response_ ? "before" : "after");
  }

  // Every placed reading shows the old value up to the first cycle after the handshake and the new one from
  // the second. After a fatal stop a late response changes no register, so the new value is not required.
  // A placed reading must fall on its cycle unless the handshake came later than the response was presented.
  void judge_readings(size_t index) {
    uint64_t target = response_ + (plan_.old_value ? 1 : kNewCycle);
    bool on_target = false;
    for (const auto &reading : readings_) {
      if (reading.addr == MW_REG_STATUS && (reading.value & MW_STATUS_FATAL)) fatal_ = true;
    }
    for (const auto &reading : readings_) {
      bool new_value = reading.cycle >= response_ + kNewCycle;
      if (new_value && fatal_) {
        waived_++;
        continue;
      }
      uint32_t want = expected(reading.addr, index, new_value);
      uint32_t got = field(reading.addr, reading.value);
      if (got != want)
        sim_.fail(std::string(register_name(reading.addr)) + " reads " + hex(reading.value) + " at cycle " +
                  std::to_string(reading.cycle) + ", " + distance(reading.cycle) + " the write response handshake of " +
                  record_name(index) + ", expected the " + (new_value ? "new" : "old") + " value " + hex(want) +
                  (reading.addr == MW_REG_STATUS ? " in [15:8]" : ""));
      if (reading.cycle < response_) {
        early_++;
      } else if (reading.cycle == target) {
        on_target = true;
        on_cycle_[plan_.old_value ? 0 : 1][placed_slot(reading.addr)]++;
      } else {
        off_cycle_++;
      }
    }
    if (plan_.made && plan_.release == response_ && !fatal_ && !on_target)
      sim_.fail("the " + std::string(register_name(plan_.addr)) + " read placed for " + record_name(index) +
                " did not fall in cycle " + std::to_string(target) + ", so the " + (plan_.old_value ? "old" : "new") +
                " value was not checked there");
  }

  // First reading: exactly the bits of this record
  void judge(const ApbTransfer &read) {
    size_t index = static_cast<size_t>(judged_);
    uint32_t value = read.rdata;
    uint32_t found = value & (MW_IRQ_DONE | MW_IRQ_ERROR);
    want_ = raised_bits(index);
    enabled_ = sim_.irq_enable();
    fatal_ = (value & MW_IRQ_FATAL) != 0 || stopped_;
    other_ = (value & enabled_ & ~(MW_IRQ_DONE | MW_IRQ_ERROR)) != 0;
    judge_cycle_ = read.end_cycle;
    judge_readings(index);

    // After a fatal stop a late response changes no register, so its bits may be missing
    bool bits_ok = fatal_ ? (found & ~want_) == 0 : found == want_;
    if (!bits_ok)
      sim_.fail("IRQ_STATUS reads " + hex(value) + " at cycle " + std::to_string(read.end_cycle) + " after " +
                record_name(index) + ", expected DONE and ERROR to read " + hex(want_));
    if (found & MW_IRQ_DONE) done_++;
    if (found & MW_IRQ_ERROR) error_++;
    if (found == 0) none_++;
    if (found != 0) service_due_ = true;

    if (found == 0) {
      state_ = kDone;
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
    state_ = kDone;
  }

  // The pin rises in the third cycle after the handshake for an enabled bit of this record, and stays low
  // otherwise until that cycle or the reading, whichever is later
  void check_pin(size_t index) {
    if (other_ || fatal_) return;
    if (pin_at_response_)
      sim_.fail("irq high at the write response of " + record_name(index) + " with IRQ_STATUS clear before it");
    bool raised = (want_ & enabled_) != 0;
    uint64_t due = response_ + kRiseCycle;
    if (error_response_) {
      if (raised && (pin_rise_ == 0 || pin_rise_ > response_ + kErrorCycles))
        sim_.fail("irq not high within " + std::to_string(kErrorCycles) + " cycles of the write response of " +
                  record_name(index));
    } else if (raised && pin_rise_ != due) {
      sim_.fail((pin_rise_ == 0 ? std::string("irq did not rise") : "irq rose at cycle " + std::to_string(pin_rise_)) +
                " after " + record_name(index) + ", expected cycle " + std::to_string(due) +
                ", the third after the write response handshake");
    }
    if (raised && !error_response_) exact_rises_++;
    if (!raised && pin_rise_ != 0 && pin_rise_ <= std::max(due, judge_cycle_))
      sim_.fail("irq rose at cycle " + std::to_string(pin_rise_) + " after " + record_name(index) +
                ", which sets no enabled bit");
  }

  void close() {
    check_pin(static_cast<size_t>(judged_));
    judged_++;
    state_ = kIdle;
    plan_ = Plan();
    readings_.clear();
  }

  Sim &sim_;
  const CaseSetup &setup_;
  JobMonitor &monitor_;
  State state_ = kIdle;
  uint64_t judged_ = 0;
  uint64_t response_ = 0;
  bool error_response_ = false;
  bool pin_at_response_ = false;
  uint64_t pin_rise_ = 0;
  bool judge_queued_ = false;
  uint64_t judge_cycle_ = 0;
  uint32_t want_ = 0;
  uint32_t enabled_ = 0;
  bool fatal_ = false;
  bool other_ = false;
  uint32_t cleared_ = 0;
  bool service_due_ = false;
  bool stopped_ = false;
  Plan plan_;
  uint64_t plans_ = 0;
  bool placed_in_flight_ = false;
  uint64_t placed_number_ = 0;
  std::vector<Reading> readings_;
  uint64_t done_ = 0;
  uint64_t error_ = 0;
  uint64_t none_ = 0;
  uint64_t exact_rises_ = 0;
  uint64_t on_cycle_[2][3] = {};
  uint64_t early_ = 0;
  uint64_t off_cycle_ = 0;
  uint64_t waived_ = 0;
  std::vector<uint64_t> held_cycles_;
  uint64_t held_records_ = 0;
  uint64_t held_total_ = 0;
  uint64_t placing_total_ = 0;
};

#endif
