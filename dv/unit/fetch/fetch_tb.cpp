// Mweru-SpMV stream fetch testbench

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <fstream>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vmw_fetch.h"
#include "verilated.h"

// Verilator renames the abort port because it matches a C library name.
#define abort_port __SYM__abort

namespace {

#ifndef TB_LANES
#define TB_LANES 4
#endif

constexpr int kLanes = TB_LANES;
constexpr int kPorts = TB_LANES / 2;
constexpr int kBeatBytes = 32;
uint64_t kSeed = 1;

int g_failures = 0;
uint64_t g_cycle = 0;

#define CHECK(cond, ...)                                   \
  do {                                                     \
    if (!(cond)) {                                         \
      if (g_failures < 20) {                               \
        std::printf("  error at cycle %llu: ",             \
                    (unsigned long long)g_cycle);          \
        std::printf(__VA_ARGS__);                          \
        std::printf("\n");                                 \
      }                                                    \
      g_failures++;                                        \
    }                                                      \
  } while (0)

// Memory image: every 8-byte word is a hash of its address
uint64_t mem_word(uint64_t addr) {
  uint64_t z = (addr >> 3) + 0x9e3779b97f4a7c15ULL;
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ULL;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebULL;
  return z ^ (z >> 31);
}

uint64_t mem_bits(uint64_t addr, int bytes) {
  uint64_t word = mem_word(addr & ~7ULL);
  int shift = int(addr & 7) * 8;
  uint64_t value = word >> shift;
  return bytes == 8 ? value : value & ((1ULL << (bytes * 8)) - 1);
}

uint64_t get_bits(const uint32_t* words, int lsb, int count) {
  uint64_t value = 0;
  for (int i = 0; i < count; i++) {
    int bit = lsb + i;
    value |= uint64_t((words[bit / 32] >> (bit % 32)) & 1) << i;
  }
  return value;
}

void set_bits(uint32_t* words, int lsb, int count, uint64_t value) {
  for (int i = 0; i < count; i++) {
    int bit = lsb + i;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1) words[bit / 32] |= mask;
    else words[bit / 32] &= ~mask;
  }
}

// Field of a port of any width
uint64_t port_bits(uint64_t value, int lsb, int count) {
  return (value >> lsb) & ((1ULL << count) - 1);
}
template <std::size_t N>
uint64_t port_bits(const VlWide<N>& value, int lsb, int count) {
  return get_bits(value.data(), lsb, count);
}

bool beat_matches(const uint32_t* words, int lsb, uint64_t addr) {
  for (int w = 0; w < 4; w++) {
    if (get_bits(words, lsb + 64 * w, 64) != mem_word(addr + 8 * w)) return false;
  }
  return true;
}

// AXI read memory model for one port
struct Burst {
  uint64_t addr;
  int beats;
  uint64_t ready_at;
  bool error;
  int sent;
};

struct PortModel {
  std::deque<Burst> bursts;
  int beat = 0;
  uint64_t last_end = 0;
};

struct Settings {
  bool random_latency = false;
  bool gaps = false;
  bool ar_stall = false;
  uint64_t error_addr = ~0ULL;

  // One burst framed against its length: RLAST after the first half of its
  // beats (early) or two beats past its length (late)
  enum Frame { kFramed, kEarly, kLate } frame = kFramed;
  uint64_t frame_lo = 0, frame_hi = 0;
  bool frame_table = false;
};

// Lane stream job description
struct LaneJob {
  uint64_t val_addr, idx_addr, str_addr;
  std::vector<uint32_t> tile_nnz, tile_str;
  uint64_t nnz = 0, str = 0;
  std::vector<int> rows;
};

struct LaneCredit {
  uint64_t nnz = 0, str = 0;
  bool last = false;
};

struct LaneSink {
  uint64_t val_done = 0, idx_done = 0, str_done = 0;
  int row_left = 0;
  size_t row_next = 0;
  uint64_t rate_start_cycle = 0, rate_end_cycle = 0;
  uint64_t rate_start_count = 0;
};

struct XLoad {
  uint64_t addr;
  int count, base;
  std::vector<int> seen;
  int delivered = 0;
};

struct Bench {
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vmw_fetch> top;
  std::mt19937_64 rng;
  PortModel ports[kPorts];
  Settings settings;
  int outstanding = 0;
  uint64_t error_burst = ~0ULL;
  int error_port = -1;
  uint64_t zero_lo = 0, zero_hi = 0;

  // Job state
  bool narrow = false;
  LaneJob lanes[kLanes];
  LaneSink sinks[kLanes];
  LaneCredit credited[kLanes];
  bool decoder_sink = false;
  bool checking = true;
  int val_bytes() const { return narrow ? 4 : 8; }

  // Side traffic
  bool side_traffic = false;
  std::deque<uint64_t> dsc_expect, tbl_expect, yold_expect;
  std::deque<bool> dsc_last, tbl_last;
  uint64_t dsc_pending = 0, tbl_pending = 0;
  std::vector<XLoad> xloads;
  int side_requests = 0;
  uint64_t dsc_beats = 0, tbl_beats = 0, yold_beats = 0, xld_entries = 0;
  bool str_hold = false;
  bool str_greedy = false;

  // Lanes reported idle in alternate 256-cycle spans from the start, which holds stream prefetch
  // behind the first x chunks
  bool idle_spans = false;

  // Bulk x load and y_old reads with sinks always ready
  bool full_ready = false;
  int bulk_xload = 0;
  int bulk_yold = 0;
  uint64_t bulk_yold_addr = 0;
  uint64_t xload_first = 0, xload_last = 0, yold_first = 0, yold_last = 0;

  // Misframed burst and RREADY low cycles, made and expected
  uint64_t frame_burst = ~0ULL;
  int frame_port = -1;
  uint64_t ready_low = 0, ready_low_expect = 0;
  std::deque<bool> tbl_err, tbl_zero;

  // Read errors seen
  int err_reports = 0;
  uint64_t err_addr = 0;
  int err_port = -1;

