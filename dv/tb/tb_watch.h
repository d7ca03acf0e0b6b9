// Held transfers and the fatal stop of the watchdog

#ifndef TB_WATCH_H
#define TB_WATCH_H

#include <algorithm>
#include <cstdint>
#include <string>
#include <vector>

#include "tb_run.h"

// Register values that must hold from the fatal stop until reset
struct StopRegisters {
  std::vector<std::pair<std::string, uint32_t>> values;

  // Fail on every register that reads otherwise than in an earlier reading of the same set
  void expect_same(Sim &sim, const StopRegisters &earlier, const std::string &when) const {
    for (size_t i = 0; i < values.size(); i++) {
      if (values[i].second != earlier.values[i].second)
        sim.fail(values[i].first + " changed from " + hex(earlier.values[i].second) + " to " +
                 hex(values[i].second) + " " + when);
    }
  }

  void read(Sim &sim, bool every = false) {
    static const std::pair<const char *, uint32_t> kHeld[] = {
        {"STATUS", MW_REG_STATUS},
        {"FATAL_TAG", MW_REG_FATAL_TAG},
        {"FATAL_STATUS", MW_REG_FATAL_STATUS},
        {"DRING_CONS", MW_REG_DRING_CONS},
        {"CRING_WR", MW_REG_CRING_WR},
        {"ECC_STATUS", MW_REG_ECC_STATUS},
        {"CNT_JOBS", MW_REG_CNT_JOBS},
        {"CNT_NNZ_LO", MW_REG_CNT_NNZ_LO},
        {"CNT_NNZ_HI", MW_REG_CNT_NNZ_HI},
        {"CNT_BUSY_LO", MW_REG_CNT_BUSY_LO},
        {"CNT_BUSY_HI", MW_REG_CNT_BUSY_HI},
        {"CNT_RD_BYTES_LO", MW_REG_CNT_RD_BYTES_LO},
        {"CNT_RD_BYTES_HI", MW_REG_CNT_RD_BYTES_HI},
        {"CNT_WR_BYTES_LO", MW_REG_CNT_WR_BYTES_LO},
        {"CNT_WR_BYTES_HI", MW_REG_CNT_WR_BYTES_HI},
        {"CNT_ECC_CORR", MW_REG_CNT_ECC_CORR},
        {"CNT_ECC_UNCORR", MW_REG_CNT_ECC_UNCORR},
    };
    static const std::pair<const char *, uint32_t> kLane[] = {
        {"CNT_LANE_BUSY", MW_REG_CNT_LANE_BUSY},
        {"CNT_LANE_NNZ", MW_REG_CNT_LANE_NNZ},
        {"CNT_LANE_STALL_X", MW_REG_CNT_LANE_STALL_X},
        {"CNT_LANE_STALL_STREAM", MW_REG_CNT_LANE_STALL_STREAM},
        {"CNT_LANE_STALL_Y", MW_REG_CNT_LANE_STALL_Y},
    };
    values.clear();
    for (const auto &reg : kHeld) values.emplace_back(reg.first, sim.read(reg.second));
    for (int lane = 0; lane < Sim::kLanes; lane++) {
      sim.write(MW_REG_CNT_LANE_SEL, static_cast<uint32_t>(lane));
      for (const auto &reg : kLane)
        values.emplace_back(std::string(reg.first) + " lane " + std::to_string(lane), sim.read(reg.second));
    }
    if (!every) return;

    // Add the registers that software writes, and the read-only identity
    static const std::pair<const char *, uint32_t> kOthers[] = {
        {"ID", MW_REG_ID},
        {"BUILD", MW_REG_BUILD},
        {"CTRL", MW_REG_CTRL},
        {"IRQ_STATUS", MW_REG_IRQ_STATUS},
        {"IRQ_ENABLE", MW_REG_IRQ_ENABLE},
        {"DRING_BASE_LO", MW_REG_DRING_BASE_LO},
        {"DRING_BASE_HI", MW_REG_DRING_BASE_HI},
        {"DRING_SIZE", MW_REG_DRING_SIZE},
        {"DRING_PROD", MW_REG_DRING_PROD},
        {"CRING_BASE_LO", MW_REG_CRING_BASE_LO},
        {"CRING_BASE_HI", MW_REG_CRING_BASE_HI},
        {"CRING_SIZE", MW_REG_CRING_SIZE},
        {"CRING_RD", MW_REG_CRING_RD},
        {"AXI_ATTR", MW_REG_AXI_ATTR},
        {"TIMEOUT", MW_REG_TIMEOUT},
        {"ECC_INJECT", MW_REG_ECC_INJECT},
        {"ECC_ENTRY", MW_REG_ECC_ENTRY},
        {"CNT_LANE_SEL", MW_REG_CNT_LANE_SEL},
    };
    for (const auto &reg : kOthers) values.emplace_back(reg.first, sim.read(reg.second));
  }

  uint32_t at(const std::string &name) const {
    for (const auto &value : values) {
      if (value.first == name) return value.second;
    }
    return 0;
  }
};

// A transfer held for a watchdog case: released after a set number of cycles, or after the fatal stop
class WatchRun {
 public:
  WatchRun(Sim &sim, const CaseSetup &setup, CaseRun &run)
      : sim_(sim), setup_(setup), watch_(setup.watch), run_(run) {
    if (!watch_.present) return;
    if (watch_.fatal) run.expect_fatal();
    sim.cycle_hooks.push_back([this]() { on_cycle(); });

    // Answer the record write with SLVERR, which stops the engine at once
    if (watch_.error) {
      std::vector<AxiInjection> injections = sim.axi.injections();
      AxiInjection injection;
      injection.write = true;
      injection.addr = watch_.addr;
      injection.job = static_cast<int>(watch_.job);
      injections.push_back(injection);
      sim.axi.set_injections(injections);
      sim.note("answering the record write of job " + std::to_string(watch_.job) + " at " + hex(watch_.addr) +
               " with SLVERR");

      // Keep the response back to a set cycle, so that the cycle of its handshake is known
      if (watch_.release != 0) {
        sim.axi.set_hold(HoldKind::kWriteResponse, watch_.addr, watch_.skip);
        sim.axi.hold_promptly();
        sim.note("keeping that response back for " + std::to_string(watch_.release) + " cycles after its address");
      }
      return;
    }
    sim.axi.set_hold(watch_.kind, watch_.addr, watch_.skip);
    if (watch_.edge || watch_.late_event) sim.axi.hold_promptly();
    std::string until = watch_.late_event ? " until the cycle in which its watch reaches TIMEOUT"
                        : watch_.fatal    ? " until the fatal stop"
                        : watch_.edge     ? " until one cycle before its watch reaches TIMEOUT"
                                          : " for " + std::to_string(watch_.release) + " cycles";
    sim.note("holding the " + watch_.transfer + " transfer at " + hex(watch_.addr) + " of job " +
             std::to_string(watch_.job) + until + ", TIMEOUT " + std::to_string(watch_.timeout));
    sim.write(MW_REG_TIMEOUT, watch_.timeout);
    if (watch_.post_after_y) run.set_post_limit(watch_.job);
    if (watch_.resume_halted) run.set_auto_resume(false);
    if (watch_.race) arm_race();
  }

