// Top-level testbench

#include <cinttypes>
#include <cstdio>
#include <cstring>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "mw_ref_model.h"
#include "tb_run.h"

namespace {

const char *kUsage =
    "usage: Vmw_spmv_top [+case=<build/cases/name>]... [+mode=run|throughput|reset|regs|ecc_regs|qchan|lost|delay|rewrite]\n"
    "  [+seed=N] [+timeout=CYCLES] [+latency=fixed|random] [+fixed=CYCLES] [+bp=0|1] [+dump=DIR]\n"
    "  [+slow_reader=CYCLES] [+record_delay=CYCLES] [+bresp_hold=CYCLES] [+grace=CYCLES]\n"
    "  [+target=PERCENT] [+reset_reads=BURSTS] [+rand_reset=0|1|2]\n";

int log2_of(uint64_t value) {
  int result = 0;
  while ((1ULL << result) < value) result++;
  return result;
}

// Parse plusargs
bool parse_options(int argc, char **argv, Options &options) {
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.size() < 2 || arg[0] != '+') continue;
    size_t equals = arg.find('=');
    std::string key = arg.substr(1, equals == std::string::npos ? std::string::npos : equals - 1);
    std::string value = equals == std::string::npos ? "1" : arg.substr(equals + 1);
    if (key == "case") {
      options.cases.push_back(value);
    } else if (key == "mode") {
      options.mode = value;
    } else if (key == "seed") {
      options.seed = static_cast<uint32_t>(std::stoul(value));
    } else if (key == "latency") {
      options.random_latency = value == "random";
    } else if (key == "fixed") {
      options.latency = static_cast<unsigned>(std::stoul(value));
    } else if (key == "bp") {
      options.backpressure = value != "0";
    } else if (key == "dump") {
      options.dump_dir = value;
    } else if (key == "grace") {
      options.error_grace = static_cast<unsigned>(std::stoul(value));
    } else if (key == "bresp_hold") {
      options.bresp_hold = static_cast<unsigned>(std::stoul(value));
    } else if (key == "record_delay") {
      options.record_delay = static_cast<unsigned>(std::stoul(value));
    } else if (key == "slow_reader") {
      options.slow_reader = static_cast<unsigned>(std::stoul(value));
    } else if (key == "rand_reset") {
      options.rand_reset = std::stoi(value);
    } else if (key == "reset_reads") {
      options.reset_reads = static_cast<unsigned>(std::stoul(value));
    } else if (key == "timeout") {
      options.timeout = static_cast<uint32_t>(std::stoul(value));
    } else if (key == "target") {
      options.target = std::stod(value);
    } else if (key == "help") {
      std::fputs(kUsage, stdout);
      return false;
    } else if (key.rfind("verilator", 0) != 0) {
      std::fprintf(stderr, "unknown option %s\n%s", arg.c_str(), kUsage);
      return false;
    }
  }
  if (options.mode == "throughput") {
    options.random_latency = false;
    options.latency = 200;
    options.backpressure = false;
  }
  return true;
}

AxiConfig axi_config(const Options &options, const CaseSetup *setup) {
  AxiConfig config;
  config.random_latency = options.random_latency;
  config.fixed_latency = options.latency;
  config.backpressure = options.backpressure;
  config.bresp_hold = options.bresp_hold;
  if (setup != nullptr && options.record_delay != 0) {
    config.slow_write_base = setup->cring_base;
    config.slow_write_bytes = static_cast<uint64_t>(setup->cring_size) * kRecordBytes;
    config.slow_write_extra = options.record_delay;
  }
  if (setup != nullptr) {
    for (const auto &job : setup->jobs) {
      config.slow_reads.insert(config.slow_reads.end(), job.slow_reads.begin(), job.slow_reads.end());
    }
  }
  return config;
}

// Register reset values
struct RegisterValue {
  uint32_t offset;
  const char *name;
  uint32_t value;
};