  explicit Bench(uint64_t seed) : context(new VerilatedContext), rng(seed) {
    top.reset(new Vmw_fetch(context.get()));
    top->clk = 0;
    top->rst_n = 0;
    top->axi_attr = 0x33;
    top->abort_port = 0;
    top->stop = 0;
    top->eval();
  }

  uint64_t rand_range(uint64_t lo, uint64_t hi) { return lo + rng() % (hi - lo + 1); }

  void clear_inputs() {
    top->s_dsc_req_valid = 0;
    top->s_tbl_req_valid = 0;
    top->s_lane_valid = 0;
    top->s_credit_valid = 0;
    top->s_xload_valid = 0;
    top->s_yold_req_valid = 0;
    top->m_dsc_rsp_ready = 0;
    top->m_tbl_rsp_ready = 0;
    top->m_yold_rsp_ready = 0;
    top->m_xld_ready = 0;
    top->m_val_ready = 0;
    top->m_idx_ready = 0;
    top->s_str_pop = 0;
  }

  // Drive R channels for this cycle
  void drive_r() {
    top->m_axi_rd_rvalid = 0;
    top->m_axi_rd_rlast = 0;
    top->m_axi_rd_rresp = 0;
    top->m_axi_rd_rid = 0;
    for (int p = 0; p < kPorts; p++) {
      PortModel& port = ports[p];
      if (port.bursts.empty()) continue;
      Burst& burst = port.bursts.front();
      if (burst.ready_at > g_cycle) continue;
      if (settings.gaps && rng() % 4 == 0) continue;
      uint64_t addr = burst.addr + uint64_t(port.beat) * kBeatBytes;
      top->m_axi_rd_rvalid |= 1u << p;
      for (int w = 0; w < 4; w++) {
        set_bits(top->m_axi_rd_rdata.data(), p * 256 + 64 * w, 64, mem_word(addr + 8 * w));
      }
      if (burst.error) top->m_axi_rd_rresp |= 2u << (2 * p);
      if (port.beat == burst.sent - 1) top->m_axi_rd_rlast |= 1u << p;
    }
    top->m_axi_rd_arready = 0;
    for (int p = 0; p < kPorts; p++) {
      if (!settings.ar_stall || rng() % 3 != 0) top->m_axi_rd_arready |= 1u << p;
    }
  }

  // Advance the memory model after the clock edge
  void memory_edge(uint32_t ar_valid, uint32_t ar_ready, uint32_t r_valid, uint32_t r_last,
                   const std::vector<uint64_t>& ar_addr, const std::vector<int>& ar_len) {
    for (int p = 0; p < kPorts; p++) {
      PortModel& port = ports[p];
      if ((r_valid >> p) & 1) {
        port.beat++;
        if ((r_last >> p) & 1) {
          port.bursts.pop_front();
          port.beat = 0;
          outstanding--;
        }
      }
      if (((ar_valid & ar_ready) >> p) & 1) {
        uint64_t latency = settings.random_latency ? rand_range(50, 400) : 200;
        uint64_t ready_at = g_cycle + latency;
        if (ready_at <= port.last_end) ready_at = port.last_end + 1;
        Burst burst{ar_addr[p], ar_len[p] + 1, ready_at, false, ar_len[p] + 1};
        uint64_t end = burst.addr + uint64_t(burst.beats) * kBeatBytes;
        if (frame_burst == ~0ULL && misframe(burst)) {
          frame_burst = burst.addr;
          frame_port = p;
        }
        burst.error = settings.error_addr >= burst.addr && settings.error_addr < end;
        if (burst.error && error_port < 0) {
          error_burst = burst.addr;
          error_port = p;
        }
        // Data of a failing burst reaches the lane as zeros
        if (burst.error) {
          zero_lo = burst.addr;
          zero_hi = end;
        }
        port.last_end = ready_at + uint64_t(burst.sent);
        port.bursts.push_back(burst);
        outstanding++;
      }
    }
  }

  // Frame a burst of the chosen region against its length, and expect its
  // beats at the client as the read manager makes them
  bool misframe(Burst& burst) {
    if (settings.frame == Settings::kFramed) return false;
    if (burst.addr < settings.frame_lo || burst.addr >= settings.frame_hi) return false;
    if (settings.frame == Settings::kEarly && burst.beats < 2) return false;
    if (settings.frame == Settings::kEarly) {
      burst.sent = burst.beats / 2;
      ready_low_expect += uint64_t(burst.beats - burst.sent);
      zero_lo = burst.addr + uint64_t(burst.sent) * kBeatBytes;
      zero_hi = burst.addr + uint64_t(burst.beats) * kBeatBytes;
    } else {
      burst.sent = burst.beats + 2;
    }
    if (settings.frame_table) {
      CHECK(tbl_expect.size() == size_t(burst.beats) && tbl_expect.front() == burst.addr,
            "table burst 0x%llx is not the one request in flight", (unsigned long long)burst.addr);
      for (int b = 0; b < burst.beats && b < int(tbl_err.size()); b++) {
        if (settings.frame == Settings::kEarly) {
          tbl_err[b] = b >= burst.sent - 1;
          tbl_zero[b] = b >= burst.sent;
        } else {
          tbl_err[b] = b == burst.beats - 1;
        }
      }
    }
    std::printf("  %s RLAST on burst 0x%llx of %d beats: RLAST on beat %d\n",
                settings.frame == Settings::kEarly ? "early" : "late", (unsigned long long)burst.addr,
                burst.beats, burst.sent - 1);
    return true;
  }

  void check_ar() {
    for (int p = 0; p < kPorts; p++) {
      if (!((top->m_axi_rd_arvalid >> p) & 1)) continue;
      uint64_t addr = get_bits(top->m_axi_rd_araddr.data(), 48 * p, 48);
      int len = int((uint64_t(top->m_axi_rd_arlen) >> (8 * p)) & 0xff);
      CHECK((addr & 31) == 0, "port %d araddr 0x%llx not beat aligned", p, (unsigned long long)addr);
      CHECK(len < 8, "port %d arlen %d", p, len);
      CHECK(((addr & 255) >> 5) + len < 8, "port %d burst 0x%llx len %d crosses 256 bytes", p,
            (unsigned long long)addr, len);
      CHECK(((uint64_t(top->m_axi_rd_arsize) >> (3 * p)) & 7) == 5, "port %d arsize", p);
      CHECK(((top->m_axi_rd_arburst >> (2 * p)) & 3) == 1, "port %d arburst", p);
      CHECK(((uint64_t(top->m_axi_rd_arcache) >> (4 * p)) & 15) == 3, "port %d arcache", p);
      CHECK(((uint64_t(top->m_axi_rd_arprot) >> (3 * p)) & 7) == 0, "port %d arprot", p);
      check_stream_read(p, addr, len + 1);
    }
  }

