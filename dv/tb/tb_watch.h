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

  void read(Sim &sim) {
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
      return;
    }
    sim.axi.set_hold(watch_.kind, watch_.addr, watch_.skip);
    if (watch_.edge) sim.axi.hold_promptly();
    std::string until = watch_.fatal ? " until the fatal stop"
                        : watch_.edge ? " until one cycle before its watch reaches TIMEOUT"
                                      : " for " + std::to_string(watch_.release) + " cycles";
    sim.note("holding the " + watch_.transfer + " transfer at " + hex(watch_.addr) + " of job " +
             std::to_string(watch_.job) + until + ", TIMEOUT " + std::to_string(watch_.timeout));
    sim.write(MW_REG_TIMEOUT, watch_.timeout);
    if (watch_.post_after_y) run.set_post_limit(watch_.job);
    if (watch_.race) arm_race();
  }

  // Check the fatal stop, or that a slow transfer under TIMEOUT was held and let go
  void finish() {
    if (!watch_.present) return;
    const TransferHold &hold = sim_.axi.hold();
    if (!hold.taken && !watch_.error)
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
    } else if (watch_.race) {
      check_race();
    } else if (watch_.meet) {
      check_meet();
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

  // TIMEOUT written after the stop, short enough to expire again on the held transfer
  static const uint32_t kStopTimeout = 64;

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
    sim_.axi.events().hold_response = [this, previous](const AxiAddress &aw) {
      if (aw.addr == race_addr_ && !race_released_) return true;
      return previous ? previous(aw) : false;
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
      sim_.note("writing TIMEOUT " + std::to_string(watch_.timeout_value) + " with the " + watch_.transfer +
                " transfer held since cycle " + std::to_string(hold.taken_cycle));
      sim_.apb_queue(true, MW_REG_TIMEOUT, watch_.timeout_value,
                     [this](const ApbTransfer &write) { timeout_written_ = write.end_cycle; });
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
    if (rise != rise_cycle_ || rise < response || rise > response + RecordIrq::kRiseCycles)
      sim_.fail("irq of the record error's fatal stop rose at cycle " + std::to_string(rise) + ", outside cycles " +
                std::to_string(response) + " to " + std::to_string(response + RecordIrq::kRiseCycles));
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
    for (size_t i = 0; i < later.values.size(); i++) {
      if (later.values[i].second != cleared.values[i].second)
        sim_.fail(later.values[i].first + " changed from " + hex(cleared.values[i].second) + " to " +
                  hex(later.values[i].second) + " in the 500 cycles after CTRL.CNT_CLEAR at the fatal stop");
    }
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
    if (watch_.after_stop) write_after_stop();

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
      sim_.step();
    }
    if (!watch_.error) sim_.note("held transfer completed at cycle " + std::to_string(sim_.axi.hold().done_cycle));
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
    for (size_t i = 0; i < first.values.size(); i++) {
      if (first.values[i].second != second.values[i].second)
        sim_.fail(first.values[i].first + " changed from " + hex(first.values[i].second) + " to " +
                  hex(second.values[i].second) + " after the fatal stop");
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
};

#endif