std::vector<RegisterValue> reset_values() {
  uint32_t build = static_cast<uint32_t>(Sim::kLanes) | (static_cast<uint32_t>(Sim::kReadPorts) << 8) |
                   (static_cast<uint32_t>(log2_of(Sim::kTileEntries)) << 16);
  return {
      {kRegId, "ID", 0x4D570100},           {kRegBuild, "BUILD", build},
      {kRegCtrl, "CTRL", 0},                {kRegStatus, "STATUS", 0},
      {kRegIrqStatus, "IRQ_STATUS", 0},     {kRegIrqEnable, "IRQ_ENABLE", 0},
      {kRegDringBaseLo, "DRING_BASE_LO", 0}, {kRegDringBaseHi, "DRING_BASE_HI", 0},
      {kRegDringSize, "DRING_SIZE", 0},     {kRegDringProd, "DRING_PROD", 0},
      {kRegDringCons, "DRING_CONS", 0},     {kRegCringBaseLo, "CRING_BASE_LO", 0},
      {kRegCringBaseHi, "CRING_BASE_HI", 0}, {kRegCringSize, "CRING_SIZE", 0},
      {kRegCringWr, "CRING_WR", 0},         {kRegCringRd, "CRING_RD", 0},
      {kRegAxiAttr, "AXI_ATTR", 0x33},      {kRegTimeout, "TIMEOUT", 0x100000},
      {kRegEccStatus, "ECC_STATUS", 0},     {kRegEccInject, "ECC_INJECT", 0},
      {kRegEccEntry, "ECC_ENTRY", 0},
      {kRegFatalTag, "FATAL_TAG", 0},       {kRegFatalStatus, "FATAL_STATUS", 0},
      {kRegCntJobs, "CNT_JOBS", 0},         {kRegCntNnzLo, "CNT_NNZ_LO", 0},
      {kRegCntNnzHi, "CNT_NNZ_HI", 0},      {kRegCntBusyLo, "CNT_BUSY_LO", 0},
      {kRegCntBusyHi, "CNT_BUSY_HI", 0},
  };
}

void check_reset_values(Sim &sim) {
  for (const auto &reg : reset_values()) {
    uint32_t value = sim.read(reg.offset);
    if (value != reg.value)
      sim.fail(std::string(reg.name) + " reads " + hex(value) + " after reset, expected " +
               hex(reg.value));
  }
}


std::unique_ptr<Sim> fresh_sim(const Options &options, const CaseSetup *setup, uint32_t salt = 0) {
  std::unique_ptr<Sim> sim(new Sim(axi_config(options, setup), options.seed * 7919U + salt, options.rand_reset));
  if (setup != nullptr) sim->memory = setup->image;
  sim->hold_reset(8);
  sim->release_reset();
  return sim;
}

// Plain run of a case
void test_run(const Options &options, const CaseSetup &setup) {
  auto sim = fresh_sim(options, &setup);
  CaseRun run(*sim, setup, options);
  run.start();

  // Dump y even after a failure so that the SciPy check can tell which side is wrong
  std::string dump = options.dump_dir.empty() ? "" : options.dump_dir + "/" + setup.name + ".y.bin";
  try {
    run.finish();
  } catch (const TestFailure &) {
    if (!dump.empty()) run.write_dump(dump);
    throw;
  }
  if (!dump.empty()) run.write_dump(dump);

  if (options.mode == "throughput") {
    uint64_t cycles = run.irq_rise_cycle() - run.doorbell_cycle();
    double percent = 100.0 * static_cast<double>(setup.total_nnz()) /
                     (static_cast<double>(cycles) * Sim::kLanes);
    char text[200];
    std::snprintf(text, sizeof(text),
                  "throughput %s: %" PRIu64 " nonzeros in %" PRIu64 " cycles on %d lanes, %.1f%% of peak",
                  setup.name.c_str(), setup.total_nnz(), cycles, Sim::kLanes, percent);
    std::string line = text;
    if (options.target > 0.0) {
      std::snprintf(text, sizeof(text), ", target %.0f%%: %s", options.target,
                    percent >= options.target ? "met" : "MISS");
      line += text;
    }
    std::printf("%s\n", line.c_str());
  }
}