  // A stream beat is read only once all its elements are credited, or
  // after the last credit if it holds the final element
  void check_stream_read(int port, uint64_t addr, int beats) {
    if (addr < 0x1000000ULL || addr >= 0x1000000ULL * (kLanes + 1)) return;
    int lane = int(addr / 0x1000000ULL) - 1;
    const LaneJob& job = lanes[lane];
    const LaneCredit& credit = credited[lane];
    uint64_t base, bytes, total;
    const char* name;
    if (addr >= job.str_addr) {
      base = job.str_addr, bytes = credit.str * 2, total = job.str * 2, name = "structure";
    } else if (addr >= job.idx_addr) {
      base = job.idx_addr, bytes = credit.nnz * 2, total = job.nnz * 2, name = "index";
    } else {
      base = job.val_addr, bytes = credit.nnz * val_bytes(), total = job.nnz * val_bytes(), name = "value";
    }
    CHECK(port == lane / 2, "lane %d %s read on port %d", lane, name, port);
    CHECK(addr >= base, "lane %d %s read below its base", lane, name);
    uint64_t end = addr + uint64_t(beats) * kBeatBytes;
    bool whole = end <= base + bytes;
    bool final_beat = credit.last && end - kBeatBytes < base + total && end <= base + total + kBeatBytes - 1;
    CHECK(whole || final_beat, "lane %d %s burst 0x%llx+%d beyond credit (%llu bytes credited)", lane, name,
          (unsigned long long)addr, beats, (unsigned long long)bytes);
  }

  // Lane sinks
  uint64_t val_expect(int lane, uint64_t i) const {
    uint64_t addr = lanes[lane].val_addr + i * val_bytes();
    if (addr >= zero_lo && addr < zero_hi) return 0;
    return mem_bits(addr, val_bytes());
  }
  uint64_t idx_expect(int lane, uint64_t i) const {
    return mem_bits(lanes[lane].idx_addr + i * 2, 2);
  }
  uint64_t str_expect(int lane, uint64_t i) const {
    return mem_bits(lanes[lane].str_addr + i * 2, 2);
  }

  void drive_sinks() {
    uint32_t val_ready = 0, idx_ready = 0;
    uint64_t str_pop = 0;
    for (int l = 0; l < kLanes; l++) {
      LaneSink& sink = sinks[l];
      int str_count = int((uint64_t(top->m_str_count) >> (3 * l)) & 7);
      bool val_valid = (top->m_val_valid >> l) & 1;
      bool idx_valid = (top->m_idx_valid >> l) & 1;
      int pops = 0;
      bool take_val = false, take_idx = false;
      if (decoder_sink) {
        if (sink.row_left == 0 && str_count > 0 && sink.row_next < lanes[l].rows.size()) {
          pops = 1;
          sink.row_left = lanes[l].rows[sink.row_next++];
        }
        if (sink.row_left > 0 && val_valid && idx_valid) {
          take_val = take_idx = true;
          sink.row_left--;
        }
      } else if (str_greedy) {
        pops = str_hold ? 0 : str_count;
      } else {
        if (str_count > 0) pops = int(rng() % (str_count + 1));
        take_val = val_valid && rng() % 4 != 0;
        take_idx = idx_valid && rng() % 4 != 0;
      }
      for (int e = 0; e < pops; e++) {
        uint64_t got = get_bits(top->m_str_data.data(), 64 * l + 16 * e, 16);
        if (checking) {
          CHECK(sink.str_done < lanes[l].str, "lane %d structure entry past the end", l);
          CHECK(got == str_expect(l, sink.str_done), "lane %d structure %llu got 0x%llx want 0x%llx",
                l, (unsigned long long)sink.str_done, (unsigned long long)got,
                (unsigned long long)str_expect(l, sink.str_done));
        }
        sink.str_done++;
      }
      if (take_val) {
        uint64_t got = get_bits(top->m_val_data.data(), 64 * l, 64);
        if (checking) {
          CHECK(sink.val_done < lanes[l].nnz, "lane %d value past the end", l);
          CHECK(got == val_expect(l, sink.val_done), "lane %d value %llu got 0x%llx want 0x%llx", l,
                (unsigned long long)sink.val_done, (unsigned long long)got,
                (unsigned long long)val_expect(l, sink.val_done));
        }
        sink.val_done++;
        if (sink.val_done == 1000) {
          sink.rate_start_cycle = g_cycle;
          sink.rate_start_count = sink.val_done;
        }
        if (sink.val_done == lanes[l].nnz) sink.rate_end_cycle = g_cycle;
        val_ready |= 1u << l;
      }
      if (take_idx) {
        uint64_t got = port_bits(top->m_idx_data, 16 * l, 16);
        if (checking) {
          CHECK(sink.idx_done < lanes[l].nnz, "lane %d index past the end", l);
          CHECK(got == idx_expect(l, sink.idx_done), "lane %d index %llu got 0x%llx want 0x%llx", l,
                (unsigned long long)sink.idx_done, (unsigned long long)got,
                (unsigned long long)idx_expect(l, sink.idx_done));
        }
        sink.idx_done++;
        idx_ready |= 1u << l;
      }
      str_pop |= uint64_t(pops) << (3 * l);
    }
    top->m_val_ready = val_ready;
    top->m_idx_ready = idx_ready;
    top->s_str_pop = str_pop;
  }

