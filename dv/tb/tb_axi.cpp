// AXI4 memory model

#include "tb_axi.h"

#include <algorithm>
#include <cstring>
#include <sstream>

#include "tb_cover.h"

AxiMemory::AxiMemory(int read_ports, SparseMemory &memory, const AxiConfig &config, uint32_t seed)
    : read_ports_(read_ports), memory_(memory), config_(config), random_(seed), ports_(read_ports) {}

unsigned AxiMemory::latency() {
  if (!config_.random_latency) return config_.fixed_latency;
  std::uniform_int_distribution<unsigned> draw(config_.min_latency, config_.max_latency);
  return draw(random_);
}

bool AxiMemory::chance(unsigned percent) {
  std::uniform_int_distribution<unsigned> draw(0, 99);
  return draw(random_) < percent;
}

void AxiMemory::fail(const std::string &message) {
  if (events_.on_error) events_.on_error(message);
}

void AxiMemory::reset() {
  for (auto &port : ports_) {
    port.bursts.clear();
    port.drive = AxiReadPortIn();
    port.ar_waiting = false;
    port.presenting = false;
    port.early_last = false;
    port.ar_fired = false;
    port.last_ar = AxiAddress();
    port.after_attr = 0;
  }
  attr_writes_.clear();
  writes_after_attr_ = 0;
  write_addresses_.clear();
  write_beats_.clear();
  write_responses_.clear();
  write_drive_ = AxiWritePortIn();
  aw_waiting_ = false;
  aw_fired_ = false;
  last_aw_ = AxiAddress();
  w_waiting_ = false;
  last_w_ = AxiWriteBeat();
  b_presenting_ = false;
  hold_ = TransferHold();
  hold_ar_block_ = false;
  hold_aw_block_ = false;

  // Return injections that never reached the engine
  for (auto &injection : injections_) {
    if (injection.used && injection.fired_cycle == 0) injection.used = false;
  }
}

void AxiMemory::set_stall(uint64_t addr) {
  stall_addr_ = addr;
  stall_armed_ = true;
  stall_taken_ = false;
  stall_ready_cycle_ = 0;
}

void AxiMemory::release_stall() {
  for (auto &port : ports_) {
    for (auto &burst : port.bursts) burst.stalled = false;
  }
}

void AxiMemory::release_held_beat(int port) {
  if (!ports_[port].bursts.empty() && ports_[port].bursts.front().held) ports_[port].bursts.front().held_beat++;
}

void AxiMemory::set_hold(HoldKind kind, uint64_t addr, unsigned skip) {
  hold_ = TransferHold();
  hold_.kind = kind;
  hold_.addr = addr;
  hold_.skip = skip;
  hold_seen_ = 0;
  hold_response_marked_ = false;
  hold_ar_block_ = false;
  hold_aw_block_ = false;
}

void AxiMemory::release_hold(uint64_t cycle) {
  if (hold_.released) return;
  hold_.released = true;
  hold_.release_cycle = cycle;
}

bool AxiMemory::covers_hold(const AxiAddress &address) const {
  uint64_t first = address.addr & ~static_cast<uint64_t>(kBeatBytes - 1);
  uint64_t end = first + static_cast<uint64_t>(address.len + 1) * kBeatBytes;
  return hold_.addr >= first && hold_.addr < end;
}

void AxiMemory::note_rise(const char *channel, int port, const AxiAddress &address, uint64_t cycle) {
  last_valid_rise_ = cycle;
  rise_channel_ = channel;
  rise_port_ = port;
  rise_address_ = address;
}

std::string AxiMemory::last_valid_rise_what() const {
  std::ostringstream what;
  what << rise_channel_ << " port " << rise_port_ << " addr 0x" << std::hex << rise_address_.addr << std::dec
       << " len " << rise_address_.len;
  return what.str();
}