// Reset in mid-traffic at two points, then a fresh run
void test_reset(const Options &options, const CaseSetup &setup) {
  auto sim = fresh_sim(options, &setup);
  const char *points[] = {"reads", "writes"};
  for (const char *point : points) {
    {
      sim->memory = setup.image;
      CaseRun run(*sim, setup, options);
      run.start();
      sim->note(std::string("running until ") + point + " are in flight");
      uint64_t start = sim->cycle();
      while (true) {
        bool reached = std::strcmp(point, "reads") == 0
                           ? sim->axi.read_bursts() >= options.reset_reads && sim->axi.outstanding() > 0
                           : run.monitor().y_bursts() > 0 && sim->axi.outstanding() > 0;
        if (reached) break;
        if (sim->cycle() - start > 500000)
          sim->fail(std::string("no ") + point + " in flight to reset during");
        sim->step();
      }
    }

    // Reset for a few cycles with traffic outstanding
    sim->note("asserting rst_n with " + std::to_string(sim->axi.outstanding()) +
              " bursts outstanding");
    sim->hold_reset(5);
    sim->release_reset();

    // Access in the first cycle after reset
    sim->apb_start(false, kRegId);
    sim->wait_apb(16);
    const ApbTransfer &first = sim->apb_last();
    if (first.end_cycle != first.start_cycle + 1)
      sim->fail("first access after reset took " + std::to_string(first.end_cycle - first.start_cycle) +
                " cycles");
    if (first.rdata != 0x4D570100 || first.slverr) sim->fail("first access after reset read " + hex(first.rdata));
    check_reset_values(*sim);
    if (sim->irq() || sim->qdeny() || !sim->qaccept_n()) sim->fail("irq or Q-channel outputs not reset");

    // Run the case again on a clean image
    sim->memory = setup.image;
    sim->note("fresh run after reset");
    CaseRun run(*sim, setup, options);
    run.start();
    run.finish();
    sim->hold_reset(4);
    sim->release_reset();
  }
}

struct RwRegister {
  uint32_t offset;
  const char *name;
  uint32_t mask;
};

// Walk patterns through one RW register, then write one byte lane at a time
void walk_register(Sim &sim, const RwRegister &reg) {
  const uint32_t patterns[] = {0xFFFFFFFF, 0x00000000, 0xA5A5A5A5, 0x5A5A5A5A};
  bool undefined_noted = false;
  uint32_t reset = sim.read(reg.offset);
  for (uint32_t pattern : patterns) {
    sim.write(reg.offset, pattern);
    uint32_t value = sim.read(reg.offset);
    if ((value & reg.mask) != (pattern & reg.mask))
      sim.fail(std::string(reg.name) + " wrote " + hex(pattern) + ", read " + hex(value) + ", expected " +
               hex(pattern & reg.mask) + " in its fields");

    // The map does not define the bits outside the fields, so only report them
    if ((value & ~reg.mask) != 0 && !undefined_noted) {
      sim.note(std::string(reg.name) + " keeps bits outside its fields (" + hex(value & ~reg.mask) + ")");
      undefined_noted = true;
    }
  }

  sim.write(reg.offset, 0);
  for (int lane = 0; lane < 4; lane++) {
    sim.write(reg.offset, 0xFFFFFFFF, 1U << lane);
    uint32_t expected = (0xFFFFFFFFU >> (8 * (3 - lane))) & reg.mask;
    uint32_t value = sim.read(reg.offset) & reg.mask;
    if (value != expected)
      sim.fail(std::string(reg.name) + " after strobe " + std::to_string(1 << lane) + " reads " + hex(value) +
               ", expected " + hex(expected));
  }
  sim.write(reg.offset, reset);
}