  // Descriptor, table, x load and y_old traffic
  void drive_side() {
    // Responses
    if (top->m_dsc_rsp_valid && rng() % 3 != 0) {
      top->m_dsc_rsp_ready = 1;
      CHECK(!dsc_expect.empty(), "descriptor beat not requested");
      if (!dsc_expect.empty()) {
        CHECK(beat_matches(top->m_dsc_rsp_data.data(), 0, dsc_expect.front()),
              "descriptor data at 0x%llx", (unsigned long long)dsc_expect.front());
        CHECK(top->m_dsc_rsp_last == dsc_last.front(), "descriptor last");
        CHECK(!top->m_dsc_rsp_err, "descriptor err");
        dsc_expect.pop_front();
        dsc_last.pop_front();
        dsc_beats++;
      }
    }
    if (top->m_tbl_rsp_valid && rng() % 3 != 0) {
      top->m_tbl_rsp_ready = 1;
      CHECK(!tbl_expect.empty(), "table beat not requested");
      if (!tbl_expect.empty()) {
        bool zero = tbl_zero.front();
        for (int w = 0; zero && w < 8; w++) CHECK(top->m_tbl_rsp_data[w] == 0, "table data of a made beat");
        CHECK(zero || beat_matches(top->m_tbl_rsp_data.data(), 0, tbl_expect.front()), "table data at 0x%llx",
              (unsigned long long)tbl_expect.front());
        CHECK(top->m_tbl_rsp_last == tbl_last.front(), "table last");
        CHECK(top->m_tbl_rsp_err == tbl_err.front(), "table err %d at 0x%llx", int(top->m_tbl_rsp_err),
              (unsigned long long)tbl_expect.front());
        tbl_expect.pop_front();
        tbl_last.pop_front();
        tbl_err.pop_front();
        tbl_zero.pop_front();
        tbl_beats++;
      }
    }
    if (top->m_yold_rsp_valid && (full_ready || rng() % 4 != 0)) {
      if (yold_first == 0) yold_first = g_cycle;
      yold_last = g_cycle;
      top->m_yold_rsp_ready = 1;
      CHECK(!yold_expect.empty(), "y_old beat not requested");
      if (!yold_expect.empty()) {
        CHECK(beat_matches(top->m_yold_rsp_data.data(), 0, yold_expect.front()),
              "y_old data at 0x%llx", (unsigned long long)yold_expect.front());
        CHECK(!top->m_yold_rsp_err, "y_old err");
        yold_expect.pop_front();
        yold_beats++;
      }
    }
    uint32_t xld_ready = 0;
    for (int p = 0; p < kPorts; p++) {
      if (!((top->m_xld_valid >> p) & 1) || (!full_ready && rng() % 4 == 0)) continue;
      if (xload_first == 0) xload_first = g_cycle;
      xload_last = g_cycle;
      xld_ready |= 1u << p;
      CHECK(!xloads.empty(), "x load beat without a load");
      if (xloads.empty()) continue;
      XLoad& load = xloads.back();
      int entry = int(port_bits(top->m_xld_entry, 15 * p, 15));
      int count = int((top->m_xld_count >> (4 * p)) & 15);
      int index = (entry - load.base) & 0x7fff;
      int epb = narrow ? 8 : 4;
      int want = std::min(epb, load.count - index);
      CHECK(index < load.count && index % epb == 0, "x load entry %d", entry);
      if (index >= load.count) continue;
      CHECK(count == want, "x load entry %d count %d want %d", entry, count, want);
      uint64_t addr = load.addr + uint64_t(index) * val_bytes();
      CHECK(beat_matches(top->m_xld_data.data(), 256 * p, addr), "x load data entry %d", entry);
      CHECK(load.seen[index] == 0, "x load entry %d twice", entry);
      load.seen[index] = 1;
      load.delivered += count;
      xld_entries += uint64_t(count);
    }
    top->m_xld_ready = xld_ready;

    // Requests
    if (bulk_xload > 0 && xloads.empty()) {
      XLoad load;
      load.addr = 0x78000000ULL;
      load.count = bulk_xload;
      load.base = 0;
      load.seen.assign(load.count, 0);
      top->s_xload_valid = 1;
      top->s_xload_addr = load.addr;
      top->s_xload_count = load.count;
      top->s_xload_base = load.base;
      xloads.push_back(load);
    }
    if (bulk_yold > 0) {
      top->s_yold_req_valid = 1;
      top->s_yold_req_addr = 0x7c000000ULL + bulk_yold_addr;
      top->s_yold_req_beats = 8;
    }
    if (!side_traffic || side_requests <= 0) return;
    uint64_t choice = rng() % 64;
    if (top->abort_port && choice != 0) return;
    if (choice == 0 && dsc_expect.empty()) {
      uint64_t addr = 0x70000000ULL + (rng() % 4096) * 32;
      top->s_dsc_req_valid = 1;
      top->s_dsc_req_addr = addr;
      dsc_pending = addr;
    } else if (choice == 1 && tbl_expect.empty()) {
      uint64_t addr = 0x74000000ULL + (rng() % 4096) * 32;
      int room = 8 - int((addr >> 5) & 7);
      int beats = int(rand_range(1, room));
      top->s_tbl_req_valid = 1;
      top->s_tbl_req_addr = addr;
      top->s_tbl_req_beats = beats;
      tbl_pending = addr | uint64_t(beats);
    } else if (choice == 2 && (xloads.empty() || xloads.back().delivered == xloads.back().count)) {
      XLoad load;
      load.addr = 0x78000000ULL + (rng() % 4096) * 32;
      load.count = int(rand_range(1, 700));
      load.base = int(rng() % 32768);
      load.seen.assign(load.count, 0);
      top->s_xload_valid = 1;
      top->s_xload_addr = load.addr;
      top->s_xload_count = load.count;
      top->s_xload_base = load.base;
      xloads.clear();
      xloads.push_back(load);
    } else if (choice == 3 || choice == 4) {
      uint64_t addr = 0x7c000000ULL + (rng() % 4096) * 32;
      int beats = int(rand_range(1, 8));
      top->s_yold_req_valid = 1;
      top->s_yold_req_addr = addr;
      top->s_yold_req_beats = beats;
    }
  }

