// AXI4 memory model

#ifndef TB_AXI_H
#define TB_AXI_H

#include <cstdint>
#include <deque>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "mw_spmv_regs.h"
#include "tb_util.h"

static const int kBeatBytes = 32;
static const int kMaxBeats = 8;
static const int kRespOkay = 0;

// Address channel payload
struct AxiAddress {
  bool valid = false;
  uint64_t addr = 0;
  unsigned len = 0;
  unsigned size = 0;
  unsigned burst = 0;
  unsigned id = 0;
  unsigned cache = 0;
  unsigned prot = 0;
  unsigned lock = 0;
  unsigned qos = 0;

  bool same_payload(const AxiAddress &other) const {
    return addr == other.addr && len == other.len && size == other.size && burst == other.burst &&
           id == other.id && cache == other.cache && prot == other.prot && lock == other.lock &&
           qos == other.qos;
  }
};

// Write data beat
struct AxiWriteBeat {
  bool valid = false;
  uint8_t data[kBeatBytes] = {};
  uint32_t strb = 0;
  bool last = false;
};

// Manager outputs sampled each cycle
struct AxiReadPortOut {
  AxiAddress ar;
  bool rready = false;
};

struct AxiWritePortOut {
  AxiAddress aw;
  AxiWriteBeat w;
  bool bready = false;
};

// Subordinate outputs driven each cycle
struct AxiReadPortIn {
  bool arready = false;
  bool rvalid = false;
  uint8_t rdata[kBeatBytes] = {};
  unsigned rresp = 0;
  bool rlast = false;
};

struct AxiWritePortIn {
  bool awready = false;
  bool wready = false;
  bool bvalid = false;
  unsigned bresp = 0;
};

// Injected error response, or a read burst cut short by an early RLAST with OKAY
struct AxiInjection {
  bool write = false;
  bool early_last = false;
  uint64_t addr = 0;
  unsigned resp = 2;
  int job = -1;
  bool used = false;
  uint64_t fired_cycle = 0;
  uint64_t burst_addr = 0;
};

// Read bursts that start in this region are answered late
struct SlowRegion {
  uint64_t addr = 0;
  uint64_t bytes = 0;
  unsigned extra = 0;
};

// Transfer held back for a watchdog case: the nth transfer of its kind that covers an address
enum class HoldKind { kNone, kReadAddress, kReadData, kWriteAddress, kWriteData, kWriteResponse };

struct TransferHold {
  HoldKind kind = HoldKind::kNone;
  uint64_t addr = 0;
  unsigned skip = 0;
  int port = -1;
  bool taken = false;
  bool released = false;
  bool done = false;
  bool prompt = false;
  uint64_t burst_addr = 0;
  unsigned burst_len = 0;
  uint64_t first_beat = 0;
  uint64_t valid_cycle = 0;
  uint64_t taken_cycle = 0;
  uint64_t release_cycle = 0;
  uint64_t done_cycle = 0;
};

struct AxiConfig {
  bool random_latency = false;
  unsigned fixed_latency = 200;
  unsigned min_latency = 50;
  unsigned max_latency = 400;
  bool backpressure = false;
  unsigned ready_percent = 70;
  unsigned gap_percent = 20;
  unsigned bresp_hold = 0;
  unsigned aw_hold = 0;
  unsigned w_hold = 0;
  uint64_t slow_write_base = 0;
  uint64_t slow_write_bytes = 0;
  unsigned slow_write_extra = 0;
  std::vector<SlowRegion> slow_reads;
};

// Events reported to the monitors
struct AxiEvents {
  std::function<void(int port, const AxiAddress &ar, uint64_t cycle)> on_read_address;
  std::function<void(int port, uint64_t addr, unsigned resp, bool early_last, uint64_t cycle)> on_read_beat;
  std::function<void(const AxiAddress &aw, uint64_t valid_since, uint64_t cycle)> on_write_address;
  std::function<void(const AxiAddress &aw, const std::vector<AxiWriteBeat> &beats, uint64_t cycle)>
      on_write_burst;
  std::function<void(const AxiAddress &aw, unsigned resp, uint64_t cycle)> on_write_response;
  // Return true to keep the response of the burst at the head back for this cycle. Asked only in a cycle in
  // which the response would otherwise be presented, with its code and whether the case sets its cycle.
  std::function<bool(const AxiAddress &aw, unsigned resp, bool timed)> hold_response;
  std::function<void(const std::string &message)> on_error;
};