  // Check the fatal stop, or that a slow transfer under TIMEOUT was held and let go
  void finish() {
    if (!watch_.present) return;
    const TransferHold &hold = sim_.axi.hold();
    if (!hold.taken && (!watch_.error || watch_.release != 0))
      sim_.fail("the " + watch_.transfer + " transfer to hold at " + hex(watch_.addr) + " was never issued");
    if (!watch_.fatal) {
      if (!hold.released || !hold.done)
        sim_.fail("the held " + watch_.transfer + " transfer was not completed after its release");
      if (watch_.edge) check_edge();
      if (watch_.timeout_after >= 0) check_timeout_write();
      sim_.note("the " + watch_.transfer + " transfer was held from cycle " + std::to_string(hold.taken_cycle) +
                " to cycle " + std::to_string(hold.release_cycle) + " and completed at cycle " +
                std::to_string(hold.done_cycle) + " with no fatal stop");
      return;
    }
    if (!run_.fatal_seen()) sim_.fail("no fatal stop with the " + watch_.transfer + " transfer held");
    if (watch_.error) {
      if (run_.irq_rise_cycle() != rise_cycle_ || rise_cycle_ == 0) sim_.fail("no irq rise seen for the fatal stop");
      sim_.note("irq of the fatal stop at cycle " + std::to_string(rise_cycle_));
      if (watch_.release != 0) check_error_cycle();
    } else if (watch_.race) {
      check_race();
    } else if (watch_.meet) {
      check_meet();
    } else if (watch_.late_event) {
      check_late();
    } else if (watch_.timeout_after >= 0) {
      check_lowered();
    } else {
      check_window();
    }
    check_stop();
  }

 private:
  struct Events {
    uint64_t cycle = 0;
    uint64_t read = 0;
    uint64_t write = 0;
  };

  // One register read queued from the cycle hook
  struct Reading {
    bool done = false;
    uint64_t cycle = 0;
    uint32_t value = 0;
  };

  // TIMEOUT written after the stop, short enough to expire again on the held transfer
  static const uint32_t kStopTimeout = 64;

  // Cycles between the STATUS reads that wait for the halt
  static const uint64_t kHaltPoll = 16;

  // Cycles that STATUS is watched after the drain
  static const uint64_t kDrainWatch = 2000;

  void queue_read(uint32_t offset, Reading &reading) {
    sim_.apb_queue(false, offset, 0, [&reading](const ApbTransfer &read) {
      reading.done = true;
      reading.cycle = read.end_cycle;
      reading.value = read.rdata;
    });
  }

  // Cycles from the freeze of a meeting case to its write handshake
  static const uint64_t kMeetDelay = 50;

  // Last event of the watch that covers the held transfer
  uint64_t watch_event(const Events &events) const { return watch_.descriptor() ? events.read : events.write; }

  // Answer the record of the job before the held one with SLVERR and keep that response back until its turn
  void arm_race() {
    size_t job = watch_.job - 1;
    race_addr_ = setup_.cring_base + MW_RECORD_BYTES * (job % setup_.cring_size);
    std::vector<AxiInjection> injections = sim_.axi.injections();
    AxiInjection injection;
    injection.write = true;
    injection.addr = race_addr_;
    injection.job = static_cast<int>(job);
    injections.push_back(injection);
    sim_.axi.set_injections(injections);
    auto previous = sim_.axi.events().hold_response;
    sim_.axi.events().hold_response = [this, previous](const AxiAddress &aw, unsigned resp, bool timed) {
      if (aw.addr == race_addr_ && !race_released_) return true;
      return previous ? previous(aw, resp, timed) : false;
    };
    sim_.note("answering the record of job " + std::to_string(job) + " with SLVERR " +
              std::to_string(watch_.race_offset) + " cycles from TIMEOUT after the last event of read port 0");
  }

  // Cycle of the raced record's error response, or 0 before it
  uint64_t race_response() const {
    for (const auto &injection : sim_.axi.injections()) {
      if (injection.write && injection.addr == race_addr_) return injection.fired_cycle;
    }
    return 0;
  }

