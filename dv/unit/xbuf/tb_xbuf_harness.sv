// x buffer test harness

`include "mw_defs.vh"

module tb_xbuf_harness #(
    parameter string NAME = "large8",
    parameter int LANES = 8,
    parameter int RD_PORTS = 4,
    parameter int TILE_ENTRIES = 16384,
    parameter int SEED = 1,
    parameter int RATE_CYCLES = 20000,
    parameter int TILE_CYCLES = 1562
) (
    input  logic clk,
    output logic finished,
    output logic failed
);

  localparam int XA_W = `MW_XADDR_W;
  localparam int DW = `MW_AXI_DATA_W;
  localparam int FP_W = `MW_FP_W;
  localparam int MIN_RATE_PERMILLE = 970;
  localparam int X_REPLICAS = (LANES + 7) / 8;
  localparam int REPLICA_LANES = LANES / X_REPLICAS;
  localparam int BIT_W = `MW_ECC_BIT_W;
  localparam int HALF = TILE_ENTRIES / 2;
  localparam int X_BANKS = (TILE_ENTRIES > `MW_SMALL_TILE) ? 16 : 8;
  localparam int SLICES = TILE_ENTRIES / X_BANKS / 256;
  localparam int SLICE_SPAN = TILE_ENTRIES / SLICES;

  // Address patterns of the lanes
  localparam int UNIFORM = 0;
  localparam int HOT = 1;
  localparam int DENSE = 2;

  typedef struct packed {
    logic [DW-1:0]   data;
    logic [XA_W-1:0] entry;
    logic [3:0]      count;
  } beat_t;

  // DUT signals
  logic                     rst_n;
  logic [        LANES-1:0] xreq_valid;
  logic [        LANES-1:0] xreq_ready;
  logic [   LANES*XA_W-1:0] xreq_addr;
  logic [        LANES-1:0] xrsp_valid;
  logic [        LANES-1:0] xrsp_ready;
  logic [   LANES*FP_W-1:0] xrsp_data;
  logic                     xload_fire;
  logic [         XA_W-1:0] xload_count;
  logic [         XA_W-1:0] xload_base;
  logic                     sleep_en;
  logic                     job_start;
  logic [         XA_W-1:0] xext_lo;
  logic [         XA_W-1:0] xext_hi;
  logic [     RD_PORTS-1:0] xld_valid;
  logic [     RD_PORTS-1:0] xld_ready;
  logic [  RD_PORTS*DW-1:0] xld_data;
  logic [RD_PORTS*XA_W-1:0] xld_entry;
  logic [   RD_PORTS*4-1:0] xld_count;
  logic                     xload_done;
  logic                     job_prec;
  logic                     abort;
  logic                     idle;
  logic [              1:0] ecc_inject;
  logic [        BIT_W-1:0] ecc_inject_bit0;
  logic [        BIT_W-1:0] ecc_inject_bit1;
  logic [         XA_W-1:0] ecc_inject_entry;
  logic                     inject_done;
  logic [`MW_ECC_CNT_W-1:0] ecc_corr;
  logic                     ecc_err_valid;
  logic [         XA_W-1:0] ecc_err_entry;

  mw_xbuf #(
      .LANES       (LANES),
      .RD_PORTS    (RD_PORTS),
      .TILE_ENTRIES(TILE_ENTRIES)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_xreq_valid    (xreq_valid),
      .s_xreq_ready    (xreq_ready),
      .s_xreq_addr     (xreq_addr),
      .m_xrsp_valid    (xrsp_valid),
      .m_xrsp_ready    (xrsp_ready),
      .m_xrsp_data     (xrsp_data),
      .s_xload_fire    (xload_fire),
      .s_xload_count   (xload_count),
      .s_xload_base    (xload_base),
      .sleep_en        (sleep_en),
      .job_start       (job_start),
      .s_xext_lo       (xext_lo),
      .s_xext_hi       (xext_hi),
      .s_xld_valid     (xld_valid),
      .s_xld_ready     (xld_ready),
      .s_xld_data      (xld_data),
      .s_xld_entry     (xld_entry),
      .s_xld_count     (xld_count),
      .m_xload_done    (xload_done),
      .ecc_inject      (ecc_inject),
      .ecc_inject_bit0 (ecc_inject_bit0),
      .ecc_inject_bit1 (ecc_inject_bit1),
      .ecc_inject_entry(ecc_inject_entry),
      .m_inject_done   (inject_done),
      .m_ecc_corr      (ecc_corr),
      .m_ecc_err_valid (ecc_err_valid),
      .m_ecc_err_entry (ecc_err_entry),
      .job_prec        (job_prec),
      .abort           (abort),
      .idle            (idle)
  );

  // Test state
  logic   [ FP_W-1:0] tile            [TILE_ENTRIES];
  logic   [ FP_W-1:0] expect_q        [       LANES] [$];
  int                 expect_addr_q   [       LANES] [$];
  beat_t              beat_q          [    RD_PORTS] [$];
  longint             accepted        [       LANES];
  longint             returned        [       LANES];
  int                 errors;
  int                 done_pulses;
  int                 req_percent;
  int                 rsp_percent;
  int                 beat_percent;
  int                 addr_low;
  int                 addr_span;
  bit                 lanes_on;
  longint             cycle;
  int                 pattern;
  int                 hot_entry;
  bit                 ecc_expected;
  longint             corrected_total;
  int                 inject_pulses;
  int                 err_pulses;
  int                 err_entry_seen;
  logic   [LANES-1:0] direct_req;
  int                 direct_addr;
  bit                 hold_lane       [       LANES];
  bit                 ext_follow;
  longint             asleep_cycles;
  longint             done_cycles     [$];
  longint             inject_cycle;

  // Stop at the first error with +stop_at_failure, as a mutant run does
  task automatic fail(input string msg);
    errors++;
    if (errors <= 10) $display("[%s] ERROR cycle %0d: %s", NAME, cycle, msg);
    if ($test$plusargs("stop_at_failure")) begin
      $display("FAIL: x buffer unit test, stopped at the first error");
      $finish;
    end
  endtask

  // Lanes: request, check returns in order
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      if (xreq_ready != 0) fail("x request ready in reset");
      if (xrsp_valid != 0) fail("x return valid in reset");
      if (xld_ready != 0) fail("load beat ready in reset");
      for (int l = 0; l < LANES; l++) begin
        expect_q[l].delete();
        expect_addr_q[l].delete();
      end
    end
    for (int l = 0; l < LANES; l++) begin
      logic [XA_W-1:0] addr;
      addr = xreq_addr[l*XA_W+:XA_W];
      if (rst_n && xreq_valid[l] && xreq_ready[l]) begin
        accepted[l]++;
        if (!abort) begin
          expect_q[l].push_back(tile[addr]);
          expect_addr_q[l].push_back(int'(addr));
        end
      end
      if (abort) begin
        expect_q[l].delete();
        expect_addr_q[l].delete();
      end else if (rst_n && xrsp_valid[l] && xrsp_ready[l]) begin
        returned[l]++;
        if (hold_lane[l]) fail($sformatf("lane %0d: return after an uncorrectable read", l));
        if (expect_q[l].size() == 0) begin
          fail($sformatf("lane %0d: return with no request outstanding", l));
        end else begin
          logic [FP_W-1:0] want;
          int want_addr;
          want = expect_q[l].pop_front();
          want_addr = expect_addr_q[l].pop_front();
          if (xrsp_data[l*FP_W+:FP_W] !== want)
            fail($sformatf(
                 "lane %0d: entry %0d got %h, expected %h",
                 l,
                 want_addr,
                 xrsp_data[l*FP_W+:FP_W],
                 want
                 ));
        end
      end
      if (!xreq_valid[l] || (rst_n && xreq_ready[l])) begin
        if (direct_req[l]) begin
          xreq_valid[l] <= 1'b1;
          xreq_addr[l*XA_W+:XA_W] <= XA_W'(direct_addr);
          direct_req[l] <= 1'b0;
        end else begin
          xreq_valid[l] <= lanes_on && (($urandom % 100) < req_percent);
          if (pattern == HOT || (pattern == DENSE && ($urandom % 2) == 0)) begin
            xreq_addr[l*XA_W+:XA_W] <= XA_W'(hot_entry);
          end else begin
            xreq_addr[l*XA_W+:XA_W] <= XA_W'(addr_low + ($urandom % addr_span));
          end
        end
      end
      xrsp_ready[l] <= ($urandom % 100) < rsp_percent;
    end
  end

  // Count the reads of bank 0 in replica 0, the bank of the hot entry
  longint bank_reads;
  always @(posedge clk) begin
    if (rst_n && u_dut.g_replica[0].u_replica.g_bank[0].read_en_reg)
      bank_reads <= bank_reads + 1;
  end

  // SECDED: count corrections, take reports, clear the injection when applied
  always @(posedge clk) begin
    if (rst_n) begin
      corrected_total <= corrected_total + longint'(ecc_corr);
      if (inject_done) begin
        inject_pulses <= inject_pulses + 1;
        inject_cycle  <= cycle;
        ecc_inject <= 2'b00;
      end
      if (ecc_err_valid) begin
        err_pulses <= err_pulses + 1;
        err_entry_seen <= int'(ecc_err_entry);
      end
      if (!ecc_expected && (ecc_corr != 0 || ecc_err_valid))
        fail($sformatf(
             "SECDED report with no injection (%0d corrected, error %0b)", ecc_corr, ecc_err_valid
             ));
    end
  end

  // Fetch: deal load beats over the ports
  always @(posedge clk) begin
    if (xload_done) begin
      done_pulses++;
      done_cycles.push_back(cycle);
    end
    for (int p = 0; p < RD_PORTS; p++) begin
      bit fire;
      fire = rst_n && xld_valid[p] && xld_ready[p];
      if (fire && beat_q[p].size() != 0) void'(beat_q[p].pop_front());
      if (!xld_valid[p] || fire || !rst_n) begin
        if (rst_n && beat_q[p].size() != 0 && (($urandom % 100) < beat_percent)) begin
          xld_valid[p] <= 1'b1;
          xld_data[p*DW+:DW] <= beat_q[p][0].data;
          xld_entry[p*XA_W+:XA_W] <= beat_q[p][0].entry;
          xld_count[p*4+:4] <= beat_q[p][0].count;
        end else begin
          xld_valid[p] <= 1'b0;
        end
      end
    end
  end

  // Count the slice cycles spent asleep
  always @(posedge clk) begin
    if (rst_n) asleep_cycles <= asleep_cycles + longint'($countones(u_dut.sleep_reg));
  end

  // Fill part of the tile and cut it into beats
  task automatic load(input int base, input int count, input bit prec);
    int per_beat;
    int per_chunk;
    per_beat  = (prec == `MW_PREC_B32) ? 8 : 4;
    per_chunk = per_beat * 8;

    // Request the load, beats follow the handshake
    job_prec    <= prec;
    xload_fire  <= 1'b1;
    xload_count <= XA_W'(count);
    xload_base  <= XA_W'(base);
    @(posedge clk);
    xload_fire <= 1'b0;

    // Set the extent of the loaded half a cycle after the request, as the sequencer does
    if (ext_follow) begin
      if (base >= HALF) xext_hi <= XA_W'(count);
      else xext_lo <= XA_W'(count);
    end
    for (int e = 0; e < count; e += per_beat) begin
      beat_t beat;
      int n;
      n = (count - e < per_beat) ? count - e : per_beat;
      beat.data = '0;
      beat.entry = XA_W'(base + e);
      beat.count = 4'(n);
      for (int i = 0; i < n; i++) begin
        logic [FP_W-1:0] value;
        value = {$urandom, $urandom};
        if (prec == `MW_PREC_B32) begin
          value[63:32] = 32'h0;
          beat.data[i*32+:32] = value[31:0];
        end else begin
          beat.data[i*64+:64] = value;
        end
        tile[base+e+i] = value;
      end
      beat_q[(e/per_chunk)%RD_PORTS].push_back(beat);
    end
  endtask

  task automatic wait_load(input int limit);
    int start;
    int waited;
    start  = done_pulses;
    waited = 0;
    while (done_pulses == start && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    @(posedge clk);
    if (done_pulses != start + 1) fail($sformatf("load done pulses %0d", done_pulses - start));
    for (int p = 0; p < RD_PORTS; p++)
      if (beat_q[p].size() != 0) fail($sformatf("load done with beats left on port %0d", p));
    $display("[%s] load done after %0d cycles", NAME, waited);
  endtask

  // Wait for the done pulses of several loads in flight
  task automatic wait_loads(input int loads, input int limit);
    int start;
    int waited;
    start  = done_pulses;
    waited = 0;
    while (done_pulses < start + loads && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    @(posedge clk);
    if (done_pulses != start + loads)
      fail($sformatf("%0d load done pulses, expected %0d", done_pulses - start, loads));
    for (int p = 0; p < RD_PORTS; p++)
      if (beat_q[p].size() != 0) fail($sformatf("loads done with beats left on port %0d", p));
    $display("[%s] %0d loads done after %0d cycles", NAME, loads, waited);
  endtask

  // Drop the beats that the fetch would flush
  task automatic flush_beats();
    for (int p = 0; p < RD_PORTS; p++) beat_q[p].delete();
    xld_valid <= '0;
  endtask

  task automatic run(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic drain();
    int waited;
    lanes_on    <= 1'b0;
    rsp_percent <= 100;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while ((!idle || xreq_valid != 0) && waited < 1000);
    run(4);
    for (int l = 0; l < LANES; l++)
      if (expect_q[l].size() != 0)
        fail($sformatf("lane %0d: %0d returns missing", l, expect_q[l].size()));
    if (!idle) fail("not idle after drain");
  endtask

  task automatic reset(input int cycles);
    rst_n <= 1'b0;
    run(cycles);
    rst_n <= 1'b1;
  endtask

  task automatic traffic(input int low, input int span, input int req, input int rsp);
    addr_low    <= low;
    addr_span   <= span;
    req_percent <= req;
    rsp_percent <= rsp;
    pattern     <= UNIFORM;
    lanes_on    <= 1'b1;
  endtask

  // Every lane requests every cycle; report the lowest lane's rate
  task automatic measure_rate(input string label, input int kind, input int hot, input int low,
                              input int span);
    longint start_count[LANES];
    longint start_reads;
    int min_permille;
    $display("[%s] rate, %s: every lane requests every cycle for %0d cycles", NAME, label,
             RATE_CYCLES);
    traffic(low, span, 100, 100);
    pattern   <= kind;
    hot_entry <= hot;
    run(200);
    for (int l = 0; l < LANES; l++) start_count[l] = accepted[l];
    start_reads = bank_reads;
    run(RATE_CYCLES);

    // Without merging every request would take a read of its own
    if (kind == HOT) begin
      longint served;
      served = 0;
      for (int l = 0; l < REPLICA_LANES; l++) served += accepted[l] - start_count[l];
      $display("[%s] hot column: replica 0 served %0d requests with %0d reads of the bank", NAME,
               served, bank_reads - start_reads);
      if ((bank_reads - start_reads) * (REPLICA_LANES / 2) > served)
        fail("hot column reads not merged");
    end
    min_permille = 1000;
    for (int l = 0; l < LANES; l++) begin
      int permille;
      permille = int'((accepted[l] - start_count[l]) * 1000 / RATE_CYCLES);
      if (permille < min_permille) min_permille = permille;
    end
    $display("[%s] lowest lane rate, %s: %0d.%03d requests per cycle (need 0.%0d)", NAME, label,
             min_permille / 1000, min_permille % 1000, MIN_RATE_PERMILLE);
    if (min_permille < MIN_RATE_PERMILLE) fail($sformatf("grant rate below target, %s", label));
    drain();
  endtask

  // Load one half while every lane reads the other every cycle
  // The block benchmark needs one half-tile load per column tile, so the load
  // must finish within the tile's time while the lanes keep their rate.
  task automatic measure_load(input int base, input int read_low);
    longint start_count[LANES];
    longint start_cycle;
    longint load_cycles;
    int min_permille;
    $display("[%s] load of %0d entries at %0d under reads of the other half, tile time %0d cycles",
             NAME, HALF, base, TILE_CYCLES);
    traffic(read_low, HALF, 100, 100);
    run(200);
    for (int l = 0; l < LANES; l++) start_count[l] = accepted[l];
    start_cycle = cycle;
    load(base, HALF, `MW_PREC_B64);
    load_cycles = -1;
    while (cycle - start_cycle < TILE_CYCLES || load_cycles < 0) begin
      @(posedge clk);
      if (xload_done && load_cycles < 0) load_cycles = cycle - start_cycle;
    end
    min_permille = 1000;
    for (int l = 0; l < LANES; l++) begin
      int permille;
      permille = int'((accepted[l] - start_count[l]) * 1000 / (cycle - start_cycle));
      if (permille < min_permille) min_permille = permille;
    end
    $display("[%s] load done after %0d cycles (need at most %0d); lowest lane rate %0d.%03d (need 0.%0d)",
             NAME, load_cycles, TILE_CYCLES, min_permille / 1000, min_permille % 1000,
             MIN_RATE_PERMILLE);
    if (load_cycles > TILE_CYCLES) fail("half-tile load slower than a tile");
    if (min_permille < MIN_RATE_PERMILLE) fail("grant rate below target during a load");
    drain();
  endtask

  // One request from one lane while the others are quiet
  task automatic single_read(input int lane, input int entry);
    longint base_count;
    int waited;
    base_count  = returned[lane];
    direct_addr = entry;
    direct_req[lane] <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (returned[lane] == base_count && waited < 100);
    if (returned[lane] == base_count)
      fail($sformatf("lane %0d: no return for entry %0d", lane, entry));
  endtask

  // Arm an injection and load the beat that holds the entry
  task automatic inject(input int entry, input bit double, input int bit0, input int bit1);
    int start;
    start = inject_pulses;
    ecc_inject_entry <= XA_W'(entry);
    ecc_inject_bit0  <= BIT_W'(bit0);
    ecc_inject_bit1  <= BIT_W'(bit1);
    ecc_inject       <= double ? 2'b10 : 2'b01;
    run(3);

    // A load that misses the entry leaves the injection armed
    load(entry ^ 64, 8, `MW_PREC_B64);
    wait_load(1000);
    if (inject_pulses != start) fail("injection applied to another entry");
    load(entry, 4, `MW_PREC_B64);
    wait_load(1000);
    run(4);
    if (inject_pulses != start + 1)
      fail($sformatf("%0d injection pulses for one request", inject_pulses - start));
    if (ecc_inject != 0) fail("injection not applied");
  endtask

  // Corrected single flips, then uncorrectable double flips in every replica
  task automatic ecc_checks();
    int entry;
    int bit0;
    int bit1;
    longint base_count;
    ecc_expected = 1'b1;
    for (int trial = 0; trial < 3; trial++) begin
      entry = ($urandom % (TILE_ENTRIES / 4)) * 4;
      bit0  = (trial == 0) ? 70 : int'($urandom % `MW_ECC_W);
      $display("[%s] SECDED: single flip of bit %0d in entry %0d", NAME, bit0, entry);
      inject(entry, 1'b0, bit0, 0);

      // Every lane reads it once, one corrected word each
      for (int l = 0; l < LANES; l++) begin
        base_count = corrected_total;
        single_read(l, entry);
        run(3);
        if (corrected_total != base_count + 1)
          fail($sformatf("lane %0d: %0d corrections for one read", l, corrected_total - base_count
               ));
      end

      // Then every lane reads it at once, merged per replica
      base_count = corrected_total;
      traffic(0, TILE_ENTRIES, 100, 100);
      pattern   <= DENSE;
      hot_entry <= entry;
      run(500);
      drain();
      $display("[%s] SECDED: %0d corrected words under traffic", NAME,
               corrected_total - base_count);
      if (corrected_total == base_count) fail("no corrections under traffic");
      if (err_pulses != 0) fail("uncorrectable report for a single flip");

      // Rewrite the entry cleanly
      load(entry, 4, `MW_PREC_B64);
      wait_load(1000);
      run(4);
    end

    entry = ($urandom % (TILE_ENTRIES / 4)) * 4;
    bit0  = int'($urandom % `MW_ECC_W);
    bit1  = (bit0 + 1 + int'($urandom % (`MW_ECC_W - 1))) % `MW_ECC_W;
    $display("[%s] SECDED: double flip of bits %0d and %0d in entry %0d", NAME, bit0, bit1, entry);
    inject(entry, 1'b1, bit0, bit1);
    for (int rep = 0; rep < X_REPLICAS; rep++) begin
      int lane;
      int start;
      lane = rep * REPLICA_LANES + int'($urandom % REPLICA_LANES);
      start = err_pulses;
      hold_lane[lane] = 1'b1;
      direct_addr = entry;
      direct_req[lane] <= 1'b1;
      run(30);
      if (err_pulses != start + 1)
        fail($sformatf("replica %0d: %0d uncorrectable reports", rep, err_pulses - start));
      else if (err_entry_seen != entry)
        fail($sformatf("replica %0d: reported entry %0d", rep, err_entry_seen));
      else
        $display(
            "[%s] SECDED: replica %0d lane %0d reported entry %0d, return held",
            NAME,
            rep,
            lane,
            err_entry_seen
        );

      // The sequencer aborts the job
      abort <= 1'b1;
      run(3);
      abort <= 1'b0;
      hold_lane[lane] = 1'b0;
      run(3);
      if (!idle) fail("not idle after the abort");
    end

    // Rewrite the entry cleanly
    load(entry, 4, `MW_PREC_B64);
    wait_load(1000);
    run(4);
    ecc_expected = 1'b0;
  endtask

  // Start a job with the sleep enable given; the sequencer clears the extents
  task automatic start_job(input bit sleep);
    sleep_en  <= sleep;
    job_start <= 1'b1;
    @(posedge clk);
    job_start <= 1'b0;
    xext_lo   <= '0;
    xext_hi   <= '0;
    run(3);
  endtask

  // Compare the sleeping slices with the extents
  task automatic check_sleep(input string label, input bit sleep);
    logic [SLICES-1:0] expected;
    for (int s = 0; s < SLICES; s++) begin
      int first;
      bit used;
      first = s * SLICE_SPAN;
      used = (first < int'(xext_lo)) || (first >= HALF && first - HALF < int'(xext_hi));
      expected[s] = sleep && !used;
    end
    if (u_dut.sleep_reg !== expected)
      fail($sformatf("%s: slices asleep %b, expected %b", label, u_dut.sleep_reg, expected));
    else $display("[%s] sleep %0d, %s: slices asleep %b", NAME, sleep, label, expected);
  endtask

  // Narrow loads into alternating halves, each into a half that sleeps while
  // the lanes read the other one, then reads of words kept through sleep
  task automatic sleep_checks(input bit sleep);
    int n0;
    int n1;
    int n2;
    int n3;
    longint start_asleep;
    longint start_cycle;
    $display("[%s] bank sleep %s: narrow loads into both halves under reads", NAME,
             sleep ? "on" : "off");
    drain();
    start_job(sleep);
    start_asleep = asleep_cycles;
    start_cycle = cycle;
    check_sleep("no extent", sleep);

    // Lower half, within its first slice
    n0 = 1 + int'($urandom % SLICE_SPAN);
    load(0, n0, `MW_PREC_B64);
    wait_load(4 * TILE_ENTRIES);
    run(2);
    check_sleep($sformatf("lower half loaded with %0d entries", n0), sleep);
    traffic(0, n0, 100, 90);
    run(200);

    // Upper half while the lanes read the lower one
    n1 = (SLICE_SPAN < HALF) ? SLICE_SPAN + 1 + int'($urandom % (HALF - SLICE_SPAN)) :
        1 + int'($urandom % HALF);
    load(HALF, n1, `MW_PREC_B32);
    wait_load(4 * TILE_ENTRIES);
    run(300);
    check_sleep($sformatf("upper half loaded with %0d entries", n1), sleep);

    // Free the lower half once the lanes are done with it
    drain();
    xext_lo <= '0;
    run(3);
    check_sleep("lower half freed", sleep);
    traffic(HALF, n1, 100, 90);
    run(200);

    // Lower half again while the lanes read the upper one
    n2 = 1 + int'($urandom % HALF);
    load(0, n2, `MW_PREC_B64);
    wait_load(4 * TILE_ENTRIES);
    run(300);
    drain();
    xext_hi <= '0;
    run(3);
    check_sleep($sformatf("upper half freed, lower half loaded with %0d entries", n2), sleep);
    traffic(0, n2, 100, 90);
    run(300);
    drain();

    // Wake the upper half by its extent alone and read the words it kept
    xext_hi <= XA_W'(n1);
    run(2);
    check_sleep("upper half woken without a load", sleep);
    traffic(HALF, n1, 90, 90);
    run(300);
    drain();

    // Load a sleeping lower half with its extent applied only after the load
    xext_lo <= '0;
    run(3);
    check_sleep("lower half freed again", sleep);
    n3 = 1 + int'($urandom % HALF);
    ext_follow = 1'b0;
    load(0, n3, `MW_PREC_B64);
    wait_load(4 * TILE_ENTRIES);
    ext_follow = 1'b1;
    run(10);
    check_sleep($sformatf("lower half loaded with %0d entries, extent not yet set", n3), sleep);
    xext_lo <= XA_W'(n3);
    run(2);
    traffic(0, n3, 100, 90);
    run(300);

    // Abort in mid-traffic; the lanes stop and the extents clear a cycle later
    abort <= 1'b1;
    lanes_on <= 1'b0;
    @(posedge clk);
    xext_lo <= '0;
    xext_hi <= '0;
    run(4);
    abort <= 1'b0;
    run(20);
    if (!idle) fail("not idle after the abort");
    check_sleep("after the abort", sleep);
    $display("[%s] bank sleep %s: %0d of %0d slice cycles asleep", NAME, sleep ? "on" : "off",
             asleep_cycles - start_asleep, (cycle - start_cycle) * SLICES);
    if (sleep && asleep_cycles == start_asleep) fail("no slice slept");
    if (!sleep && asleep_cycles != start_asleep) fail("a slice slept with sleep off");

    // Leave the whole tile loaded and awake for what follows
    start_job(1'b0);
    load(0, TILE_ENTRIES, `MW_PREC_B64);
    wait_load(4 * TILE_ENTRIES);
  endtask

  // Request a load into the lower half and, while it runs, one into the upper
  // half, which waits with its beats held until the first is done
  task automatic load_pair(input int count0, input int count1, input bit prec);
    load(0, count0, prec);
    run(1 + int'($urandom % 8));
    if (!u_dut.load_active_reg) fail("first load finished before the second was requested");
    load(HALF, count1, prec);
    run(1);
    if (!u_dut.wait_valid_reg) fail("second load not waiting behind the first");
  endtask

  // Two loads in flight, then reads of both halves
  task automatic second_load(input int count0, input int count1, input bit prec);
    int first_done;
    $display("[%s] second load in flight: %0d entries at 0, then %0d at %0d", NAME, count0,
             count1, HALF);
    first_done = done_cycles.size();
    load_pair(count0, count1, prec);
    wait_loads(2, 8 * TILE_ENTRIES);
    if (done_cycles.size() == first_done + 2 &&
        done_cycles[first_done+1] <= done_cycles[first_done])
      fail("second load done with the first");
    traffic(0, TILE_ENTRIES, 100, 90);
    run(1500);
    drain();
  endtask

  // Abort while the second load waits; nothing more is written or reported
  task automatic second_load_abort();
    int start;
    $display("[%s] abort while a second load waits", NAME);
    start = done_pulses;
    load_pair(HALF, HALF, `MW_PREC_B64);
    run(HALF / (RD_PORTS * 8));
    if (!u_dut.wait_valid_reg) fail("second load not waiting at the abort");
    abort <= 1'b1;
    flush_beats();
    run(3);
    abort <= 1'b0;
    run(20);
    if (done_pulses != start) fail("load done pulse across an abort");
    if (u_dut.load_active_reg || u_dut.wait_valid_reg) fail("load state kept across an abort");
    if (!idle) fail("not idle after an abort with a load waiting");
    second_load(HALF, HALF, `MW_PREC_B64);
  endtask

  // Reset while the second load waits, then a load in the first cycle after it
  task automatic second_load_reset();
    int start;
    $display("[%s] reset while a second load waits", NAME);
    load_pair(HALF, HALF, `MW_PREC_B64);
    run(HALF / (RD_PORTS * 8));
    if (!u_dut.wait_valid_reg) fail("second load not waiting at the reset");
    rst_n <= 1'b0;
    flush_beats();
    run(2);
    rst_n <= 1'b1;
    start = done_pulses;
    load(0, HALF, `MW_PREC_B64);
    if (u_dut.wait_valid_reg) fail("load waiting after reset");
    wait_loads(1, 4 * TILE_ENTRIES);
    if (done_pulses != start + 1) fail("load after reset not done once");
    second_load(HALF, HALF, `MW_PREC_B64);
  endtask

  // Inject a single flip into an entry of the waiting load; it lands with that
  // load's write, after the first load is done
  task automatic second_load_inject();
    int entry;
    int bit0;
    int first_done;
    longint base_count;
    ecc_expected = 1'b1;
    entry = HALF + int'($urandom % HALF);
    bit0 = int'($urandom % `MW_ECC_W);
    $display("[%s] SECDED: single flip of bit %0d in entry %0d of a waiting load", NAME, bit0,
             entry);
    ecc_inject_entry <= XA_W'(entry);
    ecc_inject_bit0  <= BIT_W'(bit0);
    ecc_inject       <= 2'b01;
    run(3);
    first_done = done_cycles.size();
    inject_cycle = -1;
    load_pair(HALF, HALF, `MW_PREC_B64);
    wait_loads(2, 8 * TILE_ENTRIES);
    run(4);
    if (ecc_inject != 0) fail("injection into the waiting load not applied");
    else if (done_cycles.size() != first_done + 2 || inject_cycle <= done_cycles[first_done] ||
             inject_cycle > done_cycles[first_done+1])
      fail($sformatf("injection at cycle %0d, outside the second load", inject_cycle));
    base_count = corrected_total;
    single_read(0, entry);
    run(3);
    if (corrected_total != base_count + 1)
      fail($sformatf("%0d corrections for one read", corrected_total - base_count));
    load(entry & ~3, 4, `MW_PREC_B64);
    wait_load(1000);
    run(4);
    ecc_expected = 1'b0;
  endtask

  // A waiting load keeps its slices awake before any extent covers them
  task automatic second_load_sleep();
    int n1;
    logic [SLICES-1:0] expected;
    $display("[%s] bank sleep on with a second load waiting and no extents set", NAME);
    drain();
    start_job(1'b1);
    ext_follow = 1'b0;
    n1 = 1 + int'($urandom % ((SLICE_SPAN < HALF) ? SLICE_SPAN : HALF));
    load_pair(HALF, n1, `MW_PREC_B64);
    run(2);
    for (int sl = 0; sl < SLICES; sl++) begin
      expected[sl] = !((sl * SLICE_SPAN < HALF) || (sl * SLICE_SPAN == HALF));
    end
    if (!u_dut.wait_valid_reg) fail("second load not waiting at the sleep check");
    if (u_dut.sleep_reg !== expected)
      fail($sformatf("slices asleep %b with a load waiting, expected %b", u_dut.sleep_reg,
                     expected));
    else $display("[%s] slices asleep %b while %0d entries wait", NAME, expected, n1);
    wait_loads(2, 8 * TILE_ENTRIES);
    ext_follow = 1'b1;
    xext_lo <= XA_W'(HALF);
    xext_hi <= XA_W'(n1);
    run(2);
    traffic(HALF, n1, 100, 90);
    run(500);
    drain();
    start_job(1'b0);
  endtask

  initial begin
    void'($urandom(SEED));
    finished = 1'b0;
    failed = 1'b0;
    errors = 0;
    done_pulses = 0;
    cycle = 0;
    lanes_on = 1'b0;
    req_percent = 100;
    rsp_percent = 100;
    beat_percent = 100;
    addr_low = 0;
    addr_span = TILE_ENTRIES;
    rst_n = 1'b0;
    xreq_valid = '0;
    xreq_addr = '0;
    xrsp_ready = '0;
    xload_fire = 1'b0;
    xload_count = '0;
    xload_base = '0;
    sleep_en = 1'b0;
    job_start = 1'b0;
    xext_lo = '0;
    xext_hi = '0;
    ext_follow = 1'b1;
    asleep_cycles = 0;
    inject_cycle = -1;
    xld_valid = '0;
    xld_data = '0;
    xld_entry = '0;
    xld_count = '0;
    job_prec = `MW_PREC_B64;
    abort = 1'b0;
    pattern = UNIFORM;
    hot_entry = 0;
    ecc_expected = 1'b0;
    corrected_total = 0;
    bank_reads = 0;
    inject_pulses = 0;
    err_pulses = 0;
    err_entry_seen = 0;
    direct_req = '0;
    direct_addr = 0;
    ecc_inject = 2'b00;
    ecc_inject_bit0 = '0;
    ecc_inject_bit1 = '0;
    ecc_inject_entry = '0;
    for (int l = 0; l < LANES; l++) begin
      accepted[l]  = 0;
      returned[l]  = 0;
      hold_lane[l] = 1'b0;
    end

    // Load the whole tile in the first cycle after reset
    $display("[%s] %0d lanes, %0d ports, %0d entries", NAME, LANES, RD_PORTS, TILE_ENTRIES);
    run(4);
    rst_n <= 1'b1;
    load(0, TILE_ENTRIES, `MW_PREC_B64);
    wait_load(TILE_ENTRIES);

    // Measure the grant rates
    measure_rate("uniform random columns", UNIFORM, 0, 0, TILE_ENTRIES);
    measure_rate("hot column, every lane on entry 0", HOT, 0, 0, TILE_ENTRIES);
    measure_rate("dense column, half the requests on one entry", DENSE,
                 int'($urandom % TILE_ENTRIES), 0, TILE_ENTRIES);

    // Half-tile loads under reads, into each half in turn
    measure_load(HALF, 0);
    measure_load(0, HALF);

    // SECDED injection
    ecc_checks();

    // Random request and return stalls
    $display("[%s] backpressure on requests and returns", NAME);
    traffic(0, TILE_ENTRIES, 70, 60);
    beat_percent = 70;
    run(4000);

    // Load the upper half in binary32 while lanes read the lower half
    $display("[%s] binary32 load of the upper half under reads", NAME);
    traffic(0, TILE_ENTRIES / 2, 100, 100);
    run(50);
    load(TILE_ENTRIES / 2, TILE_ENTRIES / 2 - 3, `MW_PREC_B32);
    wait_load(4 * TILE_ENTRIES);
    traffic(0, TILE_ENTRIES, 90, 90);
    run(3000);

    // Reset in mid-traffic, requests held through it
    $display("[%s] reset in mid-traffic", NAME);
    run(37);
    reset(3);
    run(3000);

    // Reset in mid-load, then load again right after reset
    $display("[%s] reset in mid-load", NAME);
    drain();
    load(0, TILE_ENTRIES, `MW_PREC_B64);
    run(TILE_ENTRIES / 64);
    rst_n <= 1'b0;
    run(2);
    for (int p = 0; p < RD_PORTS; p++) beat_q[p].delete();
    rst_n <= 1'b1;
    load(0, TILE_ENTRIES, `MW_PREC_B64);
    wait_load(4 * TILE_ENTRIES);
    traffic(0, TILE_ENTRIES, 100, 80);
    run(3000);

    // Abort in mid-traffic
    $display("[%s] abort in mid-traffic", NAME);
    abort <= 1'b1;
    run(5);
    abort <= 1'b0;
    run(3000);

    // Bank sleep off, then on
    sleep_checks(1'b0);
    sleep_checks(1'b1);

    // Second load in flight, clean and with an injection, abort, reset and sleep
    start_job(1'b0);
    beat_percent = 100;
    second_load(HALF, HALF, `MW_PREC_B64);
    second_load(HALF - 5, HALF / 3, `MW_PREC_B32);
    beat_percent = 60;
    second_load(HALF, HALF - 1, `MW_PREC_B64);
    beat_percent = 100;
    second_load_inject();
    second_load_abort();
    second_load_reset();
    second_load_sleep();

    // Grant rate with every slice but one asleep
    start_job(1'b1);
    load(HALF, 1000, `MW_PREC_B64);
    wait_load(4 * TILE_ENTRIES);
    measure_rate("uniform random columns, sleep on, 1000 entries of the upper half", UNIFORM, 0,
                 HALF, 1000);
    start_job(1'b0);

    // Drain and count
    drain();
    for (int l = 0; l < LANES; l++) begin
      if (returned[l] == 0) fail($sformatf("lane %0d returned nothing", l));
    end
    $display("[%s] %0d errors", NAME, errors);
    failed   = (errors != 0);
    finished = 1'b1;
  end

endmodule