  void side_accept() {
    if (top->s_dsc_req_valid && top->s_dsc_req_ready) {
      for (int b = 0; b < 4; b++) {
        dsc_expect.push_back(dsc_pending + 32 * b);
        dsc_last.push_back(b == 3);
      }
      side_requests--;
    }
    if (top->s_tbl_req_valid && top->s_tbl_req_ready) {
      int beats = int(tbl_pending & 31);
      uint64_t addr = tbl_pending & ~31ULL;
      for (int b = 0; b < beats; b++) {
        tbl_expect.push_back(addr + 32 * b);
        tbl_last.push_back(b == beats - 1);
        tbl_err.push_back(false);
        tbl_zero.push_back(false);
      }
      side_requests--;
    }
    if (top->s_xload_valid && !top->s_xload_ready) xloads.clear();
    if (top->s_xload_valid && top->s_xload_ready) side_requests--;
    if (top->s_xload_valid && top->s_xload_ready && bulk_xload > 0) bulk_xload = 0;
    if (top->s_yold_req_valid && top->s_yold_req_ready && bulk_yold > 0) {
      bulk_yold--;
      bulk_yold_addr += 256;
    }
    if (top->s_yold_req_valid && top->s_yold_req_ready) {
      for (unsigned b = 0; b < top->s_yold_req_beats; b++) {
        yold_expect.push_back(top->s_yold_req_addr + 32 * b);
      }
      side_requests--;
    }
  }

  bool side_done() const {
    bool x_done = xloads.empty() || xloads.back().delivered == xloads.back().count;
    return dsc_expect.empty() && tbl_expect.empty() && yold_expect.empty() && x_done &&
           bulk_xload == 0 && bulk_yold == 0 &&
           (!side_traffic || side_requests <= 0);
  }

  // Credit feed
  size_t credit_tile = 0;
  size_t credit_tiles = 0;
  uint64_t credit_wait = 0;
  bool credit_gaps = false;
  int lane_program = kLanes;

  void drive_job_inputs() {
    if (lane_program < kLanes) {
      top->s_lane_valid = 1;
      top->s_lane_index = lane_program;
      top->s_lane_val_addr = lanes[lane_program].val_addr;
      top->s_lane_idx_addr = lanes[lane_program].idx_addr;
      top->s_lane_str_addr = lanes[lane_program].str_addr;
      return;
    }
    if (credit_tile < credit_tiles && g_cycle >= credit_wait) {
      top->s_credit_valid = 1;
      for (int l = 0; l < kLanes; l++) {
        top->s_credit_nnz[l] = lanes[l].tile_nnz[credit_tile];
        top->s_credit_str[l] = lanes[l].tile_str[credit_tile];
      }
      top->s_credit_last = credit_tile + 1 == credit_tiles;
    }
  }

  void job_accept() {
    if (top->s_lane_valid && top->s_lane_ready) lane_program++;
    if (top->s_credit_valid && top->s_credit_ready) {
      for (int l = 0; l < kLanes; l++) {
        credited[l].nnz += lanes[l].tile_nnz[credit_tile];
        credited[l].str += lanes[l].tile_str[credit_tile];
        credited[l].last = credit_tile + 1 == credit_tiles;
      }
      credit_tile++;
      credit_wait = g_cycle + (credit_gaps ? rand_range(0, 300) : 0);
    }
  }

  bool lanes_done() const {
    for (int l = 0; l < kLanes; l++) {
      if (sinks[l].val_done != lanes[l].nnz || sinks[l].idx_done != lanes[l].nnz ||
          sinks[l].str_done != lanes[l].str)
        return false;
    }
    return credit_tile == credit_tiles;
  }

  // One clock cycle
  void step() {
    clear_inputs();
    top->lanes_idle = idle_spans && !((g_cycle >> 8) & 1);
    drive_r();
    top->eval();
    if (top->rst_n) {
      drive_job_inputs();
      drive_side();
      drive_sinks();
    }
    top->eval();
    if (top->rst_n) {
      check_ar();
      if (top->m_axi_rd_rready != (1u << kPorts) - 1) {
        ready_low++;
        CHECK(frame_port >= 0 && top->m_axi_rd_rready == (((1u << kPorts) - 1) & ~(1u << frame_port)),
              "rready low on a port other than the misframed burst's");
      }
      CHECK(!(top->idle && (outstanding > 0 || top->m_axi_rd_arvalid)), "idle while a burst is outstanding");
      if (top->m_rd_err_valid) {
        err_reports++;
        err_addr = top->m_rd_err_addr;
        err_port = int(top->m_rd_err_port);
      }
    } else {
      CHECK(top->m_axi_rd_arvalid == 0, "arvalid in reset");
      CHECK(top->m_axi_rd_rready == 0, "rready in reset");
      CHECK(!top->s_lane_ready && !top->s_credit_ready && !top->s_xload_ready && !top->s_yold_req_ready &&
                !top->s_dsc_req_ready && !top->s_tbl_req_ready,
            "a request port is ready in reset");
    }
    uint32_t ar_valid = top->m_axi_rd_arvalid, ar_ready = top->m_axi_rd_arready;
    uint32_t r_valid = top->m_axi_rd_rvalid & top->m_axi_rd_rready, r_last = top->m_axi_rd_rlast;
    std::vector<uint64_t> ar_addr(kPorts);
    std::vector<int> ar_len(kPorts);
    for (int p = 0; p < kPorts; p++) {
      ar_addr[p] = get_bits(top->m_axi_rd_araddr.data(), 48 * p, 48);
      ar_len[p] = int((uint64_t(top->m_axi_rd_arlen) >> (8 * p)) & 0xff);
    }
    if (top->rst_n) {
      job_accept();
      side_accept();
    }
    top->clk = 1;
    top->eval();
    memory_edge(ar_valid, ar_ready, r_valid, r_last, ar_addr, ar_len);
    top->clk = 0;
    top->eval();
    g_cycle++;
  }

  void reset(int cycles) {
    top->rst_n = 0;
    for (int i = 0; i < cycles; i++) step();
    for (int p = 0; p < kPorts; p++) ports[p] = PortModel();
    outstanding = 0;
    top->rst_n = 1;
  }