  // Follow the port events two cycles back, release the held transfers, and hold bready after the stop
  void on_cycle() {
    const TransferHold &hold = sim_.axi.hold();
    Events now;
    now.cycle = sim_.cycle();
    now.read = sim_.axi.last_read_event(0);
    now.write = sim_.axi.last_write_event();
    history_[now.cycle % 3] = now;
    if (sim_.irq() && !irq_previous_) {
      rise_cycle_ = now.cycle;
      rise_events_ = history_[(now.cycle + 1) % 3];
      rise_events_valid_ = now.cycle >= 2;
    }
    irq_previous_ = sim_.irq();

    if (!watch_.fatal && !watch_.edge && hold.taken && !hold.released &&
        now.cycle >= hold.taken_cycle + watch_.release) {
      sim_.note("releasing the held " + watch_.transfer + " transfer after " + std::to_string(watch_.release) +
                " cycles");
      sim_.axi.release_hold(now.cycle);
    }
    if (run_.fatal_seen() && !sim_.write_out.bready) sim_.fail("bready low after the fatal stop");

    // Post the held job once the job before it writes y, so that its descriptor read overlaps that job's record
    if (watch_.post_after_y && !posted_late_ && run_.monitor().y_bursts() > 0) {
      posted_late_ = true;
      run_.set_post_limit(SIZE_MAX);
      run_.stage();
      sim_.note("posting job " + std::to_string(watch_.job) + " after the first y burst");
      sim_.apb_queue(true, MW_REG_DRING_PROD, run_.producer_index(), [this](const ApbTransfer &) {
        run_.doorbell_written();
      });
    }

    // Let the raced error response go at its distance from the descriptor watch's TIMEOUT
    if (watch_.race && hold.taken && !race_released_ &&
        static_cast<int64_t>(now.cycle) + 1 >= static_cast<int64_t>(now.read + watch_.timeout) + watch_.race_offset) {
      race_released_ = true;
      race_event_ = now.read;
      sim_.note("releasing the SLVERR response of the record for cycle " + std::to_string(now.cycle + 1) +
                ", the last event of read port 0 at cycle " + std::to_string(now.read));
    }

    // Freeze the two ports once port 0 holds nothing but the held descriptor, and set the two last events
    if (watch_.meet && hold.taken && meet_write_ == 0 && sim_.axi.only_hold_left(0, now.cycle)) {
      sim_.axi.set_freeze(true);
      meet_write_ = now.cycle + kMeetDelay;
      meet_read_ = meet_write_ + watch_.meet_offset;
      sim_.note("freezing port 0 and the write port, one write handshake at cycle " + std::to_string(meet_write_) +
                " and one descriptor beat at cycle " + std::to_string(meet_read_));
    }
    if (meet_write_ != 0) {
      if (now.cycle + 1 == meet_write_) sim_.axi.open_write_once();
      if (now.cycle + 1 == meet_read_) sim_.axi.release_held_beat(0);
      if (now.cycle == meet_write_) meet_write_seen_ = now.write == now.cycle;
      if (now.cycle == meet_read_) meet_read_seen_ = now.read == now.cycle;
    }

    // Release so that the transfer completes in the cycle before the count reaches TIMEOUT
    if (watch_.edge && hold.taken && !hold.released && now.cycle + 2 >= watch_event(now) + watch_.timeout) {
      edge_event_ = watch_event(now);
      sim_.note("releasing the held " + watch_.transfer + " transfer to complete at cycle " +
                std::to_string(edge_event_ + watch_.timeout - 1) + ", the watch's last event at cycle " +
                std::to_string(edge_event_));
      sim_.axi.release_hold(now.cycle);
    }

    // Write TIMEOUT while the watch counts
    if (watch_.timeout_after >= 0 && hold.taken && !timeout_queued_ &&
        now.cycle >= hold.taken_cycle + static_cast<uint64_t>(watch_.timeout_after)) {
      timeout_queued_ = true;
      timeout_value_ = watch_.timeout_value;

      // Take the count of the cycle after the write, which completes two cycles on when the bus is free
      if (watch_.below_count >= 0) {
        lower_planned_ = now.cycle + 2;
        lower_event_ = watch_event(now);
        uint64_t count = lower_planned_ - lower_event_;
        if (count <= static_cast<uint64_t>(watch_.below_count))
          sim_.fail("the watch counts " + std::to_string(count) + " at the TIMEOUT write, not more than " +
                    std::to_string(watch_.below_count));
        timeout_value_ = static_cast<uint32_t>(count - static_cast<uint64_t>(watch_.below_count));
        sim_.note("the watch's last event at cycle " + std::to_string(lower_event_) + ", so it counts " +
                  std::to_string(count) + " in cycle " + std::to_string(lower_planned_ + 1));
      }
      sim_.note("writing TIMEOUT " + std::to_string(timeout_value_) + " with the " + watch_.transfer +
                " transfer held since cycle " + std::to_string(hold.taken_cycle));
      sim_.apb_queue(true, MW_REG_TIMEOUT, timeout_value_, [this](const ApbTransfer &write) {
        timeout_written_ = write.end_cycle;
        if (watch_.fatal) queue_read(MW_REG_STATUS, lowered_status_);
      });
    }

    // Let the record's error response go at its set cycle, with STATUS read just before and after its handshake
    if (watch_.error && watch_.release != 0 && hold.taken && !hold.released) {
      uint64_t due = hold.taken_cycle + watch_.release;
      if (now.cycle + 2 == due) queue_read(MW_REG_STATUS, before_error_);
      if (now.cycle >= due) {
        sim_.note("releasing the SLVERR response of job " + std::to_string(watch_.job) + "'s record");
        sim_.axi.release_hold(now.cycle);
        queue_read(MW_REG_STATUS, after_error_);
        queue_read(MW_REG_IRQ_STATUS, irq_after_error_);
        queue_read(MW_REG_IRQ_STATUS, irq_later_);
      }
    }

    // Release so that the transfer completes in the cycle in which its watch reaches TIMEOUT
    if (watch_.late_event && hold.taken && !hold.released && now.cycle >= watch_event(now) + watch_.timeout) {
      late_event_ = watch_event(now);
      sim_.note("releasing the held " + watch_.transfer + " transfer to complete at cycle " +
                std::to_string(late_event_ + watch_.timeout + 1) + ", the cycle in which its watch reaches TIMEOUT, "
                "the watch's last event at cycle " + std::to_string(late_event_));
      sim_.axi.release_hold(now.cycle);
    }

    // Wait for the halt with the held job running, then write RESUME once
    if (watch_.resume_halted && hold.taken && !resume_queued_ && !halt_missed_ && !halt_poll_pending_ &&
        now.cycle >= next_halt_poll_) {
      halt_poll_pending_ = true;
      next_halt_poll_ = now.cycle + kHaltPoll;
      sim_.apb_queue(false, MW_REG_STATUS, 0, [this](const ApbTransfer &read) {
        halt_poll_pending_ = false;
        poll_halt(read);
      });
    }

    // Write RESUME once the quiescence request is denied, and keep the request up through the stop
    if (resume_request_ && !resume_queued_) {
      if (!sim_.qaccept_n()) sim_.fail("quiescence request accepted at cycle " + std::to_string(now.cycle) +
                                       " with the " + watch_.transfer + " transfer held");
      if (sim_.qdeny()) {
        sim_.note("quiescence request denied at cycle " + std::to_string(now.cycle) + ", writing RESUME");
        write_resume();
      }
    }

    // Request quiescence at a set distance from the expected stop and watch the answer
    int64_t request_cycle = static_cast<int64_t>(watch_event(now) + watch_.timeout) + watch_.qreq_offset;
    if (watch_.qreq && hold.taken && !qreq_sent_ && static_cast<int64_t>(now.cycle) >= request_cycle) {
      qreq_sent_ = true;
      qreq_cycle_ = now.cycle;
      sim_.note("requesting quiescence at cycle " + std::to_string(now.cycle) + ", " +
                std::to_string(watch_.qreq_offset) + " cycles from TIMEOUT after the watch's last event");
      sim_.set_qreq_n(false);
    }
    if (qreq_sent_ && !qreq_done_) {
      if (!sim_.qaccept_n())
        sim_.fail("quiescence request accepted at cycle " + std::to_string(now.cycle) + " with the " +
                  watch_.transfer + " transfer held");
      if (sim_.qdeny() && deny_cycle_ == 0) deny_cycle_ = now.cycle;
    }
  }

  // Write RESUME once STATUS shows the ring halted with a job still busy, or halted and idle under a request
  void poll_halt(const ApbTransfer &read) {
    uint32_t status = read.rdata;
    if (status & MW_STATUS_FATAL) {
      halt_missed_ = true;
      return;
    }
    bool busy = (status & MW_STATUS_BUSY) != 0;
    if (!(status & MW_STATUS_HALTED) || busy == watch_.resume_qreq || resume_request_) return;
    if (watch_.resume_qreq) {
      sim_.note("STATUS reads " + hex(status) + " at cycle " + std::to_string(read.end_cycle) +
                ", requesting quiescence");
      resume_request_ = true;
      sim_.set_qreq_n(false);
      return;
    }
    sim_.note("STATUS reads " + hex(status) + " at cycle " + std::to_string(read.end_cycle) + ", writing RESUME");
    write_resume();
  }