// Registers: reset values, RW bits, strobes, W1C, read-only and unmapped addresses
void test_registers(const Options &options) {
  auto sim = fresh_sim(options, nullptr);
  sim->note("checking reset values");
  check_reset_values(*sim);

  const RwRegister rw[] = {
      {kRegIrqEnable, "IRQ_ENABLE", 0x7},           {kRegDringBaseLo, "DRING_BASE_LO", 0xFFFFFFE0},
      {kRegDringBaseHi, "DRING_BASE_HI", 0xFFFF},   {kRegDringSize, "DRING_SIZE", 0xFFFF},
      {kRegCringBaseLo, "CRING_BASE_LO", 0xFFFFFFE0}, {kRegCringBaseHi, "CRING_BASE_HI", 0xFFFF},
      {kRegCringSize, "CRING_SIZE", 0xFFFF},        {kRegCringRd, "CRING_RD", 0xFFFF},
      {kRegDringProd, "DRING_PROD", 0xFFFF},
      {kRegAxiAttr, "AXI_ATTR", 0x00FF77FF},        {kRegTimeout, "TIMEOUT", 0xFFFFFFFF},
      {kRegEccEntry, "ECC_ENTRY", 0x7FFF},
  };

  sim->note("checking RW bits and byte strobes");
  for (const auto &reg : rw) walk_register(*sim, reg);

  // CTRL: RESUME reads 0
  sim->write(kRegCtrl, kCtrlResume | kCtrlSleepEnable);
  if (sim->read(kRegCtrl) != kCtrlSleepEnable) sim->fail("CTRL does not read back SLEEP_EN alone");
  sim->write(kRegCtrl, 0);

  // W1C with nothing pending
  sim->write(kRegIrqStatus, 0xFFFFFFFF);
  sim->write(kRegEccStatus, 0xFFFFFFFF);
  if (sim->read(kRegIrqStatus) != 0 || sim->read(kRegEccStatus) != 0)
    sim->fail("W1C register set by a write of ones");

  // Ring registers ignore writes while enabled
  sim->note("checking ring registers while enabled");
  sim->write(kRegDringBaseLo, 0x1000);
  sim->write(kRegCtrl, kCtrlEnable);
  sim->write(kRegDringBaseLo, 0x2000);
  sim->write(kRegCringSize, 5);
  if (sim->read(kRegDringBaseLo) != 0x1000 || sim->read(kRegCringSize) != 0)
    sim->fail("ring base or size written while ENABLE is 1");
  sim->write(kRegCtrl, 0);
  sim->write(kRegDringBaseLo, 0);

  // Read-only registers ignore writes without an error
  sim->note("checking read-only and unmapped offsets");
  const uint32_t read_only[] = {kRegId,      kRegBuild,       kRegStatus,   kRegDringCons,
                                kRegCringWr, kRegFatalTag,    kRegFatalStatus, kRegCntJobs,
                                kRegCntNnzLo, kRegCntNnzHi,   kRegCntBusyLo, kRegCntBusyHi};
  for (uint32_t offset : read_only) sim->write(offset, 0xFFFFFFFF);

  // Unmapped offsets fail, read zero and change nothing
  const uint32_t unmapped[] = {0x05C, 0x074, 0x078, 0x080, 0x100, 0x400, 0x800, 0xFFC};
  for (uint32_t offset : unmapped) {
    if (sim->read(offset, true) != 0) sim->fail("unmapped offset " + hex(offset) + " reads nonzero");
    sim->write(offset, 0xFFFFFFFF, 0xF, true);
  }
  check_reset_values(*sim);

  // Address bits 1:0 are ignored
  if (sim->read(kRegId | 3) != 0x4D570100) sim->fail("paddr bits 1:0 not ignored");

  // Back-to-back transfers without idle cycles
  for (int i = 0; i < 8; i++) {
    sim->apb_start(true, kRegTimeout, 0x1000 + i);
    sim->wait_apb(4);
    if (sim->apb_last().end_cycle != sim->apb_last().start_cycle + 1) sim->fail("APB wait state");
  }
  if (sim->read(kRegTimeout) != 0x1007) sim->fail("TIMEOUT lost a back-to-back write");
}

// SECDED registers: reset values, fields, strobes and a W1C status with nothing pending
void test_ecc_registers(const Options &options) {
  auto sim = fresh_sim(options, nullptr);
  sim->note("checking ECC_ENTRY, ECC_INJECT and ECC_STATUS");
  if (sim->read(kRegEccEntry) != 0) sim->fail("ECC_ENTRY does not reset to 0");
  if (sim->read(kRegEccInject) != 0) sim->fail("ECC_INJECT does not reset to 0");
  if (sim->read(kRegEccStatus) != 0) sim->fail("ECC_STATUS does not reset to 0");
  walk_register(*sim, {kRegEccEntry, "ECC_ENTRY", 0x7FFF});
  walk_register(*sim, {kRegEccInject, "ECC_INJECT", 0x007F7F0F});
  sim->write(kRegEccInject, 0);
  sim->write(kRegEccStatus, 0xFFFFFFFF);
  if (sim->read(kRegEccStatus) != 0) sim->fail("ECC_STATUS set by a write of ones");
}

// Wait for a Q-channel answer
bool wait_for(Sim &sim, const std::function<bool()> &condition, uint64_t limit) {
  for (uint64_t i = 0; i < limit; i++) {
    if (condition()) return true;
    sim.step();
  }
  return condition();
}