// Pick the held address or data transfer as its valid appears, before ready is driven for it
void AxiMemory::preview(const std::vector<AxiReadPortOut> &read_out, const AxiWritePortOut &write_out,
                        uint64_t cycle) {
  if (hold_.taken || hold_seen_ != hold_.skip) return;
  if (hold_.kind == HoldKind::kReadAddress) {
    for (int p = 0; p < read_ports_; p++) {
      const AxiAddress &ar = read_out[p].ar;
      if (!ar.valid || !covers_hold(ar)) continue;
      bool waiting = ports_[p].ar_waiting && ar.same_payload(ports_[p].last_ar);
      hold_.taken = true;
      hold_.port = p;
      hold_.burst_addr = ar.addr;
      hold_.burst_len = ar.len;
      hold_.valid_cycle = waiting ? ports_[p].ar_valid_since : cycle;
      hold_.taken_cycle = cycle;
      hold_ar_block_ = true;
      return;
    }
    return;
  }
  const AxiAddress &aw = write_out.aw;
  if (!aw.valid || !covers_hold(aw)) return;
  bool waiting = aw_waiting_ && aw.same_payload(last_aw_);
  hold_.taken = true;
  hold_.burst_addr = aw.addr;
  hold_.burst_len = aw.len;
  hold_.valid_cycle = waiting ? aw_valid_since_ : cycle;
  hold_.taken_cycle = cycle;
  if (hold_.kind == HoldKind::kWriteAddress) hold_aw_block_ = true;

  // The data of the burst follow the data of every address taken before it
  if (hold_.kind == HoldKind::kWriteData) {
    hold_.first_beat = aw_beats_total_;
    if (write_beats_total_ > hold_.first_beat) {
      std::ostringstream message;
      message << "the write data of the burst at 0x" << std::hex << aw.addr << std::dec
              << " to hold were taken before its address appeared, cycle " << cycle;
      fail(message.str());
    }
  }
}

size_t AxiMemory::outstanding() const {
  size_t count = write_addresses_.size() + write_responses_.size();
  for (const auto &port : ports_) count += port.bursts.size();
  return count;
}

// Check the burst rules the engine promises
void AxiMemory::check_address(const char *channel, int port, const AxiAddress &address, uint64_t rise,
                              uint64_t cycle) {
  std::ostringstream where;
  where << channel << " port " << port << " addr 0x" << std::hex << address.addr << std::dec
        << " len " << address.len << " cycle " << cycle << ": ";
  bool read = channel[0] == 'A' && channel[1] == 'R';
  uint32_t fields = read ? MW_ATTR(~0U, 0, ~0U, 0, ~0U, 0) : MW_ATTR(0, ~0U, 0, ~0U, 0, ~0U);
  uint32_t issued = read ? MW_ATTR(address.cache, 0, address.prot, 0, address.qos, 0)
                         : MW_ATTR(0, address.cache, 0, address.prot, 0, address.qos);

  if (address.size != 5) fail(where.str() + "size " + std::to_string(address.size) + ", expected 5");
  if (address.burst != 1) fail(where.str() + "burst type is not INCR");
  if (address.len >= kMaxBeats) fail(where.str() + "more than 8 beats");
  if ((address.addr & 0xFF) + (address.len + 1) * kBeatBytes > 256)
    fail(where.str() + "burst crosses a 256-byte boundary");
  if (address.addr >> 48) fail(where.str() + "address above bit 47");
  if (address.id != 0) fail(where.str() + "ID is not 0");
  if (address.lock != 0) fail(where.str() + "lock is set");
  if (!attr_allowed(issued, fields, rise))
    fail(where.str() + "cache, prot or qos differ from AXI_ATTR, valid rose in cycle " + std::to_string(rise));

  // Count the bursts that had to carry the last written value
  if (attr_writes_.empty() || attr_writes_.back().cycle + 1 >= rise) return;
  if (read)
    ports_[port].after_attr++;
  else
    writes_after_attr_++;
}

// Allow the value of the cycle before valid rose, and also that of a write whose access phase is that
// cycle, because the burst was loaded in that phase and can still carry the old value
bool AxiMemory::attr_allowed(uint32_t issued, uint32_t fields, uint64_t rise) const {
  uint32_t before = MW_ATTR_RESET;
  for (const auto &write : attr_writes_) {
    if (write.cycle + 1 < rise) before = write.value;
    else if (write.cycle + 1 == rise && issued == (write.value & fields)) return true;
  }
  return issued == (before & fields);
}

void AxiMemory::note_attr_write(uint32_t wdata, uint32_t strb, uint64_t cycle) {
  AttrWrite write;
  write.value = attr_writes_.empty() ? MW_ATTR_RESET : attr_writes_.back().value;
  for (int lane = 0; lane < 4; lane++) {
    uint32_t mask = 0xFFU << (8 * lane);
    if ((strb >> lane) & 1U) write.value = (write.value & ~mask) | (wdata & mask);
  }
  write.value &= MW_ATTR(~0U, ~0U, ~0U, ~0U, ~0U, ~0U);
  write.cycle = cycle;
  attr_writes_.push_back(write);
}