  // Drop what the model expects of a job's table, y_old and x load traffic
  void clear_job_expect() {
    tbl_expect.clear();
    tbl_last.clear();
    tbl_err.clear();
    tbl_zero.clear();
    yold_expect.clear();
    xloads.clear();
  }

  // Build a job: lanes with tiles of random counts
  void make_job(bool b32, uint64_t nnz_per_lane, int tiles, bool decoder_rows) {
    narrow = b32;
    top->job_prec = b32 ? 1 : 0;
    for (int l = 0; l < kLanes; l++) {
      LaneJob& job = lanes[l];
      job = LaneJob();
      uint64_t region = 0x1000000ULL * (l + 1);
      job.val_addr = region + (rng() % 64) * 32;
      job.idx_addr = region + 0x800000ULL + (rng() % 64) * 32;
      job.str_addr = region + 0xc00000ULL + (rng() % 64) * 32;
      uint64_t nnz = nnz_per_lane - (rng() % 97);
      uint64_t assigned = 0;
      while (assigned < nnz) {
        int row = int(std::min<uint64_t>(rand_range(8, 48), nnz - assigned));
        job.rows.push_back(row);
        assigned += row;
      }
      job.nnz = nnz;
      job.str = job.rows.size();
      // Split counts over the tiles at random points
      std::vector<uint64_t> nnz_cut, str_cut;
      for (int t = 0; t < tiles - 1; t++) {
        nnz_cut.push_back(rng() % (nnz + 1));
        str_cut.push_back(rng() % (job.str + 1));
      }
      nnz_cut.push_back(nnz);
      str_cut.push_back(job.str);
      std::sort(nnz_cut.begin(), nnz_cut.end());
      std::sort(str_cut.begin(), str_cut.end());
      uint64_t prev_nnz = 0, prev_str = 0;
      for (int t = 0; t < tiles; t++) {
        job.tile_nnz.push_back(uint32_t(nnz_cut[t] - prev_nnz));
        job.tile_str.push_back(uint32_t(str_cut[t] - prev_str));
        prev_nnz = nnz_cut[t];
        prev_str = str_cut[t];
      }
      sinks[l] = LaneSink();
      credited[l] = LaneCredit();
    }
    decoder_sink = decoder_rows;
    credit_tile = 0;
    credit_tiles = size_t(tiles);
    credit_wait = 0;
    lane_program = 0;
  }

  bool run_until_done(uint64_t limit, const char* name) {
    uint64_t start = g_cycle;
    uint64_t report = start + 20000;
    while (!(lanes_done() && side_done() && top->idle)) {
      step();
      if (g_cycle >= report) {
        uint64_t values = 0;
        for (int l = 0; l < kLanes; l++) values += sinks[l].val_done;
        std::printf("  %s: cycle %llu, %llu values delivered\n", name,
                    (unsigned long long)(g_cycle - start), (unsigned long long)values);
        report += 20000;
      }
      if (g_cycle - start > limit) {
        CHECK(false, "%s did not finish within %llu cycles", name, (unsigned long long)limit);
        return false;
      }
    }
    return true;
  }
};

// Fixed latency, long streams, decoder-like sinks
bool test_rate() {
  std::printf("rate: binary64, 200-cycle latency, one tile\n");
  Bench bench(kSeed * 16);
  bench.reset(4);
  bench.make_job(false, 24000, 1, true);
  if (!bench.run_until_done(200000, "rate")) return false;
  double worst = 1.0;
  for (int l = 0; l < kLanes; l++) {
    const LaneSink& sink = bench.sinks[l];
    double rate = double(bench.lanes[l].nnz - sink.rate_start_count) /
                  double(sink.rate_end_cycle - sink.rate_start_cycle);
    std::printf("  lane %d: %.4f values per cycle\n", l, rate);
    if (rate < worst) worst = rate;
  }
  std::printf("  measured rate %.4f values per cycle per lane (target 0.97)\n", worst);
  CHECK(worst >= 0.97, "sustained rate %.4f below 0.97", worst);
  return true;
}

// Random latency and gaps, split credits, side traffic
bool test_random(bool b32, uint64_t seed) {
  std::printf("random: %s, latency 50-400, RVALID gaps, split credits, idle lane spans\n",
              b32 ? "binary32" : "binary64");
  Bench bench(seed);
  bench.settings.random_latency = true;
  bench.settings.gaps = true;
  bench.settings.ar_stall = true;
  bench.credit_gaps = true;
  bench.side_traffic = true;
  bench.side_requests = 60;
  bench.idle_spans = true;
  bench.reset(4);
  bench.make_job(b32, 3000, 7, false);
  uint64_t start = g_cycle;
  bool done = bench.run_until_done(400000, "random");
  uint64_t values = 0;
  for (int l = 0; l < kLanes; l++) values += bench.sinks[l].val_done;

  // Second job straight after the first, in the other precision
  bench.make_job(!b32, 1500, 4, false);
  done = bench.run_until_done(200000, "random second job") && done;
  for (int l = 0; l < kLanes; l++) values += bench.sinks[l].val_done;
  std::printf("  %llu cycles: %llu values, %llu descriptor, %llu table and %llu y_old beats, "
              "%llu x entries\n",
              (unsigned long long)(g_cycle - start), (unsigned long long)values,
              (unsigned long long)bench.dsc_beats, (unsigned long long)bench.tbl_beats,
              (unsigned long long)bench.yold_beats, (unsigned long long)bench.xld_entries);
  return done;
}