// Q-channel: accept when idle, deny in a job, doorbell in the deciding cycle
void test_qchannel(const Options &options, const CaseSetup &setup) {
  {
    auto sim = fresh_sim(options, &setup);
    sim->note("request while idle");
    sim->set_qreq_n(false);
    if (!wait_for(*sim, [&]() { return !sim->qaccept_n() || sim->qdeny(); }, 64))
      sim->fail("no Q-channel answer within 64 cycles while idle");
    if (sim->qdeny()) sim->fail("request denied while idle");

    // An access while accepted waits until the request is withdrawn
    sim->apb_start(true, kRegIrqEnable, 0x5);
    sim->steps(100);
    if (!sim->apb_busy()) sim->fail("APB write completed while the Q-channel was accepted");
    sim->set_qreq_n(true);
    sim->wait_apb(200);
    if (!wait_for(*sim, [&]() { return sim->qaccept_n(); }, 64)) sim->fail("qaccept_n stays low");
    if (sim->read(kRegIrqEnable) != 0x5) sim->fail("write made while accepted was lost");
    if (sim->read(kRegStatus) & kStatusQaccepted) sim->fail("STATUS.QACCEPTED set after the exit");
  }

  {
    auto sim = fresh_sim(options, &setup, 1);
    sim->note("request during a job");
    CaseRun run(*sim, setup, options);
    run.start();
    if (!wait_for(*sim, [&]() { return sim->axi.read_bursts() >= 1 && sim->axi.outstanding() > 0; },
                  200000))
      sim->fail("job made no reads");
    sim->set_qreq_n(false);
    if (!wait_for(*sim, [&]() { return !sim->qaccept_n() || sim->qdeny(); }, 64))
      sim->fail("no Q-channel answer within 64 cycles during a job");
    if (!sim->qaccept_n()) sim->fail("request accepted during a job");
    sim->steps(50);
    sim->set_qreq_n(true);
    if (!wait_for(*sim, [&]() { return !sim->qdeny(); }, 64)) sim->fail("qdeny stays high");
    run.finish();
  }

  // Sweep the request around the doorbell write, early enough to cover the synchronizer
  for (int offset = -8; offset <= 4; offset++) {
    auto sim = fresh_sim(options, &setup, 10 + offset);
    sim->note("request " + std::to_string(offset) + " cycles from the doorbell access phase");
    CaseRun run(*sim, setup, options);
    run.program();
    run.stage();
    write_with_request(*sim, kRegDringProd, run.producer_index(), offset, "doorbell");
    run.doorbell_written();
    run.finish();
  }

  // Sweep the request around the resume write after an error
  bool resumes = false;
  for (size_t j = 0; j + 1 < setup.jobs.size(); j++) {
    if (setup.jobs[j].expect_status != kStatusOk) resumes = true;
  }
  if (!resumes) return;
  for (int offset = -8; offset <= 4; offset++) {
    auto sim = fresh_sim(options, &setup, 20 + offset);
    sim->note("request " + std::to_string(offset) + " cycles from the resume access phase");
    CaseRun run(*sim, setup, options);
    run.set_resume_request(offset);
    run.start();
    run.finish();
  }
}

// Find the job whose injected read error the recovery tests reuse
size_t read_error_job(const CaseSetup &setup, uint64_t *addr = nullptr) {
  for (size_t j = 0; j < setup.jobs.size(); j++) {
    for (const auto &injection : setup.jobs[j].inject) {
      if (injection.write) continue;
      if (addr != nullptr) *addr = injection.addr;
      return j;
    }
  }
  throw TestFailure{setup.name + " has no injected read error to reuse"};
}

// Copy of a case without injected responses, every job expecting its modelled status
CaseSetup without_injections(const CaseSetup &setup) {
  CaseSetup copy = setup;
  for (auto &job : copy.jobs) {
    job.inject.clear();
    job.expect_status = job.model_status;
  }
  return copy;
}

// Access in the first cycle after reset, then the reset state
void check_first_access(Sim &sim) {
  sim.apb_start(false, kRegId);
  sim.wait_apb(16);
  const ApbTransfer &first = sim.apb_last();
  if (first.end_cycle != first.start_cycle + 1)
    sim.fail("first access after reset took " + std::to_string(first.end_cycle - first.start_cycle) + " cycles");
  if (first.rdata != 0x4D570100 || first.slverr) sim.fail("first access after reset read " + hex(first.rdata));
  check_reset_values(sim);
  if (sim.irq() || sim.qdeny() || !sim.qaccept_n()) sim.fail("irq or Q-channel outputs not reset");
}