// Present the next read beat of a port
void AxiMemory::prepare_beat(ReadPort &port) {
  ReadBurst &burst = port.bursts.front();
  uint64_t beat_addr = (burst.ar.addr & ~static_cast<uint64_t>(kBeatBytes - 1)) +
                       static_cast<uint64_t>(burst.beat) * kBeatBytes;
  port.drive.rvalid = true;
  port.drive.rlast = burst.beat == burst.ar.len;
  port.drive.rresp = kRespOkay;
  port.early_last = false;
  for (int i = 0; i < kBeatBytes; i++) port.drive.rdata[i] = memory_.read(beat_addr + i);

  // Replace the data of an injected error beat so that any use of it shows
  for (auto &injection : injections_) {
    if (injection.write || injection.used) continue;
    if (injection.addr < beat_addr || injection.addr >= beat_addr + kBeatBytes) continue;
    injection.used = true;
    if (!injection.early_last) {
      port.drive.rresp = injection.resp;
      std::memset(port.drive.rdata, 0xEE, kBeatBytes);
      break;
    }

    // End the burst here with good data and drop its later beats
    if (burst.beat == burst.ar.len) {
      std::ostringstream message;
      message << "early RLAST injected at 0x" << std::hex << injection.addr << " falls on the last beat of the burst at 0x"
              << burst.ar.addr << std::dec << " (len " << burst.ar.len << "), so no read ends early";
      fail(message.str());
      break;
    }
    port.drive.rlast = true;
    port.early_last = true;
    break;
  }
  port.presenting = true;
}

void AxiMemory::drive(std::vector<AxiReadPortIn> &read_in, AxiWritePortIn &write_in, bool in_reset,
                      uint64_t cycle) {
  read_in.resize(read_ports_);
  if (in_reset) {
    for (auto &port : read_in) port = AxiReadPortIn();
    write_in = AxiWritePortIn();
    return;
  }

  bool gate_open = gate_open_;
  gate_open_ = false;

  // Read ports
  for (int p = 0; p < read_ports_; p++) {
    ReadPort &port = ports_[p];
    port.drive.arready = (!config_.backpressure || chance(config_.ready_percent)) &&
                         port.bursts.size() < 64;
    if (hold_ar_block_ && p == hold_.port && !hold_.released) port.drive.arready = false;
    if (frozen_ && p == 0) port.drive.arready = false;
    if (gated_ && p == gate_port_) port.drive.arready = gate_open;
    if (!port.presenting) {
      port.drive.rvalid = false;
      bool gap = config_.backpressure && chance(config_.gap_percent);
      bool held = !port.bursts.empty() && port.bursts.front().held && !hold_.released &&
                  port.bursts.front().beat >= port.bursts.front().held_beat;
      if (!port.bursts.empty() && port.bursts.front().held && hold_.prompt && hold_.released) gap = false;
      if (!port.bursts.empty() && !port.bursts.front().stalled && !held && port.bursts.front().ready_cycle <= cycle &&
          !gap)
        prepare_beat(port);
    }
    read_in[p] = port.drive;
  }

  // Write port
  write_drive_.awready = (!config_.backpressure || chance(config_.ready_percent)) &&
                         write_addresses_.size() < 32;
  write_drive_.wready = (!config_.backpressure || chance(config_.ready_percent)) &&
                        write_beats_.size() < 64;

  // Keep every AW and W waiting a fixed number of cycles after its valid rises
  if (config_.aw_hold != 0 && !(aw_waiting_ && cycle - aw_valid_since_ >= config_.aw_hold))
    write_drive_.awready = false;
  if (config_.w_hold != 0 && !(w_waiting_ && cycle - w_valid_since_ >= config_.w_hold)) write_drive_.wready = false;
  if (hold_aw_block_ && !hold_.released) write_drive_.awready = false;
  if (gated_ && gate_port_ == kGateWrite) write_drive_.awready = gate_open;
  bool open = open_write_;
  open_write_ = false;
  if (frozen_) {
    write_drive_.awready = open;
    write_drive_.wready = open;
  }
  if (hold_.kind == HoldKind::kWriteData && hold_.taken && !hold_.released && write_beats_total_ == hold_.first_beat)
    write_drive_.wready = false;
  if (!b_presenting_) {
    write_drive_.bvalid = false;
    bool gap = config_.backpressure && chance(config_.gap_percent);
    if (!write_responses_.empty() && write_responses_.front().held && hold_.prompt && hold_.released) gap = false;
    bool ready = !write_responses_.empty() && write_responses_.front().ready_cycle <= cycle && !gap;
    if (ready && write_responses_.front().held && !hold_.released) ready = false;
    if (frozen_ && !open) ready = false;
    if (ready && events_.hold_response) {
      const WriteBurst &head = write_responses_.front();
      if (events_.hold_response(head.aw, head.resp, head.held || frozen_)) ready = false;
    }
    if (ready) {
      write_drive_.bvalid = true;
      write_drive_.bresp = write_responses_.front().resp;
      b_presenting_ = true;
    }
  }
  write_in = write_drive_;
}

