// Top-level simulation and APB driver

#ifndef TB_SIM_H
#define TB_SIM_H

#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "Vmw_spmv_top.h"
#include "mw_spmv_regs.h"
#include "tb_axi.h"
#include "tb_util.h"
#include "verilated.h"

#ifndef TB_LANES
#define TB_LANES 16
#define TB_RD_PORTS 8
#define TB_TILE_ENTRIES 16384
#endif

// Field groups of the header
static const uint32_t kStatusUnused =
    ~(MW_STATUS_BUSY | MW_STATUS_HALTED | MW_STATUS_FATAL | MW_STATUS_LAST_MASK);
static const uint32_t kIrqBits = MW_IRQ_DONE | MW_IRQ_ERROR | MW_IRQ_FATAL;
static const uint32_t kEccInjectKinds = MW_INJ_X_SINGLE | MW_INJ_X_DOUBLE | MW_INJ_Y_SINGLE | MW_INJ_Y_DOUBLE;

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

  // Give every model's own context the command line, so that the checkers can read plusargs
  static void set_command_line(int count, char **values) {
    arg_count_ = count;
    arg_values_ = values;
  }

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
  bool apb_busy() const { return apb_state_ != kApbIdle && !apb_queued_active_; }
  const ApbTransfer &apb_last() const { return apb_current_; }
  uint32_t read(uint32_t addr, bool expect_error = false);
  void write(uint32_t addr, uint32_t data, uint32_t strb = 0xF, bool expect_error = false);
  void wait_apb(uint64_t limit = 20000);

  // Transfers of the cycle hooks. Each starts once the bus is free and ahead of the next transfer of the
  // test, and its callback runs in the cycle it completes. The returned number names the transfer.
  uint64_t apb_queue(bool write, uint32_t addr, uint32_t wdata, const std::function<void(const ApbTransfer &)> &done);
  void apb_drop_queue();

  // The queued transfer with this number is in its setup phase in the current cycle
  bool apb_in_setup(uint64_t number) const {
    return apb_queued_active_ && apb_state_ == kApbSetup && apb_queued_.number == number;
  }

  // A transfer queued in the current cycle starts its setup phase in the next one
  bool apb_starts_next() const { return rst_n_ && apb_queue_.empty() && apb_state_ != kApbSetup; }

  // Q-channel and interrupt
  void set_qreq_n(bool value) { qreq_n_ = value; }
  bool qaccept_n() const { return top_->qaccept_n; }
  bool qdeny() const { return top_->qdeny; }
  bool qactive() const { return top_->qactive; }
  bool irq() const { return top_->irq; }

  // IRQ_ENABLE as last written
  uint32_t irq_enable() const { return irq_enable_; }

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
  void start_queued();

  static inline int arg_count_ = 0;
  static inline char **arg_values_ = nullptr;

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
  uint32_t irq_enable_ = 0;
  struct QueuedTransfer {
    ApbTransfer transfer;
    std::function<void(const ApbTransfer &)> done;
    uint64_t number = 0;
  };
  std::deque<QueuedTransfer> apb_queue_;
  uint64_t apb_queued_count_ = 0;
  bool apb_queued_active_ = false;
  QueuedTransfer apb_queued_;
  std::vector<AxiReadPortIn> read_in_;
  AxiWritePortIn write_in_;
};

#endif