  // Write RESUME and read STATUS right after it
  void write_resume() {
    resume_queued_ = true;
    sim_.apb_queue(true, MW_REG_CTRL, MW_CTRL_ENABLE | MW_CTRL_RESUME | run_.ctrl_bits(),
                   [this](const ApbTransfer &write) {
                     resume_written_ = write.end_cycle;
                     queue_read(MW_REG_STATUS, after_resume_);
                   });
  }

  // The record's error response sets neither DONE nor ERROR. It is a cause in the cycle after its B handshake,
  // so STATUS.FATAL reads 1 from the second cycle after it and irq rises one cycle after IRQ_STATUS.FATAL.
  void check_error_cycle() {
    const TransferHold &hold = sim_.axi.hold();
    uint64_t response = hold.done_cycle;
    uint64_t rise = run_.irq_rise_cycle();
    const JobInfo &job = setup_.jobs[watch_.job];
    if (!hold.done || response != hold.release_cycle + 1)
      sim_.fail("the record's error response was taken at cycle " + std::to_string(response) +
                ", not in the cycle after its release at cycle " + std::to_string(hold.release_cycle) +
                ", so the case did not set its cycle");
    if (!job.irq) sim_.fail("job " + std::to_string(watch_.job) + " has no IRQ flag, so DONE is not tested");
    if (before_error_.cycle + 1 != response || after_error_.cycle != response + 1 ||
        irq_after_error_.cycle != response + 3 || irq_later_.cycle != response + 5)
      sim_.fail("STATUS was read at cycles " + std::to_string(before_error_.cycle) + " and " +
                std::to_string(after_error_.cycle) + " and IRQ_STATUS at cycles " +
                std::to_string(irq_after_error_.cycle) + " and " + std::to_string(irq_later_.cycle) +
                ", not two, four and six cycles after cycle " + std::to_string(response - 3) +
                " around the error response at cycle " + std::to_string(response));
    sim_.note("error response to the record at cycle " + std::to_string(response) + ", STATUS " +
              hex(before_error_.value) + " at cycle " + std::to_string(before_error_.cycle) + " and " +
              hex(after_error_.value) + " at cycle " + std::to_string(after_error_.cycle) + ", IRQ_STATUS " +
              hex(irq_after_error_.value) + " and " + hex(irq_later_.value) + ", irq at cycle " +
              std::to_string(rise));
    for (const Reading *reading : {&irq_after_error_, &irq_later_}) {
      if (reading->value != MW_IRQ_FATAL)
        sim_.fail("IRQ_STATUS reads " + hex(reading->value) + " at cycle " + std::to_string(reading->cycle) +
                  " after the error response to job " + std::to_string(watch_.job) + "'s record, expected FATAL "
                  "alone, because that response sets neither DONE nor ERROR");
    }
    if (!watch_.error_cycle) return;

    // Check the cycles
    if (before_error_.value & MW_STATUS_FATAL)
      sim_.fail("STATUS reads " + hex(before_error_.value) + " at cycle " + std::to_string(before_error_.cycle) +
                ", before the record's error response, expected FATAL clear");
    if (after_error_.value & MW_STATUS_FATAL)
      sim_.fail("STATUS reads " + hex(after_error_.value) + " at cycle " + std::to_string(after_error_.cycle) +
                ", expected FATAL clear until the second cycle after the record's error response at cycle " +
                std::to_string(response));
    if (rise != rise_cycle_ || rise != response + 3)
      sim_.fail("irq of the fatal stop rose at cycle " + std::to_string(rise) + ", expected cycle " +
                std::to_string(response + 3) + ", one cycle after IRQ_STATUS.FATAL");
  }

  // An event in the cycle in which the count reaches TIMEOUT does not restart it. The watch reaches TIMEOUT
  // in the cycle before STATUS.FATAL reads 1, TIMEOUT + 1 cycles after its last event.
  void check_late() {
    const TransferHold &hold = sim_.axi.hold();
    uint64_t reach = late_event_ + watch_.timeout + 1;
    uint64_t rise = run_.irq_rise_cycle();
    if (late_event_ == 0 || !hold.done || hold.done_cycle != reach)
      sim_.fail("the held " + watch_.transfer + " transfer completed at cycle " + std::to_string(hold.done_cycle) +
                ", not at cycle " + std::to_string(reach) + " in which its watch reached TIMEOUT, so the case did "
                "not test a late event");
    sim_.note("the " + watch_.transfer + " transfer completed at cycle " + std::to_string(hold.done_cycle) +
              ", irq of the fatal stop at cycle " + std::to_string(rise) + ", expected " + std::to_string(reach + 2));
    if (rise != rise_cycle_ || rise != reach + 2)
      sim_.fail("irq of the fatal stop rose at cycle " + std::to_string(rise) + ", expected cycle " +
                std::to_string(reach + 2) + " (TIMEOUT + 3 after the watch's last event at cycle " +
                std::to_string(late_event_) + "), because the event in cycle " + std::to_string(reach) +
                " came as the count reached TIMEOUT");
  }

  // A lowered TIMEOUT takes effect in the cycle after its write, STATUS.FATAL reads 1 one cycle later and
  // irq follows one cycle after that
  void check_lowered() {
    uint64_t written = timeout_written_;
    uint64_t rise = run_.irq_rise_cycle();
    if (written == 0) sim_.fail("TIMEOUT was never written with the " + watch_.transfer + " transfer held");
    if (watch_.below_count >= 0 && written != lower_planned_)
      sim_.fail("the TIMEOUT write completed at cycle " + std::to_string(written) + ", not at cycle " +
                std::to_string(lower_planned_) + " for which its value was taken, so the case did not test the "
                "count it names");
    uint64_t last = watch_.descriptor() ? rise_events_.read : rise_events_.write;
    if (watch_.below_count >= 0 && (!rise_events_valid_ || last != lower_event_))
      sim_.fail("the watch's last event moved from cycle " + std::to_string(lower_event_) + " to cycle " +
                std::to_string(last) + " after the TIMEOUT write was planned");
    sim_.note("TIMEOUT " + std::to_string(timeout_value_) + " written at cycle " + std::to_string(written) +
              ", STATUS " + hex(lowered_status_.value) + " at cycle " + std::to_string(lowered_status_.cycle) +
              ", irq of the fatal stop at cycle " + std::to_string(rise));
    if (!lowered_status_.done || lowered_status_.cycle != written + 2)
      sim_.fail("STATUS was read at cycle " + std::to_string(lowered_status_.cycle) + ", not at cycle " +
                std::to_string(written + 2) + " two cycles after the TIMEOUT write");
    if (!(lowered_status_.value & MW_STATUS_FATAL))
      sim_.fail("STATUS reads " + hex(lowered_status_.value) + " at cycle " + std::to_string(lowered_status_.cycle) +
                ", expected FATAL set, because TIMEOUT written at cycle " + std::to_string(written) +
                " takes effect in the cycle after the write");
    if (rise != rise_cycle_ || rise != written + 3)
      sim_.fail("irq of the fatal stop rose at cycle " + std::to_string(rise) + ", expected cycle " +
                std::to_string(written + 3) + " after TIMEOUT " + std::to_string(timeout_value_) +
                " was written at cycle " + std::to_string(written));
  }

