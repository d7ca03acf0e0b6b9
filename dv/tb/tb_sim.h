// Top-level simulation and APB driver

#ifndef TB_SIM_H
#define TB_SIM_H

#include <cstdint>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "Vmw_spmv_top.h"
#include "tb_axi.h"
#include "tb_util.h"
#include "verilated.h"

#ifndef TB_LANES
#define TB_LANES 16
#define TB_RD_PORTS 8
#define TB_TILE_ENTRIES 16384
#endif

// Register offsets
enum RegisterOffset : uint32_t {
  kRegId = 0x000,
  kRegBuild = 0x004,
  kRegCtrl = 0x008,
  kRegStatus = 0x00C,
  kRegIrqStatus = 0x010,
  kRegIrqEnable = 0x014,
  kRegDringBaseLo = 0x018,
  kRegDringBaseHi = 0x01C,
  kRegDringSize = 0x020,
  kRegDringProd = 0x024,
  kRegDringCons = 0x028,
  kRegCringBaseLo = 0x02C,
  kRegCringBaseHi = 0x030,
  kRegCringSize = 0x034,
  kRegCringWr = 0x038,
  kRegCringRd = 0x03C,
  kRegAxiAttr = 0x040,
  kRegTimeout = 0x044,
  kRegEccStatus = 0x048,
  kRegEccInject = 0x04C,
  kRegFatalTag = 0x050,
  kRegFatalStatus = 0x054,
  kRegEccEntry = 0x058,
  kRegCntJobs = 0x060,
  kRegCntNnzLo = 0x064,
  kRegCntNnzHi = 0x068,
  kRegCntBusyLo = 0x06C,
  kRegCntBusyHi = 0x070,
  kRegCntRdBytesLo = 0x074,
  kRegCntRdBytesHi = 0x078,
  kRegCntWrBytesLo = 0x07C,
  kRegCntWrBytesHi = 0x080,
  kRegCntEccCorr = 0x084,
  kRegCntEccUncorr = 0x088,
  kRegCntLaneSel = 0x08C,
  kRegCntLaneBusy = 0x090,
  kRegCntLaneNnz = 0x094,
  kRegCntLaneStallX = 0x098,
  kRegCntLaneStallStream = 0x09C,
  kRegCntLaneStallY = 0x0A0,
};

static const uint32_t kCtrlEnable = 1U << 0;
static const uint32_t kCtrlResume = 1U << 1;
static const uint32_t kCtrlSleepEnable = 1U << 2;
static const uint32_t kCtrlCntClear = 1U << 3;
static const uint32_t kStatusBusy = 1U << 0;
static const uint32_t kStatusHalted = 1U << 1;
static const uint32_t kStatusFatal = 1U << 2;
static const uint32_t kStatusUnused = 0xFFFF00F8U;
static const uint32_t kIrqDone = 1U << 0;
static const uint32_t kIrqError = 1U << 1;
static const uint32_t kIrqFatal = 1U << 2;

// One APB transfer
struct ApbTransfer {
  bool write = false;
  uint32_t addr = 0;
  uint32_t wdata = 0;
  uint32_t strb = 0xF;
  uint32_t rdata = 0;
  bool slverr = false;
  bool done = false;
  uint64_t start_cycle = 0;
  uint64_t end_cycle = 0;
};

// Test failure, thrown to end the running test
struct TestFailure {
  std::string message;
};

class Sim {
 public:
  Sim(const AxiConfig &axi_config, uint32_t seed, int rand_reset = 2);
  ~Sim();

  static const int kLanes = TB_LANES;
  static const int kReadPorts = TB_RD_PORTS;
  static const int kTileEntries = TB_TILE_ENTRIES;

  // Clocking and reset
  void step();
  void steps(uint64_t count);
  void hold_reset(unsigned cycles);
  void release_reset() { rst_n_ = true; }
  uint64_t cycle() const { return cycle_; }

  // APB transfers
  void apb_start(bool write, uint32_t addr, uint32_t wdata = 0, uint32_t strb = 0xF);
  bool apb_busy() const { return apb_state_ != kApbIdle; }
  const ApbTransfer &apb_last() const { return apb_current_; }
  uint32_t read(uint32_t addr, bool expect_error = false);
  void write(uint32_t addr, uint32_t data, uint32_t strb = 0xF, bool expect_error = false);
  void wait_apb(uint64_t limit = 20000);

  // Q-channel and interrupt
  void set_qreq_n(bool value) { qreq_n_ = value; }
  bool qaccept_n() const { return top_->qaccept_n; }
  bool qdeny() const { return top_->qdeny; }
  bool qactive() const { return top_->qactive; }
  bool irq() const { return top_->irq; }

  // Failures
  void fail(const std::string &message);
  void note(const std::string &message);

  SparseMemory memory;
  AxiMemory axi;
  std::vector<std::function<void()>> cycle_hooks;
  std::vector<AxiReadPortOut> read_out;
  AxiWritePortOut write_out;

 private:
  enum ApbState { kApbIdle, kApbSetup, kApbAccess };

  void drive_inputs();
  void sample_outputs();

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vmw_spmv_top> top_;
  uint64_t cycle_ = 0;
  bool rst_n_ = false;
  bool qreq_n_ = true;
  bool previous_accept_ = false;
  bool previous_deny_ = false;
  bool previous_valid_ = false;
  bool previous_qreq_n_ = true;
  ApbState apb_state_ = kApbIdle;
  ApbTransfer apb_current_;
  uint32_t apb_prot_ = 0;
  std::vector<AxiReadPortIn> read_in_;
  AxiWritePortIn write_in_;
};

#endif