void AxiMemory::sample(const std::vector<AxiReadPortOut> &read_out, const AxiWritePortOut &write_out,
                       bool in_reset, uint64_t cycle) {
  // Nothing may be offered or accepted in reset
  if (in_reset) {
    std::string where = ", cycle " + std::to_string(cycle) + " (reset cycle " +
                        std::to_string(++reset_cycles_) + ")";
    for (int p = 0; p < read_ports_; p++) {
      if (read_out[p].ar.valid) fail("arvalid high in reset on port " + std::to_string(p) + where);
      if (read_out[p].rready) fail("rready high in reset on port " + std::to_string(p) + where);
    }
    if (write_out.aw.valid) fail("awvalid high in reset" + where);
    if (write_out.w.valid) fail("wvalid high in reset" + where);
    if (write_out.bready) fail("bready high in reset" + where);
    return;
  }
  reset_cycles_ = 0;

  // Read ports
  for (int p = 0; p < read_ports_; p++) {
    ReadPort &port = ports_[p];
    const AxiAddress &ar = read_out[p].ar;
    // Allow one cycle of rready low for every beat that the engine supplies itself after an early RLAST
    if (!read_out[p].rready) {
      if (port.rready_low_left > 0)
        port.rready_low_left--;
      else
        fail("rready low outside reset on port " + std::to_string(p) + ", cycle " + std::to_string(cycle));
    }
    if (port.ar_waiting && (!ar.valid || !ar.same_payload(port.last_ar)))
      fail("AR port " + std::to_string(p) + " dropped or changed before arready, cycle " +
           std::to_string(cycle));
    if (ar.valid && (!port.last_ar.valid || port.ar_fired)) {
      port.ar_valid_since = cycle;
      note_rise("AR", p, ar, cycle);
    }
    port.ar_fired = ar.valid && port.drive.arready;
    port.ar_waiting = ar.valid && !port.drive.arready;
    port.last_ar = ar;

    if (ar.valid && port.drive.arready) {
      check_address("AR", p, ar, port.ar_valid_since, cycle);
      ReadBurst burst;
      burst.ar = ar;
      burst.ready_cycle = cycle + latency();
      for (const auto &region : config_.slow_reads) {
        if (ar.addr >= region.addr && ar.addr < region.addr + region.bytes) burst.ready_cycle += region.extra;
      }

      // Hold back the chosen burst, and with it every later burst of the port
      uint64_t first_beat = ar.addr & ~static_cast<uint64_t>(kBeatBytes - 1);
      uint64_t end = first_beat + static_cast<uint64_t>(ar.len + 1) * kBeatBytes;
      if (stall_armed_ && !stall_taken_ && stall_addr_ >= first_beat && stall_addr_ < end) {
        burst.stalled = true;
        stall_taken_ = true;
        stall_ready_cycle_ = burst.ready_cycle;
      }
      accept_read_hold(p, burst, cycle);
      port.bursts.push_back(burst);
      port.bursts_taken++;
      read_bursts_++;
      last_handshake_ = cycle;
      port.last_event = cycle;
      if (events_.on_read_address) events_.on_read_address(p, ar, cycle);
      cover_read_address(ar.addr, cycle);
    }

    if (port.drive.rvalid && read_out[p].rready) {
      ReadBurst &burst = port.bursts.front();
      uint64_t beat_addr = (burst.ar.addr & ~static_cast<uint64_t>(kBeatBytes - 1)) +
                           static_cast<uint64_t>(burst.beat) * kBeatBytes;
      if (port.drive.rresp != kRespOkay || port.early_last) {
        for (auto &injection : injections_) {
          if (!injection.write && injection.used && injection.fired_cycle == 0 &&
              injection.addr >= beat_addr && injection.addr < beat_addr + kBeatBytes)
            injection.fired_cycle = cycle;
        }
      }
      if (events_.on_read_beat) events_.on_read_beat(p, beat_addr, port.drive.rresp, port.early_last, cycle);
      cover_read_beat(beat_addr, port.drive.rresp, cycle);
      read_beats_++;
      last_handshake_ = cycle;
      last_beat_ = cycle;
      port.last_event = cycle;
      port.presenting = false;
      port.drive.rvalid = false;
      if (burst.beat == burst.ar.len || port.early_last) {
        if (port.early_last) port.rready_low_left += static_cast<int>(burst.ar.len - burst.beat);
        if (burst.held && hold_.released && !hold_.done) {
          hold_.done = true;
          hold_.done_cycle = cycle;
        }
        port.bursts.pop_front();
        port.early_last = false;
      } else {
        burst.beat++;
      }
    }
  }

  // Write address
  const AxiAddress &aw = write_out.aw;
  if (aw_waiting_ && (!aw.valid || !aw.same_payload(last_aw_)))
    fail("AW dropped or changed before awready, cycle " + std::to_string(cycle));
  if (aw.valid && (!last_aw_.valid || aw_fired_)) {
    aw_valid_since_ = cycle;
    note_rise("AW", 0, aw, cycle);
  }
  aw_fired_ = aw.valid && write_drive_.awready;
  aw_waiting_ = aw.valid && !write_drive_.awready;
  last_aw_ = aw;
  if (aw.valid && write_drive_.awready) {
    check_address("AW", 0, aw, aw_valid_since_, cycle);
    write_addresses_.emplace_back(aw, cycle);
    accept_write_hold(aw, cycle);
    aw_beats_total_ += aw.len + 1;
    write_addresses_taken_++;
    last_handshake_ = cycle;
    last_write_event_ = cycle;
    if (events_.on_write_address) events_.on_write_address(aw, aw_valid_since_, cycle);
    cover_write_address(aw.addr, cycle);
  }

  // Write data
  const AxiWriteBeat &w = write_out.w;
  if (w_waiting_ && (!w.valid || std::memcmp(w.data, last_w_.data, kBeatBytes) != 0 ||
                     w.strb != last_w_.strb || w.last != last_w_.last))
    fail("W dropped or changed before wready, cycle " + std::to_string(cycle));
  if (w.valid && !w_waiting_) w_valid_since_ = cycle;
  w_waiting_ = w.valid && !write_drive_.wready;
  last_w_ = w;
  if (w.valid && write_drive_.wready) {
    write_beats_.push_back(w);
    write_beats_total_++;
    last_handshake_ = cycle;
    last_beat_ = cycle;
    last_write_event_ = cycle;
    if (hold_.kind == HoldKind::kWriteData && hold_.released && !hold_.done &&
        write_beats_total_ == hold_.first_beat + hold_.burst_len + 1) {
      hold_.done = true;
      hold_.done_cycle = cycle;
    }
  }
  match_writes(cycle);

  // Write response
  if (write_drive_.bvalid && write_out.bready) {
    WriteBurst done = write_responses_.front();
    write_responses_.pop_front();
    b_presenting_ = false;
    write_drive_.bvalid = false;
    last_handshake_ = cycle;
    last_write_event_ = cycle;
    if (done.held) {
      hold_.done = true;
      hold_.done_cycle = cycle;
    }
    if (done.resp != kRespOkay) {
      for (auto &injection : injections_) {
        if (injection.write && injection.used && injection.fired_cycle == 0 &&
            injection.addr >= done.aw.addr &&
            injection.addr < done.aw.addr + (done.aw.len + 1) * kBeatBytes)
          injection.fired_cycle = cycle;
      }
    }
    if (events_.on_write_response) events_.on_write_response(done.aw, done.resp, cycle);
    cover_write_response(done.aw.addr, done.resp, cycle);
  }
}