  // Rewrite both ring sizes with ENABLE clear, which restarts the indices and fetches nothing
  void rewrite_ring_sizes(StopRegisters &first) {
    uint32_t consumer = first.at("DRING_CONS");
    uint32_t write_index = first.at("CRING_WR");
    if (consumer == 0 || write_index == 0)
      sim_.fail("DRING_CONS " + std::to_string(consumer) + " and CRING_WR " + std::to_string(write_index) +
                " at the fatal stop, so the case does not show their restart");
    sim_.note("clearing ENABLE and writing both ring sizes after the fatal stop, DRING_CONS " +
              std::to_string(consumer) + ", CRING_WR " + std::to_string(write_index));
    sim_.write(MW_REG_CTRL, run_.ctrl_bits());
    sim_.write(MW_REG_DRING_SIZE, setup_.dring_size);
    sim_.write(MW_REG_CRING_SIZE, setup_.cring_size);
    expect_read(MW_REG_DRING_CONS, "DRING_CONS", 0, "after DRING_SIZE was written at the fatal stop");
    expect_read(MW_REG_DRING_PROD, "DRING_PROD", 0, "after DRING_SIZE was written at the fatal stop");
    expect_read(MW_REG_CRING_WR, "CRING_WR", 0, "after CRING_SIZE was written at the fatal stop");
    expect_read(MW_REG_CRING_RD, "CRING_RD", 0, "after CRING_SIZE was written at the fatal stop");

    // Enable again and ring a doorbell, which must start no fetch
    sim_.write(MW_REG_CTRL, MW_CTRL_ENABLE | run_.ctrl_bits());
    sim_.write(MW_REG_DRING_PROD, 2);
    expect_read(MW_REG_DRING_PROD, "DRING_PROD", 2, "after a doorbell at the fatal stop");
    sim_.steps(std::max<uint64_t>(1000, watch_.timeout));
    first.read(sim_);
    sim_.note("ring indices restarted by the size writes, and no fetch followed the doorbell");
  }

  // Decide which cause the stop took. A record error answered three cycles or more before the watch reaches
  // TIMEOUT raises irq by the testbench's allowance, ahead of the watch's own irq, so it must be taken. One
  // answered three cycles or more after that point comes after the stop and must change nothing.
  void check_race() {
    uint64_t response = race_response();
    uint64_t expiry = race_event_ + watch_.timeout;
    uint32_t fatal_status = sim_.read(MW_REG_FATAL_STATUS);
    uint32_t source = MW_FATAL_SOURCE(fatal_status);
    std::string offset = response == 0 ? "none"
                                       : std::to_string(static_cast<int64_t>(response) - static_cast<int64_t>(expiry));
    sim_.note("record error response at cycle " + std::to_string(response) + ", offset " + offset +
              " from TIMEOUT after the last event of read port 0 at cycle " + std::to_string(race_event_) +
              "; FATAL_STATUS " + hex(fatal_status) + ", irq at cycle " + std::to_string(run_.irq_rise_cycle()));

    // Check that the response came where the case put it, then judge the cause by its distance
    if (race_event_ == 0 || response != expiry + watch_.race_offset)
      sim_.fail("the record error response came at offset " + offset + ", not " +
                std::to_string(watch_.race_offset) + ", so the case did not test its distance");
    bool write_first = response + 3 <= expiry;
    bool watch_first = response >= expiry + 3;

    // The watch reaches TIMEOUT in cycle expiry + 1, and the record error is a cause in the cycle after its B
    // handshake, so in a meeting the table order names the record error
    if (watch_.race_exact) {
      write_first = response <= expiry;
      watch_first = !write_first;
    }
    if (watch_.race_exact && write_first && source != MW_FATAL_SOURCE_WRITE)
      sim_.fail("FATAL_STATUS reads " + hex(fatal_status) + " with the record error response at cycle " +
                std::to_string(response) + " and the descriptor watch reaching TIMEOUT at cycle " +
                std::to_string(expiry + 1) + ", expected the record error (SOURCE 2), which is a cause in the "
                "cycle after its B handshake and comes first in the table order");
    if (write_first && source != MW_FATAL_SOURCE_WRITE)
      sim_.fail("FATAL_STATUS reads " + hex(fatal_status) + " with the record error response " + offset +
                " cycles from the descriptor watch's TIMEOUT, expected the record error (SOURCE 2)");
    if (watch_first && source != MW_FATAL_SOURCE_DESC)
      sim_.fail("FATAL_STATUS reads " + hex(fatal_status) + " with the record error response " + offset +
                " cycles from the descriptor watch's TIMEOUT, expected the descriptor watch (SOURCE 1)");

    // Take the window of the cause that was named
    race_write_ = source == MW_FATAL_SOURCE_WRITE;
    if (!race_write_) {
      check_window();
      return;
    }
    uint64_t rise = run_.irq_rise_cycle();
    if (watch_.race_exact && (rise != rise_cycle_ || rise != response + 3))
      sim_.fail("irq of the record error's fatal stop rose at cycle " + std::to_string(rise) + ", expected cycle " +
                std::to_string(response + 3) + ", three cycles after its B handshake");
    if (rise != rise_cycle_ || rise < response || rise > response + kIrqCycles)
      sim_.fail("irq of the record error's fatal stop rose at cycle " + std::to_string(rise) + ", outside cycles " +
                std::to_string(response) + " to " + std::to_string(response + kIrqCycles));
  }

  // Both watches end on the events the case set, so the earlier TIMEOUT wins and the write port watch wins a tie
  void check_meet() {
    uint64_t rise = run_.irq_rise_cycle();
    if (!meet_write_seen_)
      sim_.fail("no write handshake in cycle " + std::to_string(meet_write_) +
                ", so the case did not set the write port watch's last event");
    if (!meet_read_seen_)
      sim_.fail("no descriptor beat in cycle " + std::to_string(meet_read_) +
                ", so the case did not set the descriptor watch's last event");
    if (rise != rise_cycle_ || !rise_events_valid_ || rise_events_.write != meet_write_ ||
        rise_events_.read != meet_read_)
      sim_.fail("the watches' last events before the irq rise at cycle " + std::to_string(rise) + " are cycles " +
                std::to_string(rise_events_.write) + " (write port) and " + std::to_string(rise_events_.read) +
                " (read port 0), not the cycles " + std::to_string(meet_write_) + " and " +
                std::to_string(meet_read_) + " that the case set");
    meet_source_ = meet_write_ <= meet_read_ ? MW_FATAL_SOURCE_WRITE : MW_FATAL_SOURCE_DESC;
    uint64_t expected = std::min(meet_write_, meet_read_) + watch_.timeout + 3;
    sim_.note("write port watch's last event at cycle " + std::to_string(meet_write_) + ", descriptor watch's at cycle " +
              std::to_string(meet_read_) + ", irq at cycle " + std::to_string(rise) + ", expected " +
              std::to_string(expected) + " for SOURCE " + std::to_string(meet_source_));
    if (rise != expected)
      sim_.fail("irq of the fatal stop rose at cycle " + std::to_string(rise) + ", expected " + std::to_string(expected) +
                " (TIMEOUT " + std::to_string(watch_.timeout) + " + 3 after the earlier last event)");
  }

