// x buffer test harness

`include "mw_defs.vh"

module tb_xbuf_harness #(
    parameter string NAME = "large8",
    parameter int LANES = 8,
    parameter int RD_PORTS = 4,
    parameter int TILE_ENTRIES = 16384,
    parameter int SEED = 1,
    parameter int RATE_CYCLES = 20000
) (
    input  logic clk,
    output logic finished,
    output logic failed
);

  localparam int XA_W = `MW_XADDR_W;
  localparam int DW = `MW_AXI_DATA_W;
  localparam int FP_W = `MW_FP_W;
  localparam int MIN_RATE_PERMILLE = 970;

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
  logic [     RD_PORTS-1:0] xld_valid;
  logic [     RD_PORTS-1:0] xld_ready;
  logic [  RD_PORTS*DW-1:0] xld_data;
  logic [RD_PORTS*XA_W-1:0] xld_entry;
  logic [   RD_PORTS*4-1:0] xld_count;
  logic                     xload_done;
  logic                     job_prec;
  logic                     abort;
  logic                     idle;

  mw_xbuf #(
      .LANES       (LANES),
      .RD_PORTS    (RD_PORTS),
      .TILE_ENTRIES(TILE_ENTRIES)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_xreq_valid (xreq_valid),
      .s_xreq_ready (xreq_ready),
      .s_xreq_addr  (xreq_addr),
      .m_xrsp_valid (xrsp_valid),
      .m_xrsp_ready (xrsp_ready),
      .m_xrsp_data  (xrsp_data),
      .s_xload_fire (xload_fire),
      .s_xload_count(xload_count),
      .s_xload_base (xload_base),
      .s_xld_valid  (xld_valid),
      .s_xld_ready  (xld_ready),
      .s_xld_data   (xld_data),
      .s_xld_entry  (xld_entry),
      .s_xld_count  (xld_count),
      .m_xload_done (xload_done),
      .job_prec     (job_prec),
      .abort        (abort),
      .idle         (idle)
  );

  // Test state
  logic   [FP_W-1:0] tile         [TILE_ENTRIES];
  logic   [FP_W-1:0] expect_q     [       LANES] [$];
  int                expect_addr_q[       LANES] [$];
  beat_t             beat_q       [    RD_PORTS] [$];
  longint            accepted     [       LANES];
  longint            returned     [       LANES];
  int                errors;
  int                done_pulses;
  int                req_percent;
  int                rsp_percent;
  int                beat_percent;
  int                addr_low;
  int                addr_span;
  bit                lanes_on;
  longint            cycle;

  task automatic fail(input string msg);
    errors++;
    if (errors <= 10) $display("[%s] ERROR cycle %0d: %s", NAME, cycle, msg);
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
        xreq_valid[l] <= lanes_on && (($urandom % 100) < req_percent);
        xreq_addr[l*XA_W+:XA_W] <= XA_W'(addr_low + ($urandom % addr_span));
      end
      xrsp_ready[l] <= ($urandom % 100) < rsp_percent;
    end
  end

  // Fetch: deal load beats over the ports
  always @(posedge clk) begin
    if (xload_done) done_pulses++;
    for (int p = 0; p < RD_PORTS; p++) begin
      bit fire;
      fire = rst_n && xld_valid[p] && xld_ready[p];
      if (fire) void'(beat_q[p].pop_front());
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
    lanes_on    <= 1'b1;
  endtask

  initial begin
    longint start_count[LANES];
    int min_permille;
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
    xld_valid = '0;
    xld_data = '0;
    xld_entry = '0;
    xld_count = '0;
    job_prec = `MW_PREC_B64;
    abort = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      accepted[l] = 0;
      returned[l] = 0;
    end

    // Load the whole tile in the first cycle after reset
    $display("[%s] %0d lanes, %0d ports, %0d entries", NAME, LANES, RD_PORTS, TILE_ENTRIES);
    run(4);
    rst_n <= 1'b1;
    load(0, TILE_ENTRIES, `MW_PREC_B64);
    wait_load(TILE_ENTRIES);

    // Measure the grant rate on uniform random columns
    $display("[%s] rate: every lane requests every cycle for %0d cycles", NAME, RATE_CYCLES);
    traffic(0, TILE_ENTRIES, 100, 100);
    run(200);
    for (int l = 0; l < LANES; l++) start_count[l] = accepted[l];
    run(RATE_CYCLES);
    min_permille = 1000;
    for (int l = 0; l < LANES; l++) begin
      int permille;
      permille = int'((accepted[l] - start_count[l]) * 1000 / RATE_CYCLES);
      $display("[%s] lane %0d rate %0d.%03d requests per cycle", NAME, l, permille / 1000,
               permille % 1000);
      if (permille < min_permille) min_permille = permille;
    end
    $display("[%s] lowest lane rate %0d.%03d (need 0.%0d)", NAME, min_permille / 1000,
             min_permille % 1000, MIN_RATE_PERMILLE);
    if (min_permille < MIN_RATE_PERMILLE) fail("grant rate below target");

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