class AxiMemory {
 public:
  AxiMemory(int read_ports, SparseMemory &memory, const AxiConfig &config, uint32_t seed);

  void set_injections(const std::vector<AxiInjection> &injections) { injections_ = injections; }
  const std::vector<AxiInjection> &injections() const { return injections_; }
  AxiEvents &events() { return events_; }
  AxiConfig &config() { return config_; }

  // Drive subordinate outputs for the coming cycle
  void drive(std::vector<AxiReadPortIn> &read_in, AxiWritePortIn &write_in, bool in_reset,
             uint64_t cycle);

  // Sample manager outputs before the clock edge and advance state after it
  void sample(const std::vector<AxiReadPortOut> &read_out, const AxiWritePortOut &write_out,
              bool in_reset, uint64_t cycle);

  // Drop every transaction, as the interconnect does with the engine reset
  void reset();

  // Withhold the data of the first read burst that covers an address until released
  void set_stall(uint64_t addr);
  void release_stall();
  void clear_stall() { stall_armed_ = false; }
  bool stall_taken() const { return stall_taken_; }
  uint64_t stall_ready_cycle() const { return stall_ready_cycle_; }

  // Hold one transfer of a watchdog case until released
  void set_hold(HoldKind kind, uint64_t addr, unsigned skip);
  void release_hold(uint64_t cycle);
  // Present the held transfer in the cycle after its release, with no gap of the backpressure
  void hold_promptly() { hold_.prompt = true; }

  // Stop the AR channel of port 0 and every handshake of the write port, letting AW, W and B through for
  // one cycle on request, and return one more beat of the held read burst
  void set_freeze(bool on) { frozen_ = on; }
  void open_write_once() { open_write_ = true; }
  void release_held_beat(int port);
  // The port has nothing outstanding but the held burst, whose data are due
  bool only_hold_left(int port, uint64_t cycle) const {
    return ports_[port].bursts.size() == 1 && ports_[port].bursts.front().held && !ports_[port].presenting &&
           ports_[port].bursts.front().ready_cycle < cycle;
  }
  const TransferHold &hold() const { return hold_; }
  bool wants_preview() const {
    return hold_.kind != HoldKind::kNone && !hold_.released &&
           (hold_.kind == HoldKind::kReadAddress || hold_.kind == HoldKind::kWriteAddress ||
            hold_.kind == HoldKind::kWriteData);
  }

  // Follow AXI_ATTR through the APB writes that complete, with the cycle of each access phase
  void note_attr_write(uint32_t wdata, uint32_t strb, uint64_t cycle);

  // Bursts whose valid rose after the cycle that follows the last AXI_ATTR write, per read port and on
  // the write port
  uint64_t reads_after_attr(int port) const { return ports_[port].after_attr; }
  uint64_t writes_after_attr() const { return writes_after_attr_; }

  // Keep awready (kGateWrite) or the arready of one read port low, except in a cycle opened on request
  static const int kGateWrite = -1;
  void gate_address(int port) {
    gate_port_ = port;
    gated_ = true;
  }
  void open_gate_once() { gate_open_ = true; }
  void ungate_address() { gated_ = false; }

  // See the valid outputs of the coming cycle before the ready inputs are driven
  void preview(const std::vector<AxiReadPortOut> &read_out, const AxiWritePortOut &write_out, uint64_t cycle);

  // Last handshake of one read port (AR or R) and of the write port (AW, W or B)
  uint64_t last_read_event(int port) const { return ports_[port].last_event; }
  uint64_t last_write_event() const { return last_write_event_; }

  // Last cycle in which an arvalid or awvalid rose for a new transfer
  uint64_t last_valid_rise() const { return last_valid_rise_; }
  std::string last_valid_rise_what() const;
  uint64_t write_addresses_taken() const { return write_addresses_taken_; }