// Lost read response: the watchdog fails the job, the drain never ends and the engine stops
void test_lost(const Options &options, const CaseSetup &setup) {
  uint64_t addr = 0;
  size_t index = read_error_job(setup, &addr);
  CaseSetup lost = without_injections(setup);
  const JobInfo &job = lost.jobs[index];
  uint64_t slot = lost.cring_base + (index % lost.cring_size) * kRecordBytes;
  auto sim = fresh_sim(options, &lost);
  sim->write(kRegTimeout, options.timeout);
  sim->axi.set_stall(addr);

  {
    CaseRun run(*sim, lost, options);
    run.expect_fatal();
    sim->note("dropping the read burst at " + hex(addr) + " of job " +
              std::to_string(index) + ", TIMEOUT " + std::to_string(options.timeout));
    run.start();
    run.finish();
    if (!sim->axi.stall_taken()) sim->fail("the read burst to drop was never issued");
    if (!run.fatal_seen()) sim->fail("no fatal stop");
    sim->note("fatal stop at cycle " + std::to_string(sim->cycle()));

    // Fatal state and interrupt
    if (run.records_read() != index)
      sim->fail(std::to_string(run.records_read()) + " records before the fatal stop, expected " +
                std::to_string(index));
    if (!run.fatal_irq_pin()) sim->fail("irq low while IRQ_STATUS.FATAL is set and enabled");
    uint32_t status = sim->read(kRegStatus);
    uint32_t tag = sim->read(kRegFatalTag);
    uint32_t fatal_status = sim->read(kRegFatalStatus);
    if (!(status & kStatusFatal)) sim->fail("STATUS.FATAL clear after the fatal stop (STATUS " + hex(status) + ")");
    if (tag != job.tag) sim->fail("FATAL_TAG " + hex(tag) + ", expected " + hex(job.tag));
    if ((fatal_status & 0xFF) != kStatusTimeout)
      sim->fail("FATAL_STATUS " + hex(fatal_status) + ", expected " + hex(kStatusTimeout));

    // Nothing more is written, least of all the job's record
    uint64_t y_before = run.monitor().y_bursts();
    sim->steps(3ULL * options.timeout);
    if (run.monitor().y_bursts() != y_before) sim->fail("y written after the fatal stop");
    if (run.monitor().records_issued() != index || run.monitor().trace(index).record_issued)
      sim->fail("record written for the job that stopped the engine");
    for (int i = 0; i < kRecordBytes; i++) {
      if (sim->memory.read(slot + i) != lost.image.read(slot + i))
        sim->fail("completion slot " + hex(slot) + " changed after the fatal stop");
    }
    if ((sim->read(kRegCringWr) & 0xFFFF) != index % lost.cring_size) sim->fail("CRING_WR moved past the stopped job");
    if (!(sim->read(kRegStatus) & kStatusFatal)) sim->fail("STATUS.FATAL cleared without a reset");
  }

  // Reset the engine and the memory model together
  sim->note("reset with " + std::to_string(sim->axi.outstanding()) + " bursts outstanding");
  sim->axi.clear_stall();
  sim->hold_reset(5);
  sim->release_reset();
  check_first_access(*sim);
  if (sim->read(kRegFatalTag) != 0 || sim->read(kRegFatalStatus) != 0) sim->fail("fatal registers not reset");

  // Run the case again on a clean image
  sim->note("fresh run after reset");
  sim->memory = lost.image;
  CaseRun run(*sim, lost, options);
  run.start();
  run.finish();
}

