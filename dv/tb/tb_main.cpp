// Top-level testbench

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstring>
#include <functional>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "mw_ref_model.h"
#include "tb_cover.h"
#include "tb_order.h"
#include "tb_run.h"
#include "tb_watch.h"

namespace {

const char *kUsage =
    "usage: Vmw_spmv_top [+case=<build/cases/name>]... [+mode=run|throughput|reset|regs|ecc_regs|qchan|lost|delay|rewrite|\n"
    "  enable|enable_fetch|order|\n"
    "  sleep|sleep_write|qidle|reset_idle|counters|cnt_regs|attr] [+sleep=0|1] [+bound=0|1] [+seed=N] [+timeout=CYCLES] [+latency=fixed|random] [+fixed=CYCLES] [+bp=0|1] [+dump=DIR]\n"
    "  [+slow_reader=CYCLES] [+record_delay=CYCLES] [+bresp_hold=CYCLES] [+aw_hold=CYCLES] [+w_hold=CYCLES]\n"
    "  [+run_timeout=CYCLES] [+grace=CYCLES]\n"
    "  [+target=PERCENT] [+reset_reads=BURSTS] [+rand_reset=0|1|2] [+issued_pairs=COUNT]\n";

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
    } else if (key == "aw_hold") {
      options.aw_hold = static_cast<unsigned>(std::stoul(value));
    } else if (key == "w_hold") {
      options.w_hold = static_cast<unsigned>(std::stoul(value));
    } else if (key == "run_timeout") {
      options.run_timeout = static_cast<uint32_t>(std::stoul(value));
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
    } else if (key == "sleep") {
      options.sleep = value != "0";
    } else if (key == "bound") {
      options.spec_bound = value != "0";
    } else if (key == "target") {
      options.target = std::stod(value);
    } else if (key == "issued_pairs") {
      // Read by the y buffer checker, which fails the run at its end on fewer back-to-back row tiles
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
  config.aw_hold = options.aw_hold;
  config.w_hold = options.w_hold;
  if (setup != nullptr && options.record_delay != 0) {
    config.slow_write_base = setup->cring_base;
    config.slow_write_bytes = static_cast<uint64_t>(setup->cring_size) * MW_RECORD_BYTES;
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
  uint32_t build = MW_BUILD(Sim::kLanes, Sim::kReadPorts, log2_of(Sim::kTileEntries));
  return {
      {MW_REG_ID, "ID", MW_ID_VALUE},           {MW_REG_BUILD, "BUILD", build},
      {MW_REG_CTRL, "CTRL", 0},                {MW_REG_STATUS, "STATUS", 0},
      {MW_REG_IRQ_STATUS, "IRQ_STATUS", 0},     {MW_REG_IRQ_ENABLE, "IRQ_ENABLE", 0},
      {MW_REG_DRING_BASE_LO, "DRING_BASE_LO", 0}, {MW_REG_DRING_BASE_HI, "DRING_BASE_HI", 0},
      {MW_REG_DRING_SIZE, "DRING_SIZE", 0},     {MW_REG_DRING_PROD, "DRING_PROD", 0},
      {MW_REG_DRING_CONS, "DRING_CONS", 0},     {MW_REG_CRING_BASE_LO, "CRING_BASE_LO", 0},
      {MW_REG_CRING_BASE_HI, "CRING_BASE_HI", 0}, {MW_REG_CRING_SIZE, "CRING_SIZE", 0},
      {MW_REG_CRING_WR, "CRING_WR", 0},         {MW_REG_CRING_RD, "CRING_RD", 0},
      {MW_REG_AXI_ATTR, "AXI_ATTR", MW_ATTR_RESET}, {MW_REG_TIMEOUT, "TIMEOUT", MW_TIMEOUT_RESET},
      {MW_REG_ECC_STATUS, "ECC_STATUS", 0},     {MW_REG_ECC_INJECT, "ECC_INJECT", 0},
      {MW_REG_ECC_ENTRY, "ECC_ENTRY", 0},
      {MW_REG_FATAL_TAG, "FATAL_TAG", 0},       {MW_REG_FATAL_STATUS, "FATAL_STATUS", 0},
      {MW_REG_CNT_JOBS, "CNT_JOBS", 0},         {MW_REG_CNT_NNZ_LO, "CNT_NNZ_LO", 0},
      {MW_REG_CNT_NNZ_HI, "CNT_NNZ_HI", 0},      {MW_REG_CNT_BUSY_LO, "CNT_BUSY_LO", 0},
      {MW_REG_CNT_BUSY_HI, "CNT_BUSY_HI", 0},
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


std::string dump_path(const Options &options, const CaseSetup &setup) {
  return options.dump_dir.empty() ? "" : options.dump_dir + "/" + setup.name + ".y.bin";
}

std::unique_ptr<Sim> fresh_sim(const Options &options, const CaseSetup *setup, uint32_t salt = 0) {
  std::unique_ptr<Sim> sim(new Sim(axi_config(options, setup), options.seed * 7919U + salt, options.rand_reset));
  if (setup != nullptr) sim->memory = setup->image;
  sim->hold_reset(8);
  sim->release_reset();
  return sim;
}

CaseSetup without_injections(const CaseSetup &setup);
void check_first_access(Sim &sim);

// Reset after a watchdog's fatal stop, then run every job of the case again with nothing held
void reset_after_stop(const Options &options, const CaseSetup &setup, Sim &sim) {
  // Drop the stopped run's hooks first, because the watch hook takes bready low in reset for a fault
  sim.cycle_hooks.clear();
  sim.note("asserting rst_n after the fatal stop with " + std::to_string(sim.axi.outstanding()) +
           " bursts outstanding");
  sim.hold_reset(5);
  sim.release_reset();
  check_first_access(sim);
  CaseSetup again = without_injections(setup);
  again.watch = WatchHold();
  sim.memory = again.image;
  sim.note("fresh run after the reset");
  CaseRun run(sim, again, options);
  if (options.sleep) run.set_ctrl_bits(MW_CTRL_SLEEP_EN);
  run.run_to_end();
}

// Plain run of a case
void test_run(const Options &options, const CaseSetup &setup) {
  auto sim = fresh_sim(options, &setup);
  CaseRun run(*sim, setup, options);
  WatchRun watch(*sim, setup, run);
  if (options.sleep) run.set_ctrl_bits(MW_CTRL_SLEEP_EN);
  run.run_to_end(dump_path(options, setup));
  watch.finish();
  if (setup.watch.reset) {
    reset_after_stop(options, setup, *sim);
    return;
  }

  if (options.mode == "throughput") {
    uint64_t cycles = run.irq_rise_cycle() - run.doorbell_cycle();
    uint64_t capacity = cycles * static_cast<uint64_t>(Sim::kLanes);

    // Print hundredths rounded down, so that a miss never reads as its target
    uint64_t hundredths = capacity == 0 ? 0 : setup.total_nnz() * 10000U / capacity;
    char text[200];
    std::snprintf(text, sizeof(text),
                  "throughput %s: %" PRIu64 " nonzeros in %" PRIu64 " cycles on %d lanes, %" PRIu64 ".%02" PRIu64
                  "%% of peak",
                  setup.name.c_str(), setup.total_nnz(), cycles, Sim::kLanes, hundredths / 100, hundredths % 100);
    std::string line = text;

    // Judge in whole numbers: 100 * nnz against target * cycles * lanes, the target in hundredths
    if (options.target > 0.0) {
      uint64_t target_hundredths = static_cast<uint64_t>(options.target * 100.0 + 0.5);
      bool met = capacity != 0 && setup.total_nnz() * 10000U >= target_hundredths * capacity;
      std::snprintf(text, sizeof(text), ", target %g%%: %s", options.target, met ? "met" : "MISS");
      line += text;
    }
    std::printf("%s\n", line.c_str());

    // Sum the lane cycle classes of the job from the engine's counters
    uint64_t busy = 0, nonzero = 0, stall_x = 0, stall_stream = 0, stall_y = 0;
    for (int lane = 0; lane < Sim::kLanes; lane++) {
      sim->write(MW_REG_CNT_LANE_SEL, static_cast<uint32_t>(lane));
      busy += sim->read(MW_REG_CNT_LANE_BUSY);
      nonzero += sim->read(MW_REG_CNT_LANE_NNZ);
      stall_x += sim->read(MW_REG_CNT_LANE_STALL_X);
      stall_stream += sim->read(MW_REG_CNT_LANE_STALL_STREAM);
      stall_y += sim->read(MW_REG_CNT_LANE_STALL_Y);
    }
    std::printf("THRU_CYCLES doorbell=%" PRIu64 " irq=%" PRIu64 "\n", run.doorbell_cycle(),
                run.irq_rise_cycle());
    std::printf("THRU_LANES busy=%" PRIu64 " nonzero=%" PRIu64 " x=%" PRIu64 " stream=%" PRIu64
                " y=%" PRIu64 "\n",
                busy, nonzero, stall_x, stall_stream, stall_y);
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
    sim->apb_start(false, MW_REG_ID);
    sim->wait_apb(16);
    const ApbTransfer &first = sim->apb_last();
    if (first.end_cycle != first.start_cycle + 1)
      sim->fail("first access after reset took " + std::to_string(first.end_cycle - first.start_cycle) +
                " cycles");
    if (first.rdata != MW_ID_VALUE || first.slverr) sim->fail("first access after reset read " + hex(first.rdata));
    check_reset_values(*sim);
    if (sim->irq() || sim->qdeny() || !sim->qaccept_n()) sim->fail("irq or Q-channel outputs not reset");

    // Run the case again on a clean image
    sim->memory = setup.image;
    sim->note("fresh run after reset");
    CaseRun run(*sim, setup, options);
    run.run_to_end();
    sim->hold_reset(4);
    sim->release_reset();
  }
}

struct RwRegister {
  uint32_t offset;
  const char *name;
  uint32_t mask;
};

// Register map of the header
struct MappedRegister {
  uint32_t offset;
  const char *name;
};

const MappedRegister kRegisterMap[] = {
    {MW_REG_ID, "ID"},
    {MW_REG_BUILD, "BUILD"},
    {MW_REG_CTRL, "CTRL"},
    {MW_REG_STATUS, "STATUS"},
    {MW_REG_IRQ_STATUS, "IRQ_STATUS"},
    {MW_REG_IRQ_ENABLE, "IRQ_ENABLE"},
    {MW_REG_DRING_BASE_LO, "DRING_BASE_LO"},
    {MW_REG_DRING_BASE_HI, "DRING_BASE_HI"},
    {MW_REG_DRING_SIZE, "DRING_SIZE"},
    {MW_REG_DRING_PROD, "DRING_PROD"},
    {MW_REG_DRING_CONS, "DRING_CONS"},
    {MW_REG_CRING_BASE_LO, "CRING_BASE_LO"},
    {MW_REG_CRING_BASE_HI, "CRING_BASE_HI"},
    {MW_REG_CRING_SIZE, "CRING_SIZE"},
    {MW_REG_CRING_WR, "CRING_WR"},
    {MW_REG_CRING_RD, "CRING_RD"},
    {MW_REG_AXI_ATTR, "AXI_ATTR"},
    {MW_REG_TIMEOUT, "TIMEOUT"},
    {MW_REG_ECC_STATUS, "ECC_STATUS"},
    {MW_REG_ECC_INJECT, "ECC_INJECT"},
    {MW_REG_FATAL_TAG, "FATAL_TAG"},
    {MW_REG_FATAL_STATUS, "FATAL_STATUS"},
    {MW_REG_ECC_ENTRY, "ECC_ENTRY"},
    {MW_REG_CNT_JOBS, "CNT_JOBS"},
    {MW_REG_CNT_NNZ_LO, "CNT_NNZ_LO"},
    {MW_REG_CNT_NNZ_HI, "CNT_NNZ_HI"},
    {MW_REG_CNT_BUSY_LO, "CNT_BUSY_LO"},
    {MW_REG_CNT_BUSY_HI, "CNT_BUSY_HI"},
    {MW_REG_CNT_RD_BYTES_LO, "CNT_RD_BYTES_LO"},
    {MW_REG_CNT_RD_BYTES_HI, "CNT_RD_BYTES_HI"},
    {MW_REG_CNT_WR_BYTES_LO, "CNT_WR_BYTES_LO"},
    {MW_REG_CNT_WR_BYTES_HI, "CNT_WR_BYTES_HI"},
    {MW_REG_CNT_ECC_CORR, "CNT_ECC_CORR"},
    {MW_REG_CNT_ECC_UNCORR, "CNT_ECC_UNCORR"},
    {MW_REG_CNT_LANE_SEL, "CNT_LANE_SEL"},
    {MW_REG_CNT_LANE_BUSY, "CNT_LANE_BUSY"},
    {MW_REG_CNT_LANE_NNZ, "CNT_LANE_NNZ"},
    {MW_REG_CNT_LANE_STALL_X, "CNT_LANE_STALL_X"},
    {MW_REG_CNT_LANE_STALL_STREAM, "CNT_LANE_STALL_STREAM"},
    {MW_REG_CNT_LANE_STALL_Y, "CNT_LANE_STALL_Y"},
};

// APB window and the fields of the RW registers
const uint32_t kApbBytes = 0x1000;
const uint32_t kAttrFields = MW_ATTR(~0U, ~0U, ~0U, ~0U, ~0U, ~0U);
const uint32_t kEccInjectFields = kEccInjectKinds | MW_INJ_BIT0(~0U) | MW_INJ_BIT1(~0U);

// Walk patterns through one RW register, then write one byte lane at a time
void walk_register(Sim &sim, const RwRegister &reg) {
  const uint32_t patterns[] = {0xFFFFFFFF, 0x00000000, 0xA5A5A5A5, 0x5A5A5A5A};
  uint32_t reset = sim.read(reg.offset);
  for (uint32_t pattern : patterns) {
    sim.write(reg.offset, pattern);
    uint32_t value = sim.read(reg.offset);
    if (value != (pattern & reg.mask))
      sim.fail(std::string(reg.name) + " wrote " + hex(pattern) + ", read " + hex(value) + ", expected " +
               hex(pattern & reg.mask) + " with every bit outside its fields zero");
  }

  sim.write(reg.offset, 0);
  for (int lane = 0; lane < 4; lane++) {
    sim.write(reg.offset, 0xFFFFFFFF, 1U << lane);
    uint32_t expected = (0xFFFFFFFFU >> (8 * (3 - lane))) & reg.mask;
    uint32_t value = sim.read(reg.offset);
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
      {MW_REG_IRQ_ENABLE, "IRQ_ENABLE", kIrqBits},
      {MW_REG_DRING_BASE_LO, "DRING_BASE_LO", MW_RING_BASE_LO_MASK},
      {MW_REG_DRING_BASE_HI, "DRING_BASE_HI", MW_RING_BASE_HI_MASK},
      {MW_REG_DRING_SIZE, "DRING_SIZE", MW_RING_INDEX_MASK},
      {MW_REG_CRING_BASE_LO, "CRING_BASE_LO", MW_RING_BASE_LO_MASK},
      {MW_REG_CRING_BASE_HI, "CRING_BASE_HI", MW_RING_BASE_HI_MASK},
      {MW_REG_CRING_SIZE, "CRING_SIZE", MW_RING_INDEX_MASK},
      {MW_REG_CRING_RD, "CRING_RD", MW_RING_INDEX_MASK},
      {MW_REG_DRING_PROD, "DRING_PROD", MW_RING_INDEX_MASK},
      {MW_REG_AXI_ATTR, "AXI_ATTR", kAttrFields},
      {MW_REG_TIMEOUT, "TIMEOUT", 0xFFFFFFFF},
      {MW_REG_ECC_ENTRY, "ECC_ENTRY", MW_ECC_ENTRY_MASK},
  };

  sim->note("checking RW bits and byte strobes");
  for (const auto &reg : rw) walk_register(*sim, reg);

  // CTRL: RESUME reads 0
  sim->write(MW_REG_CTRL, MW_CTRL_RESUME | MW_CTRL_SLEEP_EN);
  if (sim->read(MW_REG_CTRL) != MW_CTRL_SLEEP_EN) sim->fail("CTRL does not read back SLEEP_EN alone");
  sim->write(MW_REG_CTRL, 0);

  // W1C with nothing pending
  sim->write(MW_REG_IRQ_STATUS, 0xFFFFFFFF);
  sim->write(MW_REG_ECC_STATUS, 0xFFFFFFFF);
  if (sim->read(MW_REG_IRQ_STATUS) != 0 || sim->read(MW_REG_ECC_STATUS) != 0)
    sim->fail("W1C register set by a write of ones");

  // Ring registers ignore writes while enabled
  sim->note("checking ring registers while enabled");
  struct RingSetting {
    uint32_t offset;
    const char *name;
    uint32_t value;
  };
  const RingSetting rings[] = {
      {MW_REG_DRING_BASE_LO, "DRING_BASE_LO", 0x1000}, {MW_REG_DRING_BASE_HI, "DRING_BASE_HI", 0x12},
      {MW_REG_DRING_SIZE, "DRING_SIZE", 6},          {MW_REG_CRING_BASE_LO, "CRING_BASE_LO", 0x2000},
      {MW_REG_CRING_BASE_HI, "CRING_BASE_HI", 0x34},  {MW_REG_CRING_SIZE, "CRING_SIZE", 5},
  };
  for (const auto &ring : rings) sim->write(ring.offset, ring.value);
  sim->write(MW_REG_CTRL, MW_CTRL_ENABLE);
  for (const auto &ring : rings) sim->write(ring.offset, ~ring.value);
  for (const auto &ring : rings) {
    uint32_t value = sim->read(ring.offset);
    if (value != ring.value) sim->fail(std::string(ring.name) + " written while ENABLE is 1, reads " + hex(value));
  }
  sim->write(MW_REG_CTRL, 0);
  for (const auto &ring : rings) sim->write(ring.offset, 0);

  // Read-only registers ignore writes without an error
  sim->note("checking read-only and unmapped offsets");
  const uint32_t read_only[] = {MW_REG_ID,      MW_REG_BUILD,       MW_REG_STATUS,   MW_REG_DRING_CONS,
                                MW_REG_CRING_WR, MW_REG_FATAL_TAG,    MW_REG_FATAL_STATUS, MW_REG_CNT_JOBS,
                                MW_REG_CNT_NNZ_LO, MW_REG_CNT_NNZ_HI,   MW_REG_CNT_BUSY_LO, MW_REG_CNT_BUSY_HI};
  for (uint32_t offset : read_only) sim->write(offset, 0xFFFFFFFF);

  // Map exactly the header's offsets
  // Every other offset fails, reads zero and changes nothing.
  std::set<uint32_t> mapped;
  for (const auto &reg : kRegisterMap) {
    if (!mapped.insert(reg.offset).second) sim->fail(std::string(reg.name) + " shares its offset " + hex(reg.offset));
    sim->apb_start(false, reg.offset);
    sim->wait_apb();
    if (sim->apb_last().slverr) sim->fail(std::string(reg.name) + " at " + hex(reg.offset) + " is not mapped");
  }
  for (uint32_t offset = 0; offset < kApbBytes; offset += 4) {
    if (mapped.count(offset) != 0) continue;
    if (sim->read(offset, true) != 0) sim->fail("unmapped offset " + hex(offset) + " reads nonzero");
    sim->write(offset, 0xFFFFFFFF, 0xF, true);
  }
  check_reset_values(*sim);

  // Address bits 1:0 are ignored
  if (sim->read(MW_REG_ID | 3) != MW_ID_VALUE) sim->fail("paddr bits 1:0 not ignored");

  // Back-to-back transfers without idle cycles
  for (int i = 0; i < 8; i++) {
    sim->apb_start(true, MW_REG_TIMEOUT, 0x1000 + i);
    sim->wait_apb(4);
    if (sim->apb_last().end_cycle != sim->apb_last().start_cycle + 1) sim->fail("APB wait state");
  }
  if (sim->read(MW_REG_TIMEOUT) != 0x1007) sim->fail("TIMEOUT lost a back-to-back write");
}

// SECDED registers: reset values, fields, strobes and a W1C status with nothing pending
void test_ecc_registers(const Options &options) {
  auto sim = fresh_sim(options, nullptr);
  sim->note("checking ECC_ENTRY, ECC_INJECT and ECC_STATUS");
  if (sim->read(MW_REG_ECC_ENTRY) != 0) sim->fail("ECC_ENTRY does not reset to 0");
  if (sim->read(MW_REG_ECC_INJECT) != 0) sim->fail("ECC_INJECT does not reset to 0");
  if (sim->read(MW_REG_ECC_STATUS) != 0) sim->fail("ECC_STATUS does not reset to 0");
  walk_register(*sim, {MW_REG_ECC_ENTRY, "ECC_ENTRY", MW_ECC_ENTRY_MASK});
  walk_register(*sim, {MW_REG_ECC_INJECT, "ECC_INJECT", kEccInjectFields});
  sim->write(MW_REG_ECC_INJECT, 0);
  sim->write(MW_REG_ECC_STATUS, 0xFFFFFFFF);
  if (sim->read(MW_REG_ECC_STATUS) != 0) sim->fail("ECC_STATUS set by a write of ones");
}

// Idle cycles before a power test acts, well past the 32 cycles in which every enable must fall
const unsigned kGatedIdleCycles = 200;

// Wait for a Q-channel answer
bool wait_for(Sim &sim, const std::function<bool()> &condition, uint64_t limit) {
  for (uint64_t i = 0; i < limit; i++) {
    if (condition()) return true;
    sim.step();
  }
  return condition();
}

// Request quiescence during a job, expect a denial and withdraw the request
void deny_in_job(Sim &sim) {
  sim.set_qreq_n(false);
  if (!wait_for(sim, [&]() { return !sim.qaccept_n() || sim.qdeny(); }, 64))
    sim.fail("no Q-channel answer within 64 cycles during a job");
  if (!sim.qaccept_n()) sim.fail("request accepted during a job");
  sim.note("denied in mid-job");
  sim.steps(50);
  sim.set_qreq_n(true);
  if (!wait_for(sim, [&]() { return !sim.qdeny(); }, 64)) sim.fail("qdeny stays high");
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
    sim->apb_start(true, MW_REG_IRQ_ENABLE, MW_IRQ_DONE | MW_IRQ_FATAL);
    sim->steps(100);
    if (!sim->apb_busy()) sim->fail("APB write completed while the Q-channel was accepted");
    sim->set_qreq_n(true);
    sim->wait_apb(200);
    if (!wait_for(*sim, [&]() { return sim->qaccept_n(); }, 64)) sim->fail("qaccept_n stays low");
    if (sim->read(MW_REG_IRQ_ENABLE) != (MW_IRQ_DONE | MW_IRQ_FATAL)) sim->fail("write made while accepted was lost");
    if (sim->read(MW_REG_STATUS) & kStatusUnused) sim->fail("STATUS unused bits set after the exit");
  }

  {
    auto sim = fresh_sim(options, &setup, 1);
    sim->note("request during a job");
    CaseRun run(*sim, setup, options);
    run.start();
    if (!wait_for(*sim, [&]() { return sim->axi.read_bursts() >= 1 && sim->axi.outstanding() > 0; },
                  200000))
      sim->fail("job made no reads");
    deny_in_job(*sim);
    run.finish();
  }

  // Sweep the request around the doorbell write, early enough to cover the synchronizer
  for (int offset = -8; offset <= 4; offset++) {
    auto sim = fresh_sim(options, &setup, 10 + offset);
    sim->note("request " + std::to_string(offset) + " cycles from the doorbell access phase");
    CaseRun run(*sim, setup, options);
    run.program();
    run.stage();
    write_with_request(*sim, MW_REG_DRING_PROD, run.producer_index(), offset, "doorbell");
    run.doorbell_written();
    run.finish();
  }

  // Sweep the request around the resume write after an error
  bool resumes = false;
  for (size_t j = 0; j + 1 < setup.jobs.size(); j++) {
    if (setup.jobs[j].expect_status != MW_ST_OK) resumes = true;
  }
  if (!resumes) return;
  for (int offset = -8; offset <= 4; offset++) {
    auto sim = fresh_sim(options, &setup, 20 + offset);
    sim->note("request " + std::to_string(offset) + " cycles from the resume access phase");
    CaseRun run(*sim, setup, options);
    run.set_resume_request(offset);
    run.run_to_end();
  }
}

// Find the job whose injected read error the recovery tests reuse
size_t read_error_job(const CaseSetup &setup, uint64_t *addr = nullptr) {
  for (size_t j = 0; j < setup.jobs.size(); j++) {
    for (const auto &injection : setup.jobs[j].inject) {
      if (injection.write || injection.early_last) continue;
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
  sim.apb_start(false, MW_REG_ID);
  sim.wait_apb(16);
  const ApbTransfer &first = sim.apb_last();
  if (first.end_cycle != first.start_cycle + 1)
    sim.fail("first access after reset took " + std::to_string(first.end_cycle - first.start_cycle) + " cycles");
  if (first.rdata != MW_ID_VALUE || first.slverr) sim.fail("first access after reset read " + hex(first.rdata));
  check_reset_values(sim);
  if (sim.irq() || sim.qdeny() || !sim.qaccept_n()) sim.fail("irq or Q-channel outputs not reset");
}

// Lost read response: the watchdog fails the job, the drain never ends and the engine stops
void test_lost(const Options &options, const CaseSetup &setup) {
  uint64_t addr = 0;
  size_t index = read_error_job(setup, &addr);
  CaseSetup lost = without_injections(setup);
  const JobInfo &job = lost.jobs[index];
  uint64_t slot = lost.cring_base + (index % lost.cring_size) * MW_RECORD_BYTES;
  auto sim = fresh_sim(options, &lost);
  sim->write(MW_REG_TIMEOUT, options.timeout);
  sim->axi.set_stall(addr);

  {
    CaseRun run(*sim, lost, options);
    run.expect_fatal();
    sim->note("dropping the read burst at " + hex(addr) + " of job " +
              std::to_string(index) + ", TIMEOUT " + std::to_string(options.timeout));
    run.run_to_end();
    if (!sim->axi.stall_taken()) sim->fail("the read burst to drop was never issued");
    if (!run.fatal_seen()) sim->fail("no fatal stop");
    sim->note("fatal stop at cycle " + std::to_string(sim->cycle()));

    // Fatal state and interrupt
    if (run.records_read() != index)
      sim->fail(std::to_string(run.records_read()) + " records before the fatal stop, expected " +
                std::to_string(index));
    if (!run.fatal_irq_pin()) sim->fail("irq low while IRQ_STATUS.FATAL is set and enabled");
    uint32_t status = sim->read(MW_REG_STATUS);
    uint32_t tag = sim->read(MW_REG_FATAL_TAG);
    uint32_t fatal_status = sim->read(MW_REG_FATAL_STATUS);
    if (!(status & MW_STATUS_FATAL)) sim->fail("STATUS.FATAL clear after the fatal stop (STATUS " + hex(status) + ")");
    if (tag != job.tag) sim->fail("FATAL_TAG " + hex(tag) + ", expected " + hex(job.tag));
    if (fatal_status != MW_ST_TIMEOUT)
      sim->fail("FATAL_STATUS " + hex(fatal_status) + ", expected " + hex(MW_ST_TIMEOUT));

    // Expect the stop TIMEOUT cycles into a drain that begins TIMEOUT cycles after the job's last data beat
    // The late limit adds the work the job can do without the bus, as the completion bound counts it.
    uint64_t fatal_cycle = run.irq_rise_cycle();
    uint64_t earliest = run.monitor().last_data_beat() + 2ULL * options.timeout;
    uint64_t latest = sim->axi.last_handshake() + 2ULL * options.timeout + kBoundPerTile +
                      kBoundPerProduct * job.busiest_lane_nnz() + kBoundPerRow * job.m + kIrqCycles;
    sim->note("irq of the fatal stop at cycle " + std::to_string(fatal_cycle) + ", " +
              std::to_string(fatal_cycle - run.monitor().last_data_beat()) + " cycles after the last data beat");
    if (fatal_cycle + 2 < earliest)
      sim->fail("fatal stop at cycle " + std::to_string(fatal_cycle) + ", less than twice TIMEOUT after the last data "
                "beat at cycle " + std::to_string(run.monitor().last_data_beat()));
    if (fatal_cycle > latest)
      sim->fail("fatal stop at cycle " + std::to_string(fatal_cycle) + ", later than twice TIMEOUT after the last "
                "AXI handshake at cycle " + std::to_string(sim->axi.last_handshake()) + " and the job's own work");

    // Nothing more is written, least of all the job's record
    uint64_t y_before = run.monitor().y_bursts();
    sim->steps(3ULL * options.timeout);
    if (run.monitor().y_bursts() != y_before) sim->fail("y written after the fatal stop");
    if (run.monitor().records_issued() != index || run.monitor().trace(index).record_issued)
      sim->fail("record written for the job that stopped the engine");
    for (unsigned i = 0; i < MW_RECORD_BYTES; i++) {
      if (sim->memory.read(slot + i) != lost.image.read(slot + i))
        sim->fail("completion slot " + hex(slot) + " changed after the fatal stop");
    }
    if ((sim->read(MW_REG_CRING_WR) & MW_RING_INDEX_MASK) != index % lost.cring_size) sim->fail("CRING_WR moved past the stopped job");
    if (!(sim->read(MW_REG_STATUS) & MW_STATUS_FATAL)) sim->fail("STATUS.FATAL cleared without a reset");
  }

  // Reset the engine and the memory model together
  sim->note("reset with " + std::to_string(sim->axi.outstanding()) + " bursts outstanding");
  sim->axi.clear_stall();
  sim->hold_reset(5);
  sim->release_reset();
  check_first_access(*sim);
  if (sim->read(MW_REG_FATAL_TAG) != 0 || sim->read(MW_REG_FATAL_STATUS) != 0) sim->fail("fatal registers not reset");

  // Run the case again on a clean image
  sim->note("fresh run after reset");
  sim->memory = lost.image;
  CaseRun run(*sim, lost, options);
  run.run_to_end();
}

// Delayed read response: the job fails with TIMEOUT, its drain ends when the data arrive
void test_delay(const Options &options, const CaseSetup &setup) {
  uint64_t addr = 0;
  size_t index = read_error_job(setup, &addr);
  CaseSetup delayed = without_injections(setup);
  delayed.jobs[index].expect_status = MW_ST_TIMEOUT;
  auto sim = fresh_sim(options, &delayed);
  sim->write(MW_REG_TIMEOUT, options.timeout);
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
    uint32_t status = sim->read(MW_REG_STATUS);
    if (status != last_status) sim->note("STATUS " + hex(status));
    last_status = status;
    if (status & MW_STATUS_FATAL)
      sim->fail("fatal stop while the read was held since cycle " + std::to_string(sim->axi.stall_ready_cycle()) +
                ", last AXI handshake at cycle " + std::to_string(sim->axi.last_handshake()) + " (FATAL_STATUS " +
                hex(sim->read(MW_REG_FATAL_STATUS)) + ")");
    halted = (status & MW_STATUS_HALTED) != 0;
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

// Descriptor of one job rewritten with a new tag, a doubled alpha and y moved to free memory 8 MiB up
struct RewrittenJob {
  CaseSetup setup;
  size_t index = 0;
  uint64_t entry = 0;
  uint64_t old_y = 0;
  uint64_t new_y = 0;
  uint64_t y_span = 0;
  uint8_t descriptor[MW_DESC_BYTES] = {};
};

// Expect the rewritten job's tag, y and nonzeros from the reference model run on the packed image
RewrittenJob rewrite_job(const CaseSetup &setup, size_t index, const std::string &base) {
  RewrittenJob rewrite;
  rewrite.setup = setup;
  rewrite.index = index;
  JobInfo &job = rewrite.setup.jobs[index];
  rewrite.entry = setup.dring_base + (index % setup.dring_size) * MW_DESC_BYTES;
  rewrite.old_y = job.y_addr;
  rewrite.y_span = (job.y_bytes() + kBeatBytes - 1) / kBeatBytes * kBeatBytes;

  // Move y to a free part of the job's own region, double alpha and change the tag
  rewrite.new_y = rewrite.old_y + 0x800000;
  for (uint64_t i = 0; i < rewrite.y_span; i++) {
    if (setup.image.read(rewrite.new_y + i) != 0) throw TestFailure{"no free room for y at " + hex(rewrite.new_y)};
  }
  for (const auto &other : setup.jobs) {
    if (rewrite.new_y < other.y_addr + other.y_bytes() && rewrite.new_y + rewrite.y_span > other.y_addr)
      throw TestFailure{"new y region overlaps the y of another job"};
  }
  uint8_t *descriptor = rewrite.descriptor;
  for (unsigned i = 0; i < MW_DESC_BYTES; i++) descriptor[i] = setup.image.read(job.desc_addr + i);
  uint32_t new_tag = job.tag ^ 0x5A000000U;
  uint64_t alpha = 0;
  std::memcpy(&alpha, descriptor + MW_DESC_ALPHA, 8);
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
  std::memcpy(descriptor + MW_DESC_TAG, &new_tag, 4);
  std::memcpy(descriptor + MW_DESC_ALPHA, &alpha, 8);
  std::memcpy(descriptor + MW_DESC_Y_ADDR, &rewrite.new_y, 8);

  // Model the rewritten job on the packed image with old y copied to the new region
  MwMem model;
  std::string error;
  if (!model.load_img(base + ".img", &error)) throw TestFailure{"reference model cannot load the image: " + error};
  std::vector<uint8_t> y_old(rewrite.y_span);
  model.read(rewrite.old_y, y_old.data(), rewrite.y_span);
  model.write(rewrite.new_y, y_old.data(), rewrite.y_span);
  model.write(job.desc_addr, descriptor, MW_DESC_BYTES);
  MwJobResult result = mw_ref_run_job(model, job.desc_addr, Sim::kLanes, Sim::kTileEntries);
  if (result.status != MW_ST_OK)
    throw TestFailure{"reference model fails the rewritten job with status " + std::to_string(result.status)};
  job.tag = new_tag;
  job.y_addr = rewrite.new_y;
  job.nnz = result.nnz;
  job.expected_y.resize(job.y_bytes());
  model.read(rewrite.new_y, job.expected_y.data(), job.expected_y.size());
  return rewrite;
}

// Copy y_old to the new region, then write the descriptor into its ring entry
void apply_rewrite(Sim &sim, const RewrittenJob &rewrite) {
  const JobInfo &job = rewrite.setup.jobs[rewrite.index];
  sim.note("rewriting descriptor " + std::to_string(rewrite.index) + ": tag " + hex(job.tag) + ", y " +
           hex(rewrite.new_y) + ", alpha doubled");
  for (uint64_t i = 0; i < rewrite.y_span; i++) sim.memory.write(rewrite.new_y + i, sim.memory.read(rewrite.old_y + i));
  for (unsigned i = 0; i < MW_DESC_BYTES; i++) sim.memory.write(rewrite.entry + i, rewrite.descriptor[i]);
}

// The old y region is left as packed
void check_old_y(Sim &sim, const CaseSetup &setup, const RewrittenJob &rewrite) {
  for (uint64_t i = 0; i < rewrite.y_span; i++) {
    if (sim.memory.read(rewrite.old_y + i) != setup.image.read(rewrite.old_y + i))
      sim.fail("old y region of job " + std::to_string(rewrite.index) + " written at " + hex(rewrite.old_y + i));
  }
}

// Rewrite the descriptor after a failed job while the ring is halted, then resume
void test_rewrite(const Options &options, const CaseSetup &setup, const std::string &base) {
  size_t failing = read_error_job(setup);
  size_t index = failing + 1;
  if (index >= setup.jobs.size()) throw TestFailure{setup.name + " has no job after the failing one"};
  RewrittenJob rewrite = rewrite_job(setup, index, base);

  auto sim = fresh_sim(options, &rewrite.setup);
  CaseRun run(*sim, rewrite.setup, options);
  bool done = false;
  run.set_before_resume([&]() {
    if (done) return;
    done = true;
    uint32_t consumer = sim->read(MW_REG_DRING_CONS) & MW_RING_INDEX_MASK;
    if (consumer != index % setup.dring_size)
      sim->fail("halted with DRING_CONS " + std::to_string(consumer) + ", expected " +
                std::to_string(index % setup.dring_size));
    apply_rewrite(*sim, rewrite);
  });
  run.run_to_end();
  if (!done) sim->fail("the ring never halted for the rewrite");
  check_old_y(*sim, setup, rewrite);
}

// Cycles that ENABLE stays clear after the record of the running job, with no read of the held job
const uint64_t kDisabledCycles = 2000;

// Least distance from the ENABLE write to the running job's last y burst address, which hands the
// datapath to the next job. A descriptor offered to the datapath as the write takes effect still
// starts, so the write is kept well away from that offer.
const uint64_t kHandOffMargin = 1000;

// Cycles from the acceptance of a descriptor read held in flight to the ENABLE write, and from that
// write to the release of its data
const uint64_t kFetchHold = 100;

// Cycles after a descriptor's last beat before ENABLE is cleared, for its validation
const uint64_t kValidateCycles = 64;

// Clear ENABLE while job 0 runs and job 1's descriptor has been fetched, or while its read is in flight,
// then rewrite that descriptor and set ENABLE again
void test_enable(const Options &options, const CaseSetup &setup, const std::string &base, bool in_flight) {
  const size_t held = 1;
  const size_t beats = MW_DESC_BYTES / kBeatBytes;
  if (setup.jobs.size() < 3) throw TestFailure{setup.name + " needs a job after the one whose descriptor is held"};
  RewrittenJob rewrite = rewrite_job(setup, held, base);
  const std::string name = "descriptor " + std::to_string(held);

  auto sim = fresh_sim(options, &rewrite.setup);
  CaseRun run(*sim, rewrite.setup, options);
  EnableProbe probe(*sim, rewrite.setup, held);
  if (in_flight) sim->axi.set_hold(HoldKind::kReadData, probe.entry(), 0);
  run.start();

  // Wait until the descriptor is fetched, or its read accepted with the data held
  if (in_flight) {
    if (!wait_for(*sim, [&]() { return sim->axi.hold().taken; }, 200000))
      sim->fail(name + " at " + hex(probe.entry()) + " was never read");
    sim->note(name + " read accepted at cycle " + std::to_string(sim->axi.hold().taken_cycle) + ", its data held");
    sim->steps(kFetchHold);
  } else {
    if (!wait_for(*sim, [&]() { return probe.entry_beats().size() >= beats; }, 200000))
      sim->fail(name + " at " + hex(probe.entry()) + " was never read to its last beat");
    sim->note(name + " read by cycle " + std::to_string(probe.entry_beats().back()));
    sim->steps(kValidateCycles);
  }
  uint32_t consumer = sim->read(MW_REG_DRING_CONS) & MW_RING_INDEX_MASK;
  if (consumer != held)
    sim->fail("DRING_CONS reads " + std::to_string(consumer) + " before ENABLE is cleared, expected " +
              std::to_string(held) + " with job 0 running");
  sim->write(MW_REG_CTRL, run.ctrl_bits());
  uint64_t cleared = sim->apb_last().end_cycle;
  sim->note("ENABLE cleared at cycle " + std::to_string(cleared));
  if (in_flight && !probe.entry_beats().empty())
    sim->fail(name + " returned data before ENABLE was cleared, so its read was not in flight");

  // Let the read in flight complete
  if (in_flight) {
    sim->steps(kFetchHold);
    sim->axi.release_hold(sim->cycle());
    if (!wait_for(*sim, [&]() { return sim->axi.hold().done; }, 20000))
      sim->fail(name + "'s read in flight did not complete within 20000 cycles of its release");
    if (probe.entry_beats().size() < beats)
      sim->fail(name + "'s read in flight returned " + std::to_string(probe.entry_beats().size()) + " beats");
    sim->note(name + "'s read in flight completed at cycle " + std::to_string(sim->axi.hold().done_cycle));
  }

  // With job 0's record read, wait with ENABLE clear, then rewrite the descriptor and set ENABLE
  uint64_t enabled = 0;
  run.set_after_record([&](size_t index, int) {
    if (index + 1 != held || enabled != 0) return;
    sim->note("job 0's record read with ENABLE clear, waiting " + std::to_string(kDisabledCycles) + " cycles");
    sim->steps(kDisabledCycles);
    for (const auto &rise : probe.ring_rises(cleared + 2, sim->cycle()))
      sim->fail("descriptor read while ENABLE is clear: " + EnableProbe::describe(rise));
    for (const auto &rise : probe.job_rises(0, sim->cycle()))
      sim->fail("read of job " + std::to_string(held) + " before ENABLE is set again: " + EnableProbe::describe(rise));
    uint32_t now = sim->read(MW_REG_DRING_CONS) & MW_RING_INDEX_MASK;
    if (now != held)
      sim->fail("DRING_CONS reads " + std::to_string(now) + " with ENABLE clear, expected " + std::to_string(held));
    apply_rewrite(*sim, rewrite);
    sim->write(MW_REG_CTRL, MW_CTRL_ENABLE | run.ctrl_bits());
    enabled = sim->apb_last().end_cycle;
    sim->note("ENABLE set at cycle " + std::to_string(enabled));
  });
  run.finish();
  if (enabled == 0) sim->fail("job 0's record never came");

  // The entry is read again, and the held job reads nothing before that read
  uint64_t again = 0;
  for (uint64_t cycle : probe.entry_reads()) {
    if (again == 0 && cycle > enabled) again = cycle;
  }
  if (again == 0) sim->fail(name + " at " + hex(probe.entry()) + " was not read again after ENABLE was set");
  sim->note(name + " read again at cycle " + std::to_string(again));
  for (const auto &rise : probe.job_rises(0, again))
    sim->fail("read of job " + std::to_string(held) + " before its descriptor was read again: " +
              EnableProbe::describe(rise));
  check_old_y(*sim, setup, rewrite);

  // Keep the clear away from the hand-off to the held job
  if (probe.hand_off() < cleared + kHandOffMargin)
    sim->fail("job 0's last y burst address was presented at cycle " + std::to_string(probe.hand_off()) +
              ", less than " + std::to_string(kHandOffMargin) + " cycles after ENABLE was cleared at cycle " +
              std::to_string(cleared) + ", so the case does not keep the clear away from the hand-off");
  sim->note("job 0's last y burst address presented at cycle " + std::to_string(probe.hand_off()) + ", " +
            std::to_string(probe.hand_off() - cleared) + " cycles after ENABLE was cleared");
}

// Hold the AW of a job's last y burst and run the case, with the next job's first read judged against it
void test_order(const Options &options, const CaseSetup &setup) {
  auto sim = fresh_sim(options, &setup);
  CaseRun run(*sim, setup, options);
  WatchRun watch(*sim, setup, run);
  OrderProbe order(*sim, setup, run);
  run.run_to_end(dump_path(options, setup));
  watch.finish();
  order.finish();
}

// Run a case twice, with SLEEP_EN set and then clear, each against the reference model
void test_sleep(const Options &options, const CaseSetup &setup) {
  auto sim = fresh_sim(options, &setup);
  {
    sim->note("run with CTRL.SLEEP_EN set");
    CaseRun run(*sim, setup, options);
    run.set_ctrl_bits(MW_CTRL_SLEEP_EN);
    run.run_to_end(dump_path(options, setup));
  }

  // Disable the ring so that programming it again starts from index 0
  sim->write(MW_REG_CTRL, 0);
  sim->memory = setup.image;
  sim->note("run with CTRL.SLEEP_EN clear");
  CaseRun run(*sim, setup, options);
  run.run_to_end();
}

// Wait for the engine to finish every transaction and clear STATUS.BUSY
void wait_engine_idle(Sim &sim, const std::string &where) {
  uint64_t start = sim.cycle();
  while ((sim.read(MW_REG_STATUS) & MW_STATUS_BUSY) || sim.axi.outstanding() != 0) {
    if (sim.cycle() - start > 5000)
      sim.fail("engine not idle 5000 cycles " + where + " (" + std::to_string(sim.axi.outstanding()) +
               " bursts outstanding)");
  }
}

// Request quiescence once every unit has had time to gate its clock, hold it, then withdraw it
void accept_when_idle(Sim &sim, unsigned idle_cycles) {
  wait_engine_idle(sim, "after the last record");
  sim.note("idle for " + std::to_string(idle_cycles) + " cycles before the request");
  sim.steps(idle_cycles);
  if (sim.qactive()) sim.fail("qactive high with no work pending and no APB access");
  uint64_t reads = sim.axi.read_bursts();
  sim.set_qreq_n(false);
  if (!wait_for(sim, [&]() { return !sim.qaccept_n() || sim.qdeny(); }, 64))
    sim.fail("no Q-channel answer within 64 cycles of a request while idle and gated");
  if (sim.qdeny()) sim.fail("request denied while idle and gated");
  sim.note("accepted");

  // An access while accepted waits for the exit
  sim.steps(200);
  sim.apb_start(true, MW_REG_IRQ_ENABLE, kIrqBits);
  sim.steps(100);
  if (!sim.apb_busy()) sim.fail("APB write completed while the Q-channel was accepted");
  if (sim.axi.read_bursts() != reads) sim.fail("reads issued while accepted");
  sim.set_qreq_n(true);
  sim.wait_apb(200);
  if (!wait_for(sim, [&]() { return sim.qaccept_n(); }, 64)) sim.fail("qaccept_n stays low after qreq_n rose");
  if (sim.read(MW_REG_STATUS) & kStatusUnused) sim.fail("STATUS unused bits set after the exit");
  sim.note("released");
}

// Q-channel after the unit clocks have gated, a job after the exit, and a request during that job
void test_qchannel_idle(const Options &options, const CaseSetup &setup) {
  auto sim = fresh_sim(options, &setup);
  {
    CaseRun run(*sim, setup, options);
    run.set_ctrl_bits(MW_CTRL_SLEEP_EN);
    run.run_to_end();
  }
  accept_when_idle(*sim, kGatedIdleCycles);

  // Run again after the exit, with a request in mid-job that must be denied
  sim->write(MW_REG_CTRL, 0);
  sim->memory = setup.image;
  {
    sim->note("run after the exit, request during the job");
    CaseRun run(*sim, setup, options);
    run.set_ctrl_bits(MW_CTRL_SLEEP_EN);
    uint64_t reads_before = sim->axi.read_bursts();
    run.start();
    if (!wait_for(*sim, [&]() { return sim->axi.read_bursts() >= reads_before + 8 && sim->axi.outstanding() > 0; },
                  200000))
      sim->fail("job made no stream reads");
    deny_in_job(*sim);
    run.finish();
  }
  accept_when_idle(*sim, kGatedIdleCycles);
}

// Reset while idle and gated, then in mid-traffic, each followed by a first-cycle access and a full run
void test_reset_idle(const Options &options, const CaseSetup &setup) {
  auto sim = fresh_sim(options, &setup);
  {
    CaseRun run(*sim, setup, options);
    run.set_ctrl_bits(MW_CTRL_SLEEP_EN);
    run.run_to_end();
  }
  wait_engine_idle(*sim, "after the last record");
  sim->steps(kGatedIdleCycles);
  sim->note("asserting rst_n while idle and gated");
  sim->hold_reset(5);
  sim->release_reset();
  check_first_access(*sim);

  sim->memory = setup.image;
  {
    sim->note("run after the idle reset, then reset once " + std::to_string(options.reset_reads) +
              " read bursts are in flight");
    CaseRun run(*sim, setup, options);
    run.set_ctrl_bits(MW_CTRL_SLEEP_EN);
    uint64_t reads_before = sim->axi.read_bursts();
    run.start();
    if (!wait_for(*sim,
                  [&]() {
                    return sim->axi.read_bursts() >= reads_before + options.reset_reads && sim->axi.outstanding() > 0;
                  },
                  500000))
      sim->fail("no reads in flight to reset during");
  }
  sim->note("asserting rst_n with " + std::to_string(sim->axi.outstanding()) + " bursts outstanding");
  sim->hold_reset(5);
  sim->release_reset();
  check_first_access(*sim);

  sim->memory = setup.image;
  sim->note("fresh run after the reset in mid-traffic");
  CaseRun run(*sim, setup, options);
  run.set_ctrl_bits(MW_CTRL_SLEEP_EN);
  run.run_to_end();
}

// Write ECC_ENTRY a few times, which opens the x and y buffers' clocks for some cycles each
void open_buffer_clocks(Sim &sim) {
  for (uint32_t entry = 1; entry <= 4; entry++) {
    sim.write(MW_REG_ECC_ENTRY, entry * 0x111);
    sim.steps(16);
  }
  sim.write(MW_REG_ECC_ENTRY, 0);
  sim.steps(16);
}

// Set SLEEP_EN before the first job and in mid-job, clock the buffers, then run with it set
// A write of SLEEP_EN takes effect at the next job start only. The ECC_ENTRY writes clock both
// buffers while the register is set and the value sampled at the last start is clear, and the
// bank sleep checker fails the run if a macro sleeps then.
void test_sleep_write(const Options &options, const CaseSetup &setup) {
  auto sim = fresh_sim(options, &setup);
  sim->steps(kGatedIdleCycles);
  sim->note("setting CTRL.SLEEP_EN before the first job, then writing ECC_ENTRY");
  sim->write(MW_REG_CTRL, MW_CTRL_SLEEP_EN);
  open_buffer_clocks(*sim);

  {
    sim->note("run with CTRL.SLEEP_EN clear at the start and set in mid-job");
    CaseRun run(*sim, setup, options);
    uint64_t reads_before = sim->axi.read_bursts();
    run.start();
    if (!wait_for(*sim, [&]() { return sim->axi.read_bursts() >= reads_before + 8; }, 200000))
      sim->fail("job made no stream reads");
    sim->write(MW_REG_CTRL, MW_CTRL_ENABLE | MW_CTRL_SLEEP_EN);
    run.set_ctrl_bits(MW_CTRL_SLEEP_EN);
    run.finish();
  }

  // Write ECC_ENTRY between jobs once every gate has closed
  wait_engine_idle(*sim, "after the last record");
  sim->steps(kGatedIdleCycles);
  sim->note("writing ECC_ENTRY between jobs, CTRL.SLEEP_EN set since the job started");
  open_buffer_clocks(*sim);

  sim->write(MW_REG_CTRL, 0);
  sim->memory = setup.image;
  sim->note("run with CTRL.SLEEP_EN set");
  CaseRun run(*sim, setup, options);
  run.set_ctrl_bits(MW_CTRL_SLEEP_EN);
  run.run_to_end(dump_path(options, setup));
}

// Counters
struct LaneCounters {
  uint32_t busy = 0;
  uint32_t nnz = 0;
  uint32_t stall_x = 0;
  uint32_t stall_stream = 0;
  uint32_t stall_y = 0;
};

struct CounterSnapshot {
  uint64_t cycle = 0;
  uint64_t read_beats = 0;
  uint64_t write_beats = 0;
  uint32_t jobs = 0;
  uint64_t nnz = 0;
  uint64_t busy = 0;
  uint64_t read_bytes = 0;
  uint64_t write_bytes = 0;
  uint32_t ecc_corrected = 0;
  uint32_t ecc_uncorrectable = 0;
  uint32_t ecc_status = 0;
  std::vector<LaneCounters> lanes;
};

// Read a 64-bit counter, low half first
uint64_t read_pair(Sim &sim, uint32_t low) {
  uint64_t value = sim.read(low);
  return value | (static_cast<uint64_t>(sim.read(low + 4)) << 32);
}

LaneCounters read_lane(Sim &sim, uint32_t select) {
  sim.write(MW_REG_CNT_LANE_SEL, select);
  LaneCounters lane;
  lane.busy = sim.read(MW_REG_CNT_LANE_BUSY);
  lane.nnz = sim.read(MW_REG_CNT_LANE_NNZ);
  lane.stall_x = sim.read(MW_REG_CNT_LANE_STALL_X);
  lane.stall_stream = sim.read(MW_REG_CNT_LANE_STALL_STREAM);
  lane.stall_y = sim.read(MW_REG_CNT_LANE_STALL_Y);
  return lane;
}

CounterSnapshot snapshot(Sim &sim) {
  CounterSnapshot counters;
  counters.cycle = sim.cycle();
  counters.read_beats = sim.axi.read_beats();
  counters.write_beats = sim.axi.write_beats();
  counters.jobs = sim.read(MW_REG_CNT_JOBS);
  counters.nnz = read_pair(sim, MW_REG_CNT_NNZ_LO);
  counters.busy = read_pair(sim, MW_REG_CNT_BUSY_LO);
  counters.read_bytes = read_pair(sim, MW_REG_CNT_RD_BYTES_LO);
  counters.write_bytes = read_pair(sim, MW_REG_CNT_WR_BYTES_LO);
  counters.ecc_corrected = sim.read(MW_REG_CNT_ECC_CORR);
  counters.ecc_uncorrectable = sim.read(MW_REG_CNT_ECC_UNCORR);
  counters.ecc_status = sim.read(MW_REG_ECC_STATUS);
  for (int lane = 0; lane < Sim::kLanes; lane++) counters.lanes.push_back(read_lane(sim, lane));
  if (sim.axi.read_beats() != counters.read_beats || sim.axi.write_beats() != counters.write_beats)
    sim.fail("AXI beats while the counters were read from an idle engine");
  return counters;
}

std::string compare_text(const std::string &what, uint64_t got, uint64_t expected) {
  return what + " " + std::to_string(got) + ", expected " + std::to_string(expected);
}

// Every counter reads zero after CTRL.CNT_CLEAR or a reset
void check_cleared(Sim &sim, const CounterSnapshot &counters, const std::string &when) {
  const std::pair<const char *, uint64_t> totals[] = {
      {"CNT_JOBS", counters.jobs},
      {"CNT_NNZ", counters.nnz},
      {"CNT_BUSY", counters.busy},
      {"CNT_RD_BYTES", counters.read_bytes},
      {"CNT_WR_BYTES", counters.write_bytes},
      {"CNT_ECC_CORR", counters.ecc_corrected},
      {"CNT_ECC_UNCORR", counters.ecc_uncorrectable},
  };
  for (const auto &total : totals) {
    if (total.second != 0) sim.fail(std::string(total.first) + " reads " + std::to_string(total.second) + " " + when);
  }
  for (int lane = 0; lane < Sim::kLanes; lane++) {
    const LaneCounters &value = counters.lanes[lane];
    if (value.busy || value.nnz || value.stall_x || value.stall_stream || value.stall_y)
      sim.fail("lane " + std::to_string(lane) + " counters not zero " + when);
  }
}

// Compare the counters of one job with the memory model's beats and the packer's dealing
void check_job_counters(Sim &sim, const JobInfo &job, const std::string &name, int status,
                        const CounterSnapshot &before, const CounterSnapshot &after) {
  uint64_t read_beats = after.read_beats - before.read_beats;
  uint64_t write_beats = after.write_beats - before.write_beats;
  uint64_t read_bytes = after.read_bytes - before.read_bytes;
  uint64_t write_bytes = after.write_bytes - before.write_bytes;
  uint64_t busy = after.busy - before.busy;
  uint32_t corrected = after.ecc_corrected - before.ecc_corrected;
  uint32_t uncorrectable = after.ecc_uncorrectable - before.ecc_uncorrectable;
  uint32_t status_count = MW_ECC_STAT_COUNT(after.ecc_status) - MW_ECC_STAT_COUNT(before.ecc_status);
  sim.note(name + ": " + std::to_string(read_beats) + " R beats, " + std::to_string(write_beats) +
           " W beats, CNT_BUSY " + std::to_string(busy) + ", CNT_ECC_CORR " + std::to_string(corrected) +
           ", CNT_ECC_UNCORR " + std::to_string(uncorrectable));

  if (read_bytes != 32 * read_beats) sim.fail(name + ": " + compare_text("CNT_RD_BYTES counts", read_bytes, 32 * read_beats));
  if (write_bytes != 32 * write_beats)
    sim.fail(name + ": " + compare_text("CNT_WR_BYTES counts", write_bytes, 32 * write_beats));
  if (after.jobs - before.jobs != 1) sim.fail(name + ": " + compare_text("CNT_JOBS counts", after.jobs - before.jobs, 1));
  if (busy > after.cycle - before.cycle)
    sim.fail(name + ": CNT_BUSY counts " + std::to_string(busy) + " cycles in a window of " +
             std::to_string(after.cycle - before.cycle));

  // SECDED counts
  uint32_t corrected_low = job.ecc.present ? job.ecc.corrected_min : 0;
  uint32_t corrected_high = job.ecc.present ? job.ecc.corrected_max : 0;
  uint32_t uncorrectable_low = job.ecc.present && job.ecc.uncorrectable ? 1 : 0;
  uint32_t uncorrectable_high = job.ecc.present && job.ecc.uncorrectable ? std::max<uint32_t>(1, job.ecc.reads) : 0;
  if (corrected < corrected_low || corrected > corrected_high)
    sim.fail(name + ": CNT_ECC_CORR counts " + std::to_string(corrected) + ", expected " +
             std::to_string(corrected_low) + " to " + std::to_string(corrected_high));
  if (corrected != status_count)
    sim.fail(name + ": " + compare_text("CNT_ECC_CORR counts", corrected, status_count) + " as ECC_STATUS[15:0] does");
  if (uncorrectable < uncorrectable_low || uncorrectable > uncorrectable_high)
    sim.fail(name + ": CNT_ECC_UNCORR counts " + std::to_string(uncorrectable) + ", expected " +
             std::to_string(uncorrectable_low) + " to " + std::to_string(uncorrectable_high));

  // Lane counters
  uint64_t lane_total = 0;
  for (int lane = 0; lane < Sim::kLanes; lane++) {
    const LaneCounters &first = before.lanes[lane];
    const LaneCounters &last = after.lanes[lane];
    uint32_t lane_busy = last.busy - first.busy;
    uint32_t lane_nnz = last.nnz - first.nnz;
    uint32_t classes = lane_nnz + (last.stall_x - first.stall_x) + (last.stall_stream - first.stall_stream) +
                       (last.stall_y - first.stall_y);
    std::string lane_name = name + ": lane " + std::to_string(lane);
    if (lane_busy != classes)
      sim.fail(lane_name + " CNT_LANE_BUSY " + std::to_string(lane_busy) + " differs from the sum of its classes " +
               std::to_string(classes) + " (nnz " + std::to_string(lane_nnz) + ", x " +
               std::to_string(last.stall_x - first.stall_x) + ", stream " +
               std::to_string(last.stall_stream - first.stall_stream) + ", y " +
               std::to_string(last.stall_y - first.stall_y) + ")");
    if (lane_busy > busy)
      sim.fail(lane_name + " CNT_LANE_BUSY " + std::to_string(lane_busy) + " exceeds CNT_BUSY " + std::to_string(busy));
    if (status == MW_ST_OK && lane < static_cast<int>(job.lane_nnz.size()) && lane_nnz != job.lane_nnz[lane])
      sim.fail(lane_name + " " + compare_text("CNT_LANE_NNZ counts", lane_nnz, job.lane_nnz[lane]) +
               " nonzeros dealt to it");
    lane_total += lane_nnz;
  }
  if (status == MW_ST_OK) {
    if (job.lane_nnz.size() != static_cast<size_t>(Sim::kLanes)) sim.fail(name + ": the case file gives no lane_nnz");
    if (after.nnz - before.nnz != job.nnz) sim.fail(name + ": " + compare_text("CNT_NNZ counts", after.nnz - before.nnz, job.nnz));
    if (lane_total != job.nnz) sim.fail(name + ": " + compare_text("lane nonzero counters add up to", lane_total, job.nnz));
  }
}

// Lane selects at or above LANES read zero from every lane counter
void check_unused_selects(Sim &sim) {
  if (Sim::kLanes >= 16) {
    sim.note("every CNT_LANE_SEL value selects a lane in this build");
    return;
  }
  for (uint32_t select : {static_cast<uint32_t>(Sim::kLanes), static_cast<uint32_t>(Sim::kLanes + 1), 15U}) {
    LaneCounters lane = read_lane(sim, select);
    if ((sim.read(MW_REG_CNT_LANE_SEL) & MW_CNT_LANE_SEL_MASK) != select) sim.fail("CNT_LANE_SEL does not read back " + std::to_string(select));
    if (lane.busy || lane.nnz || lane.stall_x || lane.stall_stream || lane.stall_y)
      sim.fail("CNT_LANE_SEL " + std::to_string(select) + " reads nonzero lane counters");
  }
}

// Counters around every job, run one at a time, with a clear before the last job
void test_counters(const Options &options, const CaseSetup &setup) {
  auto sim = fresh_sim(options, &setup);
  CaseRun run(*sim, setup, options);
  CounterSnapshot before;
  CounterSnapshot after;
  bool have_after = false;
  bool selects_checked = false;

  // 64-bit pairs read during the jobs never decrease and never run ahead of the bus
  uint64_t last_busy = 0;
  uint64_t last_read_bytes = 0;
  uint64_t last_write_bytes = 0;
  uint64_t samples = 0;
  run.set_sampler(
      [&]() {
        uint64_t busy = read_pair(*sim, MW_REG_CNT_BUSY_LO);
        uint64_t read_bytes = read_pair(*sim, MW_REG_CNT_RD_BYTES_LO);
        uint64_t write_bytes = read_pair(*sim, MW_REG_CNT_WR_BYTES_LO);
        if (busy < last_busy || read_bytes < last_read_bytes || write_bytes < last_write_bytes)
          sim->fail("a 64-bit counter read low half first went down (CNT_BUSY " + std::to_string(busy) +
                    ", CNT_RD_BYTES " + std::to_string(read_bytes) + ", CNT_WR_BYTES " + std::to_string(write_bytes) + ")");
        if (read_bytes > 32 * (sim->axi.read_beats() - before.read_beats) + before.read_bytes ||
            write_bytes > 32 * (sim->axi.write_beats() - before.write_beats) + before.write_bytes)
          sim->fail("byte counters ahead of the beats on the bus");
        last_busy = busy;
        last_read_bytes = read_bytes;
        last_write_bytes = write_bytes;
        samples++;
      },
      701);

  run.set_one_at_a_time(true);
  run.set_before_post([&](size_t index) {
    wait_engine_idle(*sim, "before job " + std::to_string(index));
    before = snapshot(*sim);
    if (have_after) {
      bool moved = before.jobs != after.jobs || before.nnz != after.nnz || before.busy != after.busy ||
                   before.read_bytes != after.read_bytes || before.write_bytes != after.write_bytes ||
                   before.ecc_corrected != after.ecc_corrected || before.ecc_uncorrectable != after.ecc_uncorrectable;
      for (int lane = 0; lane < Sim::kLanes; lane++) {
        moved = moved || before.lanes[lane].busy != after.lanes[lane].busy || before.lanes[lane].nnz != after.lanes[lane].nnz;
      }
      if (moved) sim->fail("counters moved while the engine was idle before job " + std::to_string(index));
    }

    // Clear before the last job, so that its counts are also checked from zero
    if (index + 1 == setup.jobs.size() && index > 0) {
      sim->note("writing CTRL.CNT_CLEAR before job " + std::to_string(index));
      sim->write(MW_REG_CTRL, MW_CTRL_ENABLE | run.ctrl_bits() | MW_CTRL_CNT_CLEAR);
      uint32_t ctrl = sim->read(MW_REG_CTRL);
      if (ctrl != (MW_CTRL_ENABLE | run.ctrl_bits())) sim->fail("CTRL reads " + hex(ctrl) + " after CNT_CLEAR");
      before = snapshot(*sim);
      check_cleared(*sim, before, "after CNT_CLEAR");
      run.counters_cleared();
    }
    last_busy = before.busy;
    last_read_bytes = before.read_bytes;
    last_write_bytes = before.write_bytes;
  });
  run.set_after_record([&](size_t index, int status) {
    wait_engine_idle(*sim, "after job " + std::to_string(index));
    after = snapshot(*sim);
    have_after = true;
    check_job_counters(*sim, setup.jobs[index], setup.name + " job " + std::to_string(index), status, before, after);
    if (!selects_checked) {
      check_unused_selects(*sim);
      selects_checked = true;
    }
  });

  run.run_to_end(dump_path(options, setup));
  sim->note(std::to_string(samples) + " counter samples during the jobs");

  // Counters restart from zero after a reset
  wait_engine_idle(*sim, "after the last job");
  sim->note("asserting rst_n after the last job");
  sim->hold_reset(5);
  sim->release_reset();
  check_cleared(*sim, snapshot(*sim), "after reset");
}

// Counter registers: reset values, the lane select field, read-only counters and CNT_CLEAR
void test_counter_registers(const Options &options) {
  auto sim = fresh_sim(options, nullptr);
  sim->note("checking counter reset values");
  if (sim->read(MW_REG_CNT_LANE_SEL) != 0) sim->fail("CNT_LANE_SEL does not reset to 0");
  CounterSnapshot counters = snapshot(*sim);
  check_cleared(*sim, counters, "after reset");

  sim->note("checking CNT_LANE_SEL bits and byte strobes");
  walk_register(*sim, {MW_REG_CNT_LANE_SEL, "CNT_LANE_SEL", MW_CNT_LANE_SEL_MASK});
  sim->write(MW_REG_CNT_LANE_SEL, 0xFFFFFFFF);
  if (sim->read(MW_REG_CNT_LANE_SEL) != MW_CNT_LANE_SEL_MASK) sim->fail("CNT_LANE_SEL keeps bits outside its field");
  check_unused_selects(*sim);
  sim->write(MW_REG_CNT_LANE_SEL, 0);

  sim->note("checking that counters ignore writes");
  const uint32_t read_only[] = {MW_REG_CNT_RD_BYTES_LO, MW_REG_CNT_RD_BYTES_HI, MW_REG_CNT_WR_BYTES_LO, MW_REG_CNT_WR_BYTES_HI,
                                MW_REG_CNT_ECC_CORR,   MW_REG_CNT_ECC_UNCORR, MW_REG_CNT_LANE_BUSY,  MW_REG_CNT_LANE_NNZ,
                                MW_REG_CNT_LANE_STALL_X, MW_REG_CNT_LANE_STALL_STREAM, MW_REG_CNT_LANE_STALL_Y};
  for (uint32_t offset : read_only) {
    sim->write(offset, 0xFFFFFFFF);
    if (sim->read(offset) != 0) sim->fail("counter at " + hex(offset) + " took a write");
  }

  sim->note("checking CTRL.CNT_CLEAR");
  sim->write(MW_REG_CTRL, MW_CTRL_CNT_CLEAR | MW_CTRL_SLEEP_EN);
  if (sim->read(MW_REG_CTRL) != MW_CTRL_SLEEP_EN) sim->fail("CTRL does not read back SLEEP_EN alone after CNT_CLEAR");
  sim->write(MW_REG_CTRL, 0);

  // The offsets past the lane counters stay unmapped
  for (uint32_t offset : {MW_REG_CNT_LANE_STALL_Y + 4, 0x0FCU}) {
    if (sim->read(offset, true) != 0) sim->fail("unmapped offset " + hex(offset) + " reads nonzero");
  }
}

// AXI_ATTR race: an address waits with ready low, and an AXI_ATTR write has its access phase in the one
// cycle with ready high, in which the next burst is loaded behind the accepted one
struct AttrRace {
  std::string name;
  int port;
  uint32_t value;
};

// Cycles the held address waits, so that the next burst is ready behind it
const uint64_t kAttrHoldCycles = 100;

// Bursts a read port takes before it is held
const uint64_t kAttrReadsBefore = 16;

const AxiAddress &gated_address(const Sim &sim, int port) {
  return port == AxiMemory::kGateWrite ? sim.write_out.aw : sim.read_out[port].ar;
}

void race_attr(const Options &options, const CaseSetup &setup, const AttrRace &race, uint32_t salt) {
  auto sim = fresh_sim(options, &setup, salt);
  bool read = race.port != AxiMemory::kGateWrite;
  uint32_t fields = read ? MW_ATTR(~0U, 0, ~0U, 0, ~0U, 0) : MW_ATTR(0, ~0U, 0, ~0U, 0, ~0U);
  uint32_t old_value = sim->read(MW_REG_AXI_ATTR);
  CaseRun run(*sim, setup, options);

  // Let a read port carry stream bursts before holding it
  // A read port held from the start can have its streams held behind the job's first x load, and then
  // nothing is loaded behind the held burst.
  run.start();
  if (read && !wait_for(*sim, [&]() { return sim->axi.read_bursts(race.port) >= kAttrReadsBefore; }, 200000))
    sim->fail("fewer than " + std::to_string(kAttrReadsBefore) + " bursts on " + race.name + " within 200000 cycles");

  // Hold the next address of the channel, from the cycle after the last one taken
  sim->axi.gate_address(race.port);
  sim->step();
  if (!wait_for(*sim, [&]() { return gated_address(*sim, race.port).valid; }, 200000))
    sim->fail("no " + race.name + " address within 200000 cycles");
  const AxiAddress waiting = gated_address(*sim, race.port);
  if (!read && !setup.jobs[0].y_contains(waiting.addr))
    sim->fail("the first AW at " + hex(waiting.addr) + " is not a y burst of job 0");
  sim->note(race.name + " at " + hex(waiting.addr) + " held with ready low");
  sim->steps(kAttrHoldCycles);

  // Raise ready in the access phase of the AXI_ATTR write only
  sim->note("writing AXI_ATTR " + hex(race.value) + " over " + hex(old_value));
  sim->apb_start(true, MW_REG_AXI_ATTR, race.value);
  sim->step();
  uint64_t access = sim->cycle();
  sim->axi.open_gate_once();
  sim->step();
  if (!sim->apb_last().done || sim->apb_last().end_cycle != access)
    sim->fail("the AXI_ATTR write did not complete in cycle " + std::to_string(access));
  if (!gated_address(*sim, race.port).valid || !gated_address(*sim, race.port).same_payload(waiting))
    sim->fail("the held " + race.name + " address changed before cycle " + std::to_string(access));

  // Judge the burst presented in the next cycle
  sim->step();
  const AxiAddress next = gated_address(*sim, race.port);
  if (!next.valid)
    sim->fail("no " + race.name + " address in cycle " + std::to_string(access + 1) + ", so no burst was loaded in the "
              "access phase");
  if (!read && !setup.jobs[0].y_contains(next.addr))
    sim->fail("the AW at " + hex(next.addr) + " in cycle " + std::to_string(access + 1) + " is not a y burst of job 0");
  uint32_t issued = read ? MW_ATTR(next.cache, 0, next.prot, 0, next.qos, 0)
                         : MW_ATTR(0, next.cache, 0, next.prot, 0, next.qos);
  const char *carried = issued == (old_value & fields) ? "old" : issued == (race.value & fields) ? "new" : nullptr;
  if (carried == nullptr)
    sim->fail(race.name + " at " + hex(next.addr) + " in cycle " + std::to_string(access + 1) + " carries " +
              hex(issued) + ", neither the old nor the new AXI_ATTR");
  sim->note(race.name + " at " + hex(next.addr) + " in cycle " + std::to_string(access + 1) + " carries the " + carried +
            " attributes");
  sim->axi.ungate_address();

  run.finish();
  run.write_dump(dump_path(options, setup));
  uint32_t now = sim->read(MW_REG_AXI_ATTR);
  if (now != race.value) sim->fail("AXI_ATTR reads " + hex(now) + " after the run, expected " + hex(race.value));

  // Every port must have carried bursts that only the new value allows
  std::string counts = "AW " + std::to_string(sim->axi.writes_after_attr());
  if (sim->axi.writes_after_attr() == 0) sim->fail("no AW after the AXI_ATTR write to check");
  for (int p = 0; p < Sim::kReadPorts; p++) {
    counts += ", AR port " + std::to_string(p) + " " + std::to_string(sim->axi.reads_after_attr(p));
    if (sim->axi.reads_after_attr(p) == 0) sim->fail("no AR on port " + std::to_string(p) + " after the AXI_ATTR write to check");
  }
  sim->note("bursts checked against the new AXI_ATTR: " + counts);
}

// Race an AXI_ATTR write with an accepted y write burst, then with an accepted read burst of the last port
void test_attr(const Options &options, const CaseSetup &setup) {
  if (setup.jobs.size() < 2) throw TestFailure{setup.name + " needs a second job to read after the races"};
  const AttrRace races[] = {
      {"AW", AxiMemory::kGateWrite, MW_ATTR(0x9, 0xA, 0x5, 0x6, 0xC, 0xD)},
      {"AR port " + std::to_string(Sim::kReadPorts - 1), Sim::kReadPorts - 1, MW_ATTR(0xE, 0x7, 0x3, 0x2, 0x6, 0x9)},
  };
  uint32_t salt = 30;
  for (const auto &race : races) race_attr(options, setup, race, salt++);
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  Sim::set_command_line(argc, argv);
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
  } else if (options.mode == "cnt_regs") {
    run_test("counter registers", [&]() { test_counter_registers(options); });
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
      cover_case(setup);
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
      } else if (options.mode == "enable" || options.mode == "enable_fetch") {
        run_test(name, [&]() { test_enable(options, setup, base, options.mode == "enable_fetch"); });
      } else if (options.mode == "order") {
        run_test(name, [&]() { test_order(options, setup); });
      } else if (options.mode == "sleep") {
        run_test(name, [&]() { test_sleep(options, setup); });
      } else if (options.mode == "sleep_write") {
        run_test(name, [&]() { test_sleep_write(options, setup); });
      } else if (options.mode == "qidle") {
        run_test(name, [&]() { test_qchannel_idle(options, setup); });
      } else if (options.mode == "reset_idle") {
        run_test(name, [&]() { test_reset_idle(options, setup); });
      } else if (options.mode == "counters") {
        run_test(name, [&]() { test_counters(options, setup); });
      } else if (options.mode == "attr") {
        run_test(name, [&]() { test_attr(options, setup); });
      } else {
        std::fprintf(stderr, "unknown mode %s\n%s", options.mode.c_str(), kUsage);
        return 2;
      }
    }
  }

  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