  // The held transfer completed exactly one cycle before its watch reached TIMEOUT, with no stop
  void check_edge() {
    const TransferHold &hold = sim_.axi.hold();
    uint64_t target = edge_event_ + watch_.timeout - 1;
    if (edge_event_ == 0 || hold.done_cycle != target)
      sim_.fail("the held " + watch_.transfer + " transfer completed at cycle " + std::to_string(hold.done_cycle) +
                ", not at cycle " + std::to_string(target) + " one cycle before its watch reached TIMEOUT, so the "
                "case did not test the edge");
    sim_.note("the " + watch_.transfer + " transfer completed at cycle " + std::to_string(hold.done_cycle) + ", " +
              std::to_string(hold.done_cycle - edge_event_) + " cycles after the watch's last event, with no stop");
  }

  // TIMEOUT was written while the transfer was held
  void check_timeout_write() {
    const TransferHold &hold = sim_.axi.hold();
    if (timeout_written_ == 0 || timeout_written_ >= hold.release_cycle)
      sim_.fail("TIMEOUT was not written while the " + watch_.transfer + " transfer was held (written at cycle " +
                std::to_string(timeout_written_) + ", released at cycle " + std::to_string(hold.release_cycle) + ")");
    sim_.note("TIMEOUT " + std::to_string(watch_.timeout_value) + " written at cycle " +
              std::to_string(timeout_written_) + ", " + std::to_string(timeout_written_ - hold.taken_cycle) +
              " cycles into the hold, and the transfer was let go at cycle " + std::to_string(hold.release_cycle) +
              " with no stop");
  }

  void expect_read(uint32_t offset, const std::string &name, uint32_t value, const std::string &when) {
    uint32_t seen = sim_.read(offset);
    if (seen != value) sim_.fail(name + " reads " + hex(seen) + " " + when + ", expected " + hex(value));
  }

  // Writes after the stop that must neither start work nor move a held register
  void write_after_stop() {
    sim_.note("clearing and setting ENABLE with RESUME, then writing a doorbell, ECC_INJECT, TIMEOUT " +
              std::to_string(kStopTimeout) +
              " and IRQ_STATUS after the fatal stop");
    // Toggle ENABLE and ask for a resume
    sim_.write(MW_REG_CTRL, 0);
    sim_.write(MW_REG_CTRL, MW_CTRL_ENABLE | MW_CTRL_RESUME);
    expect_read(MW_REG_CTRL, "CTRL", MW_CTRL_ENABLE, "after RESUME was written at the fatal stop");

    // Ring a doorbell past the last posted entry
    stop_producer_ = ((sim_.read(MW_REG_DRING_PROD) & MW_RING_INDEX_MASK) + 1) % setup_.dring_size;
    sim_.write(MW_REG_DRING_PROD, stop_producer_);
    expect_read(MW_REG_DRING_PROD, "DRING_PROD", stop_producer_, "after a doorbell at the fatal stop");

    // Arm an x injection, shorten TIMEOUT and clear every interrupt bit
    stop_inject_ = MW_INJ_X_SINGLE | MW_INJ_BIT0(3);
    sim_.write(MW_REG_ECC_ENTRY, 0);
    sim_.write(MW_REG_ECC_INJECT, stop_inject_);
    expect_read(MW_REG_ECC_INJECT, "ECC_INJECT", stop_inject_, "after a write at the fatal stop");
    sim_.write(MW_REG_TIMEOUT, kStopTimeout);
    expect_read(MW_REG_TIMEOUT, "TIMEOUT", kStopTimeout, "after a write at the fatal stop");
    sim_.write(MW_REG_IRQ_STATUS, kIrqBits);

    // Keep the transfer held past the new TIMEOUT, so that a watch still counting would expire again
    sim_.steps(4 * kStopTimeout);
  }

  // The writes took no effect on the engine, and CNT_CLEAR still clears the counters, which then hold
  void clear_after_stop(const StopRegisters &held) {
    expect_read(MW_REG_CTRL, "CTRL", MW_CTRL_ENABLE, "after the writes at the fatal stop");
    expect_read(MW_REG_DRING_PROD, "DRING_PROD", stop_producer_, "after the writes at the fatal stop");
    expect_read(MW_REG_ECC_INJECT, "ECC_INJECT", stop_inject_, "after the writes at the fatal stop");

    // Clear the counters and check them at once and 500 cycles later
    sim_.note("writing CTRL.CNT_CLEAR after the fatal stop");
    sim_.write(MW_REG_CTRL, MW_CTRL_ENABLE | MW_CTRL_CNT_CLEAR);
    StopRegisters cleared;
    cleared.read(sim_);
    for (size_t i = 0; i < cleared.values.size(); i++) {
      const std::string &name = cleared.values[i].first;
      uint32_t value = cleared.values[i].second;
      if (name.rfind("CNT_", 0) == 0 && value != 0)
        sim_.fail(name + " reads " + hex(value) + " after CTRL.CNT_CLEAR at the fatal stop, expected 0");
      if (name.rfind("CNT_", 0) != 0 && value != held.values[i].second)
        sim_.fail(name + " changed from " + hex(held.values[i].second) + " to " + hex(value) +
                  " with CTRL.CNT_CLEAR at the fatal stop");
    }
    sim_.steps(500);
    StopRegisters later;
    later.read(sim_);
    later.expect_same(sim_, cleared, "in the 500 cycles after CTRL.CNT_CLEAR at the fatal stop");
    sim_.note("counters cleared by CTRL.CNT_CLEAR after the fatal stop and held at zero");
  }