// Structure window drained at four entries per cycle from a full FIFO
bool test_window() {
  std::printf("window: structure entries popped four at a time from a full FIFO\n");
  Bench bench(kSeed * 16 + 5);
  bench.reset(4);
  bench.make_job(false, 12000, 1, false);
  for (int l = 0; l < kLanes; l++) {
    bench.lanes[l].nnz = 0;
    bench.lanes[l].tile_nnz[0] = 0;
  }
  bench.str_greedy = true;
  bench.str_hold = true;
  for (int i = 0; i < 1500; i++) bench.step();
  bench.str_hold = false;
  std::vector<uint64_t> before(kLanes);
  for (int l = 0; l < kLanes; l++) before[l] = bench.sinks[l].str_done;
  const int window = 100;
  for (int i = 0; i < window; i++) bench.step();
  double worst = 4.0;
  for (int l = 0; l < kLanes; l++) {
    double rate = double(bench.sinks[l].str_done - before[l]) / window;
    if (rate < worst) worst = rate;
  }
  std::printf("  drain rate %.2f entries per cycle per lane (target 4)\n", worst);
  CHECK(worst >= 4.0, "structure window drains at %.2f entries per cycle", worst);
  return bench.run_until_done(100000, "window");
}

// x load of a whole tile, then y_old reads back to back, at 200-cycle latency
bool test_bulk() {
  std::printf("bulk: x load of a full tile and y_old reads, 200-cycle latency\n");
  Bench bench(kSeed * 16 + 9);
  bench.full_ready = true;
  bench.reset(4);
  bench.make_job(false, 200, 1, false);
  for (int l = 0; l < kLanes; l++) {
    bench.lanes[l].nnz = 0;
    bench.lanes[l].str = 0;
  }
  bench.credit_tiles = 0;
  bench.lane_program = kLanes;
  bench.bulk_xload = kLanes == 4 ? 4096 : 16384;
  int entries = bench.bulk_xload;
  if (!bench.run_until_done(100000, "bulk x load")) return false;
  double x_rate = double(entries) / double(bench.xload_last - bench.xload_first + 1);
  std::printf("  x load: %d entries in %llu cycles, %.2f entries per cycle\n", entries,
              (unsigned long long)(bench.xload_last - bench.xload_first + 1), x_rate);
  bench.bulk_yold = 200;
  if (!bench.run_until_done(100000, "bulk y_old")) return false;
  double y_rate = double(bench.yold_beats) / double(bench.yold_last - bench.yold_first + 1);
  std::printf("  y_old: %llu beats at %.2f beats per cycle\n", (unsigned long long)bench.yold_beats, y_rate);
  if (kLanes == 16) CHECK(y_rate >= 0.9, "y_old return rate %.2f below 0.9 beats per cycle", y_rate);

  // Repeat the whole-tile load in binary32, whose upper part starts half as far into memory
  Bench narrow(kSeed * 16 + 10);
  narrow.full_ready = true;
  narrow.reset(4);
  narrow.make_job(true, 200, 1, false);
  for (int l = 0; l < kLanes; l++) {
    narrow.lanes[l].nnz = 0;
    narrow.lanes[l].str = 0;
  }
  narrow.credit_tiles = 0;
  narrow.lane_program = kLanes;
  narrow.bulk_xload = entries;
  if (!narrow.run_until_done(100000, "bulk binary32 x load")) return false;
  std::printf("  binary32 x load: %d entries in %llu cycles\n", entries,
              (unsigned long long)(narrow.xload_last - narrow.xload_first + 1));
  return true;
}

// Abort after a read error and drain. Descriptor reads belong to no job and
// complete; the rest of the job's traffic is dropped.
void abort_and_drain(Bench& bench) {
  bench.checking = false;
  bench.top->abort_port = 1;
  uint64_t abort_start = g_cycle;
  bench.clear_job_expect();
  for (int i = 0; i < 50; i++) bench.step();
  bench.side_traffic = false;
  while (!(bench.top->idle && bench.outstanding == 0) && g_cycle - abort_start < 5000) bench.step();
  CHECK(bench.top->idle, "not idle after abort");
  CHECK(bench.outstanding == 0, "bursts outstanding after abort");
  std::printf("  idle %llu cycles after abort\n", (unsigned long long)(g_cycle - abort_start));
  CHECK(bench.err_reports == 1, "read error reported %d times", bench.err_reports);
  bench.top->abort_port = 0;
  bench.step();
}

// Run a clean job after an abort
bool run_job_after_abort(Bench& bench) {
  bench.zero_lo = bench.zero_hi = 0;
  bench.checking = true;
  bench.side_traffic = true;
  bench.side_requests = 20;
  bench.make_job(false, 2000, 2, false);
  return bench.run_until_done(100000, "after abort");
}

// SLVERR in mid-job, abort, then a clean job
bool test_slverr() {
  std::printf("slverr: read error in mid-job, abort and recovery\n");
  Bench bench(kSeed * 16 + 7);
  bench.settings.random_latency = true;
  bench.side_traffic = true;
  bench.side_requests = 1000;
  bench.reset(4);
  bench.make_job(false, 4000, 3, false);
  int error_lane = int(bench.rng() % kLanes);
  bench.settings.error_addr = bench.lanes[error_lane].val_addr + 8 * 1500 + 40;
  uint64_t start = g_cycle;
  while (bench.err_reports == 0 && g_cycle - start < 100000) bench.step();
  CHECK(bench.err_reports == 1, "no read error reported");
  CHECK(bench.err_port == error_lane / 2 && bench.err_port == bench.error_port, "read error port %d",
        bench.err_port);
  CHECK(bench.err_addr == bench.error_burst, "read error address 0x%llx for burst 0x%llx",
        (unsigned long long)bench.err_addr, (unsigned long long)bench.error_burst);
  std::printf("  error in lane %d reported on port %d at 0x%llx\n", error_lane, bench.err_port, (unsigned long long)bench.err_addr);

  // Later values of the lane must stay aligned, so keep checking past the error
  uint64_t past = std::min<uint64_t>(1500 + 300, bench.lanes[error_lane].nnz);
  while (bench.sinks[error_lane].val_done < past && g_cycle - start < 200000) bench.step();
  CHECK(bench.sinks[error_lane].val_done >= past, "lane %d stalled after the read error", error_lane);
  std::printf("  lane %d delivered %llu values past the failing burst\n", error_lane,
              (unsigned long long)(bench.sinks[error_lane].val_done - 1500));
  abort_and_drain(bench);

  CHECK(bench.dsc_beats > 0, "no descriptor read completed");
  bench.settings.error_addr = ~0ULL;
  return run_job_after_abort(bench);
}