// Delayed read response: the job fails with TIMEOUT, its drain ends when the data arrive
void test_delay(const Options &options, const CaseSetup &setup) {
  uint64_t addr = 0;
  size_t index = read_error_job(setup, &addr);
  CaseSetup delayed = without_injections(setup);
  delayed.jobs[index].expect_status = kStatusTimeout;
  auto sim = fresh_sim(options, &delayed);
  sim->write(kRegTimeout, options.timeout);
  sim->axi.set_stall(addr);

  CaseRun run(*sim, delayed, options);
  sim->note("holding the read burst at " + hex(addr) + " of job " +
            std::to_string(index) + ", TIMEOUT " + std::to_string(options.timeout));
  run.start();

  // Wait for the held burst
  uint64_t limit = sim->cycle() + 500000;
  while (!sim->axi.stall_taken()) {
    if (sim->cycle() > limit) sim->fail("the read burst to hold was never issued");
    sim->step();
  }

  // Release it once the failing status halts the ring. When HALTED stays clear, release it half a
  // TIMEOUT after the watchdog should have fired so that the drain can still end, and fail at the end.
  uint32_t last_status = 0xFFFFFFFF;
  bool halted = false;
  while (true) {
    uint32_t status = sim->read(kRegStatus);
    if (status != last_status) sim->note("STATUS " + hex(status));
    last_status = status;
    if (status & kStatusFatal)
      sim->fail("fatal stop while the read was held since cycle " + std::to_string(sim->axi.stall_ready_cycle()) +
                ", last AXI handshake at cycle " + std::to_string(sim->axi.last_handshake()) + " (FATAL_STATUS " +
                hex(sim->read(kRegFatalStatus)) + ")");
    halted = (status & kStatusHalted) != 0;
    if (halted) break;
    if (sim->cycle() > sim->axi.last_handshake() + options.timeout * 3ULL / 2) break;
    sim->steps(16);
  }
  uint64_t held = sim->cycle() - sim->axi.stall_ready_cycle();
  if (held <= options.timeout)
    sim->fail("ring halted after the read was held only " + std::to_string(held) + " cycles");
  sim->note(std::string(halted ? "ring halted" : "ring not halted") + ", releasing the read after " +
            std::to_string(held) + " cycles");
  uint64_t quiet_since = sim->axi.last_handshake();
  sim->axi.release_stall();
  run.finish();
  if (!halted)
    sim->fail("STATUS.HALTED still clear " + std::to_string(options.timeout * 3ULL / 2) +
              " cycles after the last AXI handshake (cycle " + std::to_string(quiet_since) +
              "), with job " + std::to_string(index) + " stalled on the held read");
}