  // The irq rise lies TIMEOUT + 3 cycles after the watch's last restart, which is no earlier than the
  // port's last event and no later than that event or the held transfer's valid, whichever is later
  void check_window() {
    const TransferHold &hold = sim_.axi.hold();
    uint64_t rise = run_.irq_rise_cycle();
    if (rise != rise_cycle_ || !rise_events_valid_)
      sim_.fail("no irq rise seen for the fatal stop (last rise at cycle " + std::to_string(rise) + ")");
    if (watch_.descriptor() && hold.port != 0)
      sim_.fail("the descriptor read was issued on port " + std::to_string(hold.port) + ", not port 0");
    uint64_t last = watch_.descriptor() ? rise_events_.read : rise_events_.write;
    uint64_t latest = std::max(last, hold.valid_cycle);
    uint64_t low = last + watch_.timeout + 3;
    uint64_t high = latest + watch_.timeout + 3;
    std::string port = watch_.descriptor() ? "read port 0" : "the write port";
    sim_.note("irq of the fatal stop at cycle " + std::to_string(rise) + ", last event of " + port + " at cycle " +
              std::to_string(last) + ", held transfer's valid at cycle " + std::to_string(hold.valid_cycle) +
              ", window " + std::to_string(low) + " to " + std::to_string(high));
    if (rise < low || rise > high)
      sim_.fail("irq of the fatal stop rose at cycle " + std::to_string(rise) + ", outside cycles " +
                std::to_string(low) + " to " + std::to_string(high) + " (TIMEOUT " + std::to_string(watch_.timeout) +
                " + 3 after the last event of " + port + " at cycle " + std::to_string(last) +
                " or the held transfer's valid at cycle " + std::to_string(hold.valid_cycle) + ")");
  }

  void expect(const StopRegisters &registers, const std::string &name, uint32_t value) {
    uint32_t seen = registers.at(name);
    if (seen != value) sim_.fail(name + " reads " + hex(seen) + " after the fatal stop, expected " + hex(value));
  }

  // Step, or with a pending resume read STATUS and fail on the first reading that differs from the stop's
  void settle(uint32_t status, const std::string &when) {
    if (!watch_.resume_halted) {
      sim_.step();
      return;
    }
    uint32_t seen = sim_.read(MW_REG_STATUS);
    if (seen != status)
      sim_.fail("STATUS changed from " + hex(status) + " to " + hex(seen) + " at cycle " +
                std::to_string(sim_.apb_last().end_cycle) + " " + when + " after the fatal stop, with RESUME written "
                "at cycle " + std::to_string(resume_written_) + " while the ring was halted");
  }

  // RESUME was written while halted with records pending or a request up, so it waited, and HALTED holds from
  // before the stop
  void check_resume(uint32_t status) {
    std::string wait = watch_.resume_qreq ? "a denied quiescence request" : "records pending";
    if (halt_missed_ || resume_written_ == 0 || !after_resume_.done)
      sim_.fail("the ring did not read halted " + std::string(watch_.resume_qreq ? "and idle" : "and busy") +
                " before the fatal stop, so no RESUME was written with " + wait);
    uint32_t pending = after_resume_.value;
    uint32_t expected = MW_STATUS_HALTED | (watch_.resume_qreq ? 0 : MW_STATUS_BUSY);
    sim_.note("RESUME written at cycle " + std::to_string(resume_written_) + ", STATUS " + hex(pending) +
              " at cycle " + std::to_string(after_resume_.cycle) + " and " + hex(status) + " after the fatal stop");
    if ((pending & (MW_STATUS_HALTED | MW_STATUS_BUSY | MW_STATUS_FATAL)) != expected)
      sim_.fail("STATUS reads " + hex(pending) + " at cycle " + std::to_string(after_resume_.cycle) +
                " after RESUME was written with " + wait + ", expected " + hex(expected) +
                " in its BUSY, HALTED and FATAL bits");
    if (!(status & MW_STATUS_HALTED))
      sim_.fail("STATUS reads " + hex(status) + " after the fatal stop, expected HALTED kept from before the stop");
  }

