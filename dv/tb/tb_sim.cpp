// Top-level simulation and APB driver

#include "tb_sim.h"

#include "tb_cover.h"

#include <cstdio>
#include <sstream>

Sim::Sim(const AxiConfig &axi_config, uint32_t seed, int rand_reset)
    : axi(kReadPorts, memory, axi_config, seed),
      context_(new VerilatedContext),
      read_out(kReadPorts) {
  context_->fatalOnError(false);
  if (arg_values_ != nullptr) context_->commandArgs(arg_count_, arg_values_);
  context_->randReset(rand_reset);
  context_->randSeed(static_cast<int>(seed & 0x7FFFFFFF));
  top_.reset(new Vmw_spmv_top(context_.get(), "top"));
  axi.events().on_error = [this](const std::string &message) { fail(message); };

  top_->clk = 0;
  top_->rst_n = 0;
  top_->test_en = 0;
  top_->qreq_n = 1;
  top_->eval();
}

Sim::~Sim() {
  top_->final();
  cover_write_rtl(*context_);
}

void Sim::note(const std::string &message) {
  std::printf("  [%8llu] %s\n", static_cast<unsigned long long>(cycle_), message.c_str());
  std::fflush(stdout);
}

void Sim::fail(const std::string &message) {
  std::printf("  [%8llu] FAIL %s\n", static_cast<unsigned long long>(cycle_), message.c_str());
  std::fflush(stdout);
  throw TestFailure{message};
}

// Drive inputs for the coming cycle
void Sim::drive_inputs() {
  // Show a held transfer's valid to the memory model before it drives ready, which AXI lets it see
  if (rst_n_ && axi.wants_preview()) {
    sample_outputs();
    axi.preview(read_out, write_out, cycle_);
  }
  axi.drive(read_in_, write_in_, !rst_n_, cycle_);

  for (int p = 0; p < kReadPorts; p++) {
    const AxiReadPortIn &in = read_in_[p];
    set_field(top_->m_axi_rd_arready, p, 1, in.arready);
    set_field(top_->m_axi_rd_rvalid, p, 1, in.rvalid);
    set_field(top_->m_axi_rd_rresp, 2 * p, 2, in.rresp);
    set_field(top_->m_axi_rd_rlast, p, 1, in.rlast);
    set_field(top_->m_axi_rd_rid, 4 * p, 4, 0);
    set_bytes(top_->m_axi_rd_rdata, kBeatBytes * p, in.rdata, kBeatBytes);
  }
  top_->m_axi_wr_awready = write_in_.awready;
  top_->m_axi_wr_wready = write_in_.wready;
  top_->m_axi_wr_bvalid = write_in_.bvalid;
  top_->m_axi_wr_bresp = write_in_.bresp;
  top_->m_axi_wr_bid = 0;

  // APB
  bool active = apb_state_ != kApbIdle;
  const ApbTransfer &apb = apb_queued_active_ ? apb_queued_.transfer : apb_current_;
  top_->s_apb_psel = active;
  top_->s_apb_penable = apb_state_ == kApbAccess;
  top_->s_apb_pwrite = active && apb.write;
  top_->s_apb_paddr = active ? apb.addr : 0;
  top_->s_apb_pwdata = active && apb.write ? apb.wdata : 0;
  top_->s_apb_pstrb = active && apb.write ? apb.strb : 0;
  top_->s_apb_pprot = apb_prot_;

  top_->rst_n = rst_n_;
  top_->test_en = 0;
  top_->qreq_n = qreq_n_;
}