// Rewrite the descriptor after a failed job while the ring is halted, then resume
void test_rewrite(const Options &options, const CaseSetup &setup, const std::string &base) {
  size_t failing = read_error_job(setup);
  size_t index = failing + 1;
  if (index >= setup.jobs.size()) throw TestFailure{setup.name + " has no job after the failing one"};
  CaseSetup rewritten = setup;
  JobInfo &job = rewritten.jobs[index];
  uint64_t entry = setup.dring_base + (index % setup.dring_size) * kDescBytes;
  uint64_t old_y = job.y_addr;
  uint64_t y_span = (job.y_bytes() + kBeatBytes - 1) / kBeatBytes * kBeatBytes;

  // Move y to a free part of the job's own region, double alpha and change the tag
  uint64_t new_y = old_y + 0x800000;
  for (uint64_t i = 0; i < y_span; i++) {
    if (setup.image.read(new_y + i) != 0) throw TestFailure{"no free room for y at " + hex(new_y)};
  }
  for (const auto &other : setup.jobs) {
    if (new_y < other.y_addr + other.y_bytes() && new_y + y_span > other.y_addr)
      throw TestFailure{"new y region overlaps the y of another job"};
  }
  uint8_t descriptor[kDescBytes];
  for (int i = 0; i < kDescBytes; i++) descriptor[i] = setup.image.read(job.desc_addr + i);
  uint32_t new_tag = job.tag ^ 0x5A000000U;
  uint64_t alpha = 0;
  std::memcpy(&alpha, descriptor + 0x20, 8);
  if (job.b32) {
    float value = 0.0f;
    uint32_t bits = static_cast<uint32_t>(alpha);
    std::memcpy(&value, &bits, 4);
    value *= 2.0f;
    std::memcpy(&bits, &value, 4);
    alpha = bits;
  } else {
    double value = 0.0;
    std::memcpy(&value, &alpha, 8);
    value *= 2.0;
    std::memcpy(&alpha, &value, 8);
  }
  std::memcpy(descriptor + 0x04, &new_tag, 4);
  std::memcpy(descriptor + 0x20, &alpha, 8);
  std::memcpy(descriptor + 0x38, &new_y, 8);

  // Model the rewritten job on the packed image with old y copied to the new region
  MwMem model;
  std::string error;
  if (!model.load_img(base + ".img", &error)) throw TestFailure{"reference model cannot load the image: " + error};
  std::vector<uint8_t> y_old(y_span);
  model.read(old_y, y_old.data(), y_span);
  model.write(new_y, y_old.data(), y_span);
  model.write(job.desc_addr, descriptor, kDescBytes);
  MwJobResult result = mw_ref_run_job(model, job.desc_addr, Sim::kLanes, Sim::kTileEntries);
  if (result.status != kStatusOk)
    throw TestFailure{"reference model fails the rewritten job with status " + std::to_string(result.status)};
  job.tag = new_tag;
  job.y_addr = new_y;
  job.nnz = result.nnz;
  job.expected_y.resize(job.y_bytes());
  model.read(new_y, job.expected_y.data(), job.expected_y.size());

  auto sim = fresh_sim(options, &rewritten);
  CaseRun run(*sim, rewritten, options);
  bool done = false;
  run.set_before_resume([&]() {
    if (done) return;
    done = true;
    uint32_t consumer = sim->read(kRegDringCons) & 0xFFFF;
    if (consumer != index % setup.dring_size)
      sim->fail("halted with DRING_CONS " + std::to_string(consumer) + ", expected " +
                std::to_string(index % setup.dring_size));
    sim->note("rewriting descriptor " + std::to_string(index) + ": tag " + hex(new_tag) + ", y " + hex(new_y) +
              ", alpha doubled");
    for (uint64_t i = 0; i < y_span; i++) sim->memory.write(new_y + i, sim->memory.read(old_y + i));
    for (int i = 0; i < kDescBytes; i++) sim->memory.write(entry + i, descriptor[i]);
  });
  run.start();
  run.finish();
  if (!done) sim->fail("the ring never halted for the rewrite");

  // The old y region is left as packed
  for (uint64_t i = 0; i < y_span; i++) {
    if (sim->memory.read(old_y + i) != setup.image.read(old_y + i))
      sim->fail("old y region of job " + std::to_string(index) + " written at " + hex(old_y + i));
  }
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  Options options;
  if (!parse_options(argc, argv, options)) return 2;

  std::printf("harness: build lanes %d, read ports %d, tile %d, mode %s, seed %u, latency %s, backpressure %s\n",
              Sim::kLanes, Sim::kReadPorts, Sim::kTileEntries, options.mode.c_str(), options.seed,
              options.random_latency ? "random 50-400" : std::to_string(options.latency).c_str(),
              options.backpressure ? "on" : "off");

  int passed = 0;
  int failed = 0;
  auto run_test = [&](const std::string &name, const std::function<void()> &body) {
    std::printf("test %s\n", name.c_str());
    std::fflush(stdout);
    try {
      body();
      std::printf("PASS %s\n", name.c_str());
      passed++;
    } catch (const TestFailure &failure) {
      std::printf("FAIL %s: %s\n", name.c_str(), failure.message.c_str());
      failed++;
    }
    std::fflush(stdout);
  };

  if (options.mode == "regs") {
    run_test("registers", [&]() { test_registers(options); });
  } else if (options.mode == "ecc_regs") {
    run_test("ecc registers", [&]() { test_ecc_registers(options); });
  } else {
    if (options.cases.empty()) {
      std::fprintf(stderr, "mode %s needs +case\n%s", options.mode.c_str(), kUsage);
      return 2;
    }
    for (const auto &base : options.cases) {
      CaseSetup setup;
      std::string error;
      if (!load_case(base, Sim::kLanes, Sim::kTileEntries, setup, error)) {
        std::printf("FAIL %s: %s\n", base.c_str(), error.c_str());
        failed++;
        continue;
      }
      std::string name = options.mode + " " + setup.name;
      if (options.mode == "run" || options.mode == "throughput") {
        run_test(name, [&]() { test_run(options, setup); });
      } else if (options.mode == "reset") {
        run_test(name, [&]() { test_reset(options, setup); });
      } else if (options.mode == "qchan") {
        run_test(name, [&]() { test_qchannel(options, setup); });
      } else if (options.mode == "lost") {
        run_test(name, [&]() { test_lost(options, setup); });
      } else if (options.mode == "delay") {
        run_test(name, [&]() { test_delay(options, setup); });
      } else if (options.mode == "rewrite") {
        run_test(name, [&]() { test_rewrite(options, setup, base); });
      } else {
        std::fprintf(stderr, "unknown mode %s\n%s", options.mode.c_str(), kUsage);
        return 2;
      }
    }
  }

  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