  // Registers at the stop, a refused quiescence request, and nothing changed by the held transfer's release
  void check_stop() {
    const JobInfo &job = setup_.jobs[watch_.job];
    uint64_t rise = run_.irq_rise_cycle();

    // Drop the record interrupt check of the run, because a late record response sets no interrupt
    sim_.cycle_hooks.clear();
    sim_.cycle_hooks.push_back([this]() { on_cycle(); });
    StopRegisters first;
    first.read(sim_);
    uint32_t status = first.at("STATUS");
    if (!(status & MW_STATUS_BUSY) || !(status & MW_STATUS_FATAL))
      sim_.fail("STATUS reads " + hex(status) + " after the fatal stop, expected BUSY and FATAL set");
    if (watch_.resume_halted) check_resume(status);
    uint32_t index = static_cast<uint32_t>(watch_.job % setup_.dring_size);
    if (race_write_) {
      expect(first, "FATAL_STATUS", (MW_FATAL_SOURCE_WRITE << 8) | MW_ST_WRITE_ERROR);
      expect(first, "FATAL_TAG", setup_.jobs[watch_.job - 1].tag);
    } else if (meet_source_ == MW_FATAL_SOURCE_WRITE) {
      expect(first, "FATAL_STATUS", (MW_FATAL_SOURCE_WRITE << 8) | MW_ST_TIMEOUT);
      expect(first, "FATAL_TAG", setup_.jobs[watch_.job - 1].tag);
    } else {
      uint32_t source = watch_.descriptor() ? MW_FATAL_SOURCE_DESC : MW_FATAL_SOURCE_WRITE;
      expect(first, "FATAL_STATUS", (source << 8) | (watch_.error ? MW_ST_WRITE_ERROR : MW_ST_TIMEOUT));
      expect(first, "FATAL_TAG", watch_.descriptor() ? index : job.tag);
    }

    // Ring indices: the held descriptor never starts, and CRING_WR counts the records answered
    // The failed record of an error stop is answered on the bus but never counted, nor is a raced one.
    bool failed_record = watch_.error || (watch_.race && race_response() != 0);
    uint64_t records = run_.monitor().records_done() - (failed_record ? 1 : 0);
    expect(first, "CRING_WR", static_cast<uint32_t>(records % setup_.cring_size));
    if (run_.records_read() != records)
      sim_.fail(std::to_string(run_.records_read()) + " records read before the fatal stop, " +
                std::to_string(records) + " answered on the bus");
    if (watch_.records >= 0 && records != static_cast<uint64_t>(watch_.records))
      sim_.fail(std::to_string(records) + " records before the fatal stop, expected " + std::to_string(watch_.records));
    uint32_t consumer = first.at("DRING_CONS") & MW_RING_INDEX_MASK;
    if (watch_.consumed >= 0) {
      expect(first, "DRING_CONS", static_cast<uint32_t>(watch_.consumed % setup_.dring_size));
    } else if (watch_.descriptor()) {
      expect(first, "DRING_CONS", index);
    } else {
      uint64_t started = (consumer + setup_.dring_size - (watch_.job + 1) % setup_.dring_size) % setup_.dring_size;
      if (started > setup_.jobs.size() - watch_.job - 1)
        sim_.fail("DRING_CONS reads " + std::to_string(consumer) + " after the fatal stop, before job " +
                  std::to_string(watch_.job) + "'s successor or past the last posted descriptor");
    }
    for (size_t j = records; j < setup_.jobs.size(); j++) {
      const JobInfo &other = setup_.jobs[j];
      if (other.expect_status != kNoRecord && !other.or_no_record)
        sim_.fail("job " + std::to_string(j) + " expects a record but the fatal stop came first");
    }
    uint32_t irq_status = sim_.read(MW_REG_IRQ_STATUS);
    if (irq_status != 0) sim_.fail("IRQ_STATUS reads " + hex(irq_status) + " after its clear at the fatal stop");
    sim_.note("fatal stop: STATUS " + hex(status) + ", FATAL_TAG " + hex(first.at("FATAL_TAG")) + ", FATAL_STATUS " +
              hex(first.at("FATAL_STATUS")) + ", DRING_CONS " + std::to_string(consumer) + ", CRING_WR " +
              std::to_string(first.at("CRING_WR")));

    // A request made around the stop was denied and never accepted
    if (watch_.qreq) {
      if (!qreq_sent_) sim_.fail("no quiescence request was made around the fatal stop");
      if (deny_cycle_ == 0) sim_.fail("no deny for the quiescence request made at cycle " + std::to_string(qreq_cycle_));
      qreq_done_ = true;
      sim_.note("quiescence request of cycle " + std::to_string(qreq_cycle_) + " denied at cycle " +
                std::to_string(deny_cycle_) + ", irq of the fatal stop at cycle " + std::to_string(rise) +
                ", never accepted");
    }

    // A quiescence request is denied
    sim_.set_qreq_n(false);
    bool denied = false;
    for (int i = 0; i < 64 && !denied; i++) {
      sim_.step();
      if (!sim_.qaccept_n()) sim_.fail("quiescence request accepted after the fatal stop");
      denied = sim_.qdeny();
    }
    if (!denied) sim_.fail("no answer to a quiescence request after the fatal stop");
    if (!sim_.qactive()) sim_.fail("qactive low after the fatal stop");
    sim_.set_qreq_n(true);
    for (int i = 0; i < 64 && sim_.qdeny(); i++) sim_.step();
    if (sim_.qdeny()) sim_.fail("qdeny still high after the request was withdrawn");
    if (watch_.resume_halted) {
      sim_.steps(16);
      settle(status, "after the quiescence request was withdrawn");
    }
    if (watch_.after_stop) write_after_stop();
    if (watch_.ring_sizes) rewrite_ring_sizes(first);
    StopRegisters every;
    if (watch_.resume_halted) every.read(sim_, true);

    // Let the held transfer go and wait for it and everything outstanding
    sim_.axi.set_freeze(false);
    if (!watch_.error) sim_.note("releasing the held " + watch_.transfer + " transfer");
    uint64_t issued = run_.monitor().records_issued();
    uint64_t y_bursts = run_.monitor().y_bursts();
    sim_.axi.release_hold(sim_.cycle());
    uint64_t limit = sim_.cycle() + 20000;
    while ((!sim_.axi.hold().done && !watch_.error) || sim_.axi.outstanding() != 0) {
      if (sim_.cycle() > limit)
        sim_.fail("the held " + watch_.transfer + " transfer " + (sim_.axi.hold().done ? "completed" : "was not taken") +
                  " and " + std::to_string(sim_.axi.outstanding()) + " bursts are outstanding 20000 cycles after its release");
      settle(status, "during the drain");
    }
    uint64_t drained = sim_.cycle();
    if (!watch_.error) sim_.note("held transfer completed at cycle " + std::to_string(sim_.axi.hold().done_cycle));
    if (watch_.resume_halted) {
      sim_.note("drain over at cycle " + std::to_string(drained) + ", reading STATUS for " +
                std::to_string(kDrainWatch) + " more cycles");
      while (sim_.cycle() < drained + kDrainWatch) settle(status, "after the drain");
    }
    sim_.steps(std::max<uint64_t>(2000, watch_.timeout));

    // Nothing new: no valid rise, no record, no register change
    if (sim_.axi.last_valid_rise() >= rise)
      sim_.fail(sim_.axi.last_valid_rise_what() + " rose at cycle " + std::to_string(sim_.axi.last_valid_rise()) +
                ", at or after the fatal stop's irq rise at cycle " + std::to_string(rise));
    uint64_t held_record = watch_.kind == HoldKind::kWriteAddress ? 1 : 0;
    if (run_.monitor().records_issued() > issued + held_record)
      sim_.fail("record written after the fatal stop");
    // A meeting case freezes y bursts whose address or data were already offered, and these complete
    if (run_.monitor().y_bursts() != y_bursts && !watch_.meet) sim_.fail("y written after the fatal stop");
    StopRegisters second;
    second.read(sim_);
    second.expect_same(sim_, first, "after the fatal stop");
    if (watch_.resume_halted) {
      StopRegisters every_later;
      every_later.read(sim_, true);
      every_later.expect_same(sim_, every, "between the held transfer's release and cycle " +
                                               std::to_string(sim_.cycle()));
      sim_.note(std::to_string(every.values.size()) + " registers held from the release to cycle " +
                std::to_string(sim_.cycle()));
    }
    irq_status = sim_.read(MW_REG_IRQ_STATUS);
    if (irq_status != 0) sim_.fail("IRQ_STATUS reads " + hex(irq_status) + " after the held transfer's release");
    if (sim_.irq()) sim_.fail("irq high after the held transfer's release");
    sim_.note("registers held, no transfer started and no record written after the fatal stop");
    if (watch_.after_stop) clear_after_stop(second);
  }

  Sim &sim_;
  const CaseSetup &setup_;
  const WatchHold &watch_;
  CaseRun &run_;
  Events history_[3];
  Events rise_events_;
  bool rise_events_valid_ = false;
  uint64_t rise_cycle_ = 0;
  bool irq_previous_ = false;
  uint64_t edge_event_ = 0;
  bool timeout_queued_ = false;
  uint64_t timeout_written_ = 0;
  bool qreq_sent_ = false;
  bool qreq_done_ = false;
  uint64_t qreq_cycle_ = 0;
  uint64_t deny_cycle_ = 0;
  uint32_t stop_producer_ = 0;
  bool posted_late_ = false;
  uint64_t race_addr_ = 0;
  bool race_released_ = false;
  uint64_t race_event_ = 0;
  bool race_write_ = false;
  uint64_t meet_write_ = 0;
  uint64_t meet_read_ = 0;
  bool meet_write_seen_ = false;
  bool meet_read_seen_ = false;
  uint32_t meet_source_ = 0;
  uint32_t stop_inject_ = 0;
  uint32_t timeout_value_ = 0;
  uint64_t lower_planned_ = 0;
  uint64_t lower_event_ = 0;
  Reading lowered_status_;
  Reading before_error_;
  Reading after_error_;
  Reading irq_after_error_;
  Reading irq_later_;
  uint64_t late_event_ = 0;
  bool halt_poll_pending_ = false;
  bool halt_missed_ = false;
  bool resume_queued_ = false;
  uint64_t next_halt_poll_ = 0;
  uint64_t resume_written_ = 0;
  bool resume_request_ = false;
  Reading after_resume_;
};

#endif