// Sample outputs before the clock edge
void Sim::sample_outputs() {
  for (int p = 0; p < kReadPorts; p++) {
    AxiReadPortOut &out = read_out[p];
    out.ar.valid = get_field(top_->m_axi_rd_arvalid, p, 1);
    out.ar.addr = get_field(top_->m_axi_rd_araddr, 48 * p, 48);
    out.ar.len = get_field(top_->m_axi_rd_arlen, 8 * p, 8);
    out.ar.size = get_field(top_->m_axi_rd_arsize, 3 * p, 3);
    out.ar.burst = get_field(top_->m_axi_rd_arburst, 2 * p, 2);
    out.ar.id = get_field(top_->m_axi_rd_arid, 4 * p, 4);
    out.ar.cache = get_field(top_->m_axi_rd_arcache, 4 * p, 4);
    out.ar.prot = get_field(top_->m_axi_rd_arprot, 3 * p, 3);
    out.ar.lock = get_field(top_->m_axi_rd_arlock, p, 1);
    out.ar.qos = get_field(top_->m_axi_rd_arqos, 4 * p, 4);
    out.rready = get_field(top_->m_axi_rd_rready, p, 1);
  }
  AxiAddress &aw = write_out.aw;
  aw.valid = top_->m_axi_wr_awvalid;
  aw.addr = top_->m_axi_wr_awaddr;
  aw.len = top_->m_axi_wr_awlen;
  aw.size = top_->m_axi_wr_awsize;
  aw.burst = top_->m_axi_wr_awburst;
  aw.id = top_->m_axi_wr_awid;
  aw.cache = top_->m_axi_wr_awcache;
  aw.prot = top_->m_axi_wr_awprot;
  aw.lock = top_->m_axi_wr_awlock;
  aw.qos = top_->m_axi_wr_awqos;
  write_out.w.valid = top_->m_axi_wr_wvalid;
  get_bytes(top_->m_axi_wr_wdata, 0, write_out.w.data, kBeatBytes);
  write_out.w.strb = top_->m_axi_wr_wstrb;
  write_out.w.last = top_->m_axi_wr_wlast;
  write_out.bready = top_->m_axi_wr_bready;
}

void Sim::step() {
  drive_inputs();
  top_->clk = 0;
  top_->eval();
  context_->timeInc(1);
  sample_outputs();
  if (!rst_n_) axi.reset();

  // Check port rules that hold on every cycle, from the first clock edge on
  std::ostringstream where;
  where << "cycle " << cycle_;
  if (cycle_ == 0) {
    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    cycle_++;
    return;
  }
  if (!rst_n_ && top_->s_apb_pready) fail("pready high in reset, " + where.str());
  if (top_->s_apb_psel && !top_->qactive) fail("qactive low while psel is high, " + where.str());
  if (rst_n_ && !top_->qaccept_n) {
    bool any_valid = write_out.aw.valid || write_out.w.valid;
    for (const auto &port : read_out) any_valid = any_valid || port.ar.valid;
    if (any_valid) fail("AXI valid high while the Q-channel is accepted, " + where.str());
    if (top_->s_apb_pready && apb_state_ == kApbAccess)
      fail("pready high while the Q-channel is accepted, " + where.str());
  }
  if (!top_->qaccept_n && top_->qdeny) fail("qaccept_n low and qdeny high together, " + where.str());

  // Q-channel handshake: an answer changes only in the phase that the request of the cycle before allows
  if (rst_n_ && previous_valid_) {
    bool accept = !top_->qaccept_n;
    bool request = !previous_qreq_n_;
    if (accept && !previous_accept_ && !request) fail("qaccept_n fell with no request, " + where.str());
    if (!accept && previous_accept_ && request) fail("qaccept_n rose while qreq_n is low, " + where.str());
    if (top_->qdeny && !previous_deny_ && !request) fail("qdeny rose with no request, " + where.str());
    if (!top_->qdeny && previous_deny_ && request) fail("qdeny fell while qreq_n is low, " + where.str());
  }
  previous_accept_ = !top_->qaccept_n;
  previous_deny_ = top_->qdeny;
  previous_qreq_n_ = qreq_n_;
  previous_valid_ = rst_n_;

  axi.sample(read_out, write_out, !rst_n_, cycle_);
  cover_step(cycle_, rst_n_, qreq_n_, !top_->qaccept_n, top_->qdeny, axi.outstanding() > 0);

  // Complete the APB access phase
  bool apb_done = false;
  if (apb_state_ == kApbAccess && top_->s_apb_pready && rst_n_) {
    ApbTransfer &done = apb_queued_active_ ? apb_queued_.transfer : apb_current_;
    done.rdata = top_->s_apb_prdata;
    done.slverr = top_->s_apb_pslverr;
    done.done = true;
    done.end_cycle = cycle_;
    apb_done = true;
    if (done.write) cover_apb_write(done.addr, done.wdata, cycle_);

    // Follow IRQ_ENABLE for the record interrupt check
    if (done.write && !done.slverr && (done.addr & ~3U) == MW_REG_IRQ_ENABLE) {
      for (int lane = 0; lane < 4; lane++) {
        uint32_t mask = 0xFFU << (8 * lane);
        if ((done.strb >> lane) & 1U) irq_enable_ = (irq_enable_ & ~mask) | (done.wdata & mask);
      }
      irq_enable_ &= kIrqBits;
    }
    if (done.write && !done.slverr && (done.addr & ~3U) == MW_REG_AXI_ATTR)
      axi.note_attr_write(done.wdata, done.strb, cycle_);
    if (apb_queued_active_ && apb_queued_.done) apb_queued_.done(done);
  }

  for (auto &hook : cycle_hooks) hook();

  top_->clk = 1;
  top_->eval();
  context_->timeInc(1);
  if (context_->gotError()) {
    context_->gotError(false);
    fail("assertion failed in the RTL, " + where.str());
  }

  // Advance the APB phases
  if (apb_state_ == kApbSetup) {
    apb_state_ = kApbAccess;
  } else if (apb_done) {
    apb_state_ = kApbIdle;
    apb_queued_active_ = false;
  }
  if (apb_state_ == kApbIdle && rst_n_ && !apb_queue_.empty()) start_queued();
  cycle_++;
}