// Pair write addresses with their data beats
void AxiMemory::match_writes(uint64_t cycle) {
  while (!write_addresses_.empty() && write_beats_.size() > write_addresses_.front().first.len) {
    AxiAddress aw = write_addresses_.front().first;
    write_addresses_.pop_front();
    std::vector<AxiWriteBeat> beats(write_beats_.begin(), write_beats_.begin() + aw.len + 1);
    write_beats_.erase(write_beats_.begin(), write_beats_.begin() + aw.len + 1);

    // Check WLAST on every beat
    for (unsigned b = 0; b <= aw.len; b++) {
      if (beats[b].last != (b == aw.len)) {
        std::ostringstream message;
        message << "WLAST wrong on beat " << b << " of the burst at 0x" << std::hex << aw.addr
                << std::dec << " (len " << aw.len << "), cycle " << cycle;
        fail(message.str());
      }
    }

    // Pick an injected response
    WriteBurst response;
    response.aw = aw;
    if (hold_.kind == HoldKind::kWriteResponse && hold_.taken && !hold_response_marked_ && aw.addr == hold_.burst_addr) {
      response.held = true;
      hold_response_marked_ = true;
    }
    uint64_t end = aw.addr + (aw.len + 1) * kBeatBytes;
    for (auto &injection : injections_) {
      if (injection.write && !injection.used && injection.addr >= aw.addr && injection.addr < end) {
        injection.used = true;
        injection.burst_addr = aw.addr;
        response.resp = injection.resp;
        break;
      }
    }

    // Apply the data with its strobes unless the write fails
    if (response.resp == kRespOkay) {
      uint64_t base = aw.addr & ~static_cast<uint64_t>(kBeatBytes - 1);
      for (unsigned b = 0; b <= aw.len; b++) {
        for (int i = 0; i < kBeatBytes; i++) {
          if ((beats[b].strb >> i) & 1U) memory_.write(base + b * kBeatBytes + i, beats[b].data[i]);
        }
      }
    }
    if (events_.on_write_burst) events_.on_write_burst(aw, beats, cycle);
    cover_write_burst(aw, beats, cycle);

    response.ready_cycle = cycle + latency();
    if (response.resp != kRespOkay) response.ready_cycle += config_.bresp_hold;
    if (config_.slow_write_bytes != 0 && aw.addr >= config_.slow_write_base &&
        aw.addr < config_.slow_write_base + config_.slow_write_bytes)
      response.ready_cycle += config_.slow_write_extra;
    write_responses_.push_back(response);
  }
}