// RLAST early or late on one value stream or table burst in mid-job, then
// abort and a clean job. The burst reads as an error response on the beat
// with the wrong framing, and every later beat stays in its own burst.
bool test_rlast(bool table, bool early) {
  const char* where = table ? "table" : "stream";
  std::printf("rlast: %s RLAST on a %s burst in mid-job, abort and recovery\n", early ? "early" : "late", where);
  Bench bench(kSeed * 16 + (table ? 13 : 17) + (early ? 0 : 2));
  bench.settings.random_latency = true;
  bench.settings.gaps = true;
  bench.side_traffic = true;
  bench.side_requests = 1000;
  bench.reset(4);
  bench.make_job(false, 4000, 3, false);
  int lane = int(bench.rng() % kLanes);
  bench.settings.frame = early ? Settings::kEarly : Settings::kLate;
  bench.settings.frame_table = table;
  if (table) {
    bench.settings.frame_lo = 0x74000000ULL;
    bench.settings.frame_hi = 0x78000000ULL;
  } else {
    bench.settings.frame_lo = bench.lanes[lane].val_addr + 8 * 1500;
    bench.settings.frame_hi = bench.lanes[lane].val_addr + 8 * bench.lanes[lane].nnz;
  }

  // Read error reported once, for the misframed burst
  uint64_t start = g_cycle;
  while (bench.err_reports == 0 && g_cycle - start < 100000) bench.step();
  CHECK(bench.frame_burst != ~0ULL, "no %s burst was misframed", where);
  CHECK(bench.err_reports == 1, "no read error reported");
  CHECK(bench.err_port == bench.frame_port, "read error port %d for port %d", bench.err_port, bench.frame_port);
  CHECK(bench.err_addr == bench.frame_burst, "read error address 0x%llx for burst 0x%llx",
        (unsigned long long)bench.err_addr, (unsigned long long)bench.frame_burst);
  std::printf("  read error reported on port %d at 0x%llx\n", bench.err_port, (unsigned long long)bench.err_addr);

  // Later beats must stay in their own bursts, so keep checking past the error
  if (table) {
    uint64_t past = bench.tbl_beats + 20;
    while (bench.tbl_beats < past && g_cycle - start < 200000) bench.step();
    CHECK(bench.tbl_beats >= past, "table beats stalled after the misframed burst");
    std::printf("  20 table beats checked past the misframed burst\n");
  } else {
    uint64_t past = std::min<uint64_t>(1500 + 300, bench.lanes[lane].nnz);
    while (bench.sinks[lane].val_done < past && g_cycle - start < 200000) bench.step();
    CHECK(bench.sinks[lane].val_done >= past, "lane %d stalled after the misframed burst", lane);
    std::printf("  lane %d delivered %llu values past the start of the region\n", lane,
                (unsigned long long)(bench.sinks[lane].val_done - 1500));
  }
  CHECK(bench.ready_low == bench.ready_low_expect, "RREADY low %llu cycles, expected %llu",
        (unsigned long long)bench.ready_low, (unsigned long long)bench.ready_low_expect);
  std::printf("  RREADY low %llu cycles\n", (unsigned long long)bench.ready_low);
  abort_and_drain(bench);

  bench.settings.frame = Settings::kFramed;
  return run_job_after_abort(bench);
}

// Reset in mid-traffic, then an access in the first cycle after reset
bool test_reset() {
  std::printf("reset: reset in mid-traffic, access in the first cycle after it\n");
  Bench bench(kSeed * 16 + 11);
  bench.settings.random_latency = true;
  bench.settings.gaps = true;
  bench.side_traffic = true;
  bench.side_requests = 1000;
  bench.reset(4);
  bench.make_job(true, 3000, 2, false);
  for (int i = 0; i < 1500; i++) bench.step();
  CHECK(bench.outstanding > 0, "no traffic when reset was applied");
  std::printf("  reset with %d bursts outstanding\n", bench.outstanding);
  bench.reset(3);

  // New job programmed from the first cycle after reset
  bench.dsc_expect.clear();
  bench.dsc_last.clear();
  bench.clear_job_expect();
  bench.side_requests = 20;
  bench.make_job(false, 2000, 3, false);
  bench.step();
  CHECK(bench.lane_program == 1, "lane base not taken in the first cycle after reset");
  return bench.run_until_done(200000, "after reset");
}

}  // namespace

// Usage: Vtb <test or all> <seed file>
int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  if (argc < 3) {
    std::printf("usage: %s <rate|window|bulk|random|slverr|rlast|reset|all> <seed file>\nFAIL\n", argv[0]);
    return 1;
  }
  std::string only = argv[1];
  if (only == "all") only.clear();
  std::vector<uint64_t> seeds;
  std::ifstream seed_file(argv[2]);
  std::string line;
  while (std::getline(seed_file, line)) {
    if (!line.empty() && line[0] != '#') seeds.push_back(std::stoull(line, nullptr, 0));
  }
  if (seeds.empty()) {
    std::printf("no seeds read from %s\nFAIL\n", argv[2]);
    return 1;
  }
  std::printf("fetch testbench: %d lanes, %d read ports, %zu seeds\n", kLanes, kPorts, seeds.size());
  kSeed = seeds[0];
  if (only.empty() || only == "rate") test_rate();
  if (only.empty() || only == "window") test_window();
  if (only.empty() || only == "bulk") test_bulk();
  bool seeded = only.empty() || only == "random" || only == "slverr" || only == "rlast" || only == "reset";
  for (uint64_t seed : seeds) {
    if (!seeded) break;
    kSeed = seed;
    std::printf("seed %llu\n", (unsigned long long)seed);
    if (only.empty() || only == "random") {
      test_random(true, kSeed * 16 + 1);
      test_random(false, kSeed * 16 + 2);
    }
    if (only.empty() || only == "slverr") test_slverr();
    if (only.empty() || only == "rlast") {
      test_rlast(false, true);
      test_rlast(false, false);
      test_rlast(true, true);
      test_rlast(true, false);
    }
    if (only.empty() || only == "reset") test_reset();
  }
  if (g_failures) {
    std::printf("FAIL: %d errors\n", g_failures);
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