void Sim::start_queued() {
  apb_queued_ = apb_queue_.front();
  apb_queue_.pop_front();
  apb_queued_.transfer.start_cycle = cycle_;
  apb_queued_active_ = true;
  apb_state_ = kApbSetup;
}

uint64_t Sim::apb_queue(bool write, uint32_t addr, uint32_t wdata,
                        const std::function<void(const ApbTransfer &)> &done) {
  QueuedTransfer queued;
  queued.transfer.write = write;
  queued.transfer.addr = addr;
  queued.transfer.wdata = wdata;
  queued.done = done;
  queued.number = ++apb_queued_count_;
  apb_queue_.push_back(queued);
  return queued.number;
}

// Keep a queued transfer that is on the bus, so that its phases complete, but drop its callback
void Sim::apb_drop_queue() {
  apb_queue_.clear();
  apb_queued_.done = nullptr;
}

void Sim::steps(uint64_t count) {
  for (uint64_t i = 0; i < count; i++) step();
}

void Sim::hold_reset(unsigned cycles) {
  rst_n_ = false;
  irq_enable_ = 0;
  apb_state_ = kApbIdle;
  apb_queue_.clear();
  apb_queued_active_ = false;
  apb_queued_.done = nullptr;
  steps(cycles);
}

void Sim::apb_start(bool write, uint32_t addr, uint32_t wdata, uint32_t strb) {
  uint64_t queued_since = cycle_;
  while (apb_queued_active_ || (apb_state_ == kApbIdle && rst_n_ && !apb_queue_.empty())) {
    if (cycle_ - queued_since > 20000) fail("queued APB transfers got no pready in 20000 cycles");
    if (apb_state_ == kApbIdle) start_queued();
    step();
  }
  apb_current_ = ApbTransfer();
  apb_current_.write = write;
  apb_current_.addr = addr;
  apb_current_.wdata = wdata;
  apb_current_.strb = strb;
  apb_current_.start_cycle = cycle_;
  apb_prot_ = static_cast<uint32_t>((cycle_ * 5) & 7);
  apb_state_ = kApbSetup;
}

void Sim::wait_apb(uint64_t limit) {
  uint64_t start = cycle_;
  while (apb_state_ != kApbIdle) {
    if (cycle_ - start > limit) {
      std::ostringstream message;
      message << "APB " << (apb_current_.write ? "write" : "read") << " of 0x" << std::hex
              << apb_current_.addr << std::dec << " got no pready in " << limit << " cycles";
      fail(message.str());
    }
    step();
  }
}

uint32_t Sim::read(uint32_t addr, bool expect_error) {
  apb_start(false, addr);
  wait_apb();
  if (apb_current_.slverr != expect_error) {
    std::ostringstream message;
    message << "APB read of 0x" << std::hex << addr << std::dec << " pslverr " << apb_current_.slverr
            << ", expected " << expect_error;
    fail(message.str());
  }
  return apb_current_.rdata;
}

void Sim::write(uint32_t addr, uint32_t data, uint32_t strb, bool expect_error) {
  apb_start(true, addr, data, strb);
  wait_apb();
  if (apb_current_.slverr != expect_error) {
    std::ostringstream message;
    message << "APB write of 0x" << std::hex << addr << std::dec << " pslverr "
            << apb_current_.slverr << ", expected " << expect_error;
    fail(message.str());
  }
}