// Hold the data of a read burst from the chosen beat, or count a burst that covers the address
void AxiMemory::accept_read_hold(int port, ReadBurst &burst, uint64_t cycle) {
  if (hold_.kind == HoldKind::kReadAddress && hold_.taken) {
    if (port == hold_.port && hold_.released && !hold_.done && burst.ar.addr == hold_.burst_addr) {
      hold_.done = true;
      hold_.done_cycle = cycle;
    }
    return;
  }
  if ((hold_.kind != HoldKind::kReadAddress && hold_.kind != HoldKind::kReadData) || !covers_hold(burst.ar)) return;
  if (hold_.taken) return;
  if (hold_seen_ < hold_.skip) {
    hold_seen_++;
    return;
  }
  if (hold_.kind != HoldKind::kReadData) return;
  uint64_t first = burst.ar.addr & ~static_cast<uint64_t>(kBeatBytes - 1);
  burst.held = true;
  burst.held_beat = static_cast<unsigned>((hold_.addr - first) / kBeatBytes);
  hold_.taken = true;
  hold_.port = port;
  hold_.burst_addr = burst.ar.addr;
  hold_.burst_len = burst.ar.len;
  hold_.valid_cycle = ports_[port].ar_valid_since;
  hold_.taken_cycle = cycle;
}

// Count a write burst that covers the address, or take the one whose response to hold
void AxiMemory::accept_write_hold(const AxiAddress &aw, uint64_t cycle) {
  if (hold_.kind == HoldKind::kNone || hold_.kind == HoldKind::kReadAddress || hold_.kind == HoldKind::kReadData) return;
  if (hold_.taken) {
    if (hold_.kind == HoldKind::kWriteAddress && hold_.released && !hold_.done && aw.addr == hold_.burst_addr) {
      hold_.done = true;
      hold_.done_cycle = cycle;
    }
    return;
  }
  if (!covers_hold(aw)) return;
  if (hold_seen_ < hold_.skip) {
    hold_seen_++;
    return;
  }
  if (hold_.kind != HoldKind::kWriteResponse) return;
  hold_.taken = true;
  hold_.burst_addr = aw.addr;
  hold_.burst_len = aw.len;
  hold_.valid_cycle = aw_valid_since_;
  hold_.taken_cycle = cycle;
}