  size_t outstanding() const;
  uint64_t read_bursts() const { return read_bursts_; }
  uint64_t read_bursts(int port) const { return ports_[port].bursts_taken; }
  uint64_t read_beats() const { return read_beats_; }
  uint64_t write_beats() const { return write_beats_total_; }
  uint64_t last_handshake() const { return last_handshake_; }
  // Last R or W beat on any port
  uint64_t last_beat() const { return last_beat_; }

 private:
  struct ReadBurst {
    AxiAddress ar;
    uint64_t ready_cycle = 0;
    unsigned beat = 0;
    bool stalled = false;
    bool held = false;
    unsigned held_beat = 0;
  };

  struct ReadPort {
    std::deque<ReadBurst> bursts;
    AxiReadPortIn drive;
    AxiAddress last_ar;
    bool ar_waiting = false;
    bool ar_fired = false;
    uint64_t ar_valid_since = 0;
    uint64_t last_event = 0;
    bool presenting = false;
    bool early_last = false;
    int rready_low_left = 0;
    uint64_t bursts_taken = 0;
    uint64_t after_attr = 0;
  };

  struct AttrWrite {
    uint32_t value = 0;
    uint64_t cycle = 0;
  };

  struct WriteBurst {
    AxiAddress aw;
    uint64_t ready_cycle = 0;
    unsigned resp = kRespOkay;
    bool held = false;
  };

  unsigned latency();
  bool chance(unsigned percent);
  void fail(const std::string &message);
  void check_address(const char *channel, int port, const AxiAddress &address, uint64_t rise, uint64_t cycle);
  bool attr_allowed(uint32_t issued, uint32_t fields, uint64_t rise) const;
  void prepare_beat(ReadPort &port);
  void match_writes(uint64_t cycle);
  bool covers_hold(const AxiAddress &address) const;
  void accept_read_hold(int port, ReadBurst &burst, uint64_t cycle);
  void accept_write_hold(const AxiAddress &aw, uint64_t cycle);
  void note_rise(const char *channel, int port, const AxiAddress &address, uint64_t cycle);

  int read_ports_;
  SparseMemory &memory_;
  AxiConfig config_;
  std::mt19937_64 random_;
  AxiEvents events_;
  std::vector<AxiInjection> injections_;

  std::vector<ReadPort> ports_;
  std::deque<std::pair<AxiAddress, uint64_t>> write_addresses_;
  std::deque<AxiWriteBeat> write_beats_;
  std::deque<WriteBurst> write_responses_;
  AxiWritePortIn write_drive_;
  AxiAddress last_aw_;
  bool aw_waiting_ = false;
  bool aw_fired_ = false;
  uint64_t aw_valid_since_ = 0;
  AxiWriteBeat last_w_;
  bool w_waiting_ = false;
  uint64_t w_valid_since_ = 0;
  bool b_presenting_ = false;
  uint64_t read_bursts_ = 0;
  uint64_t read_beats_ = 0;
  uint64_t write_beats_total_ = 0;
  uint64_t reset_cycles_ = 0;
  uint64_t last_handshake_ = 0;
  uint64_t last_beat_ = 0;
  uint64_t stall_addr_ = 0;
  bool stall_armed_ = false;
  bool stall_taken_ = false;
  uint64_t stall_ready_cycle_ = 0;
  TransferHold hold_;
  unsigned hold_seen_ = 0;
  bool hold_response_marked_ = false;
  bool hold_ar_block_ = false;
  bool hold_aw_block_ = false;
  uint64_t aw_beats_total_ = 0;
  uint64_t last_write_event_ = 0;
  uint64_t last_valid_rise_ = 0;
  const char *rise_channel_ = "";
  int rise_port_ = 0;
  AxiAddress rise_address_;
  uint64_t write_addresses_taken_ = 0;
  bool frozen_ = false;
  bool open_write_ = false;
  std::vector<AttrWrite> attr_writes_;
  uint64_t writes_after_attr_ = 0;
  int gate_port_ = kGateWrite;
  bool gated_ = false;
  bool gate_open_ = false;
};

#endif
