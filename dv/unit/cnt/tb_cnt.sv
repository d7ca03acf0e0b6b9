// Counter block test

`timescale 1ns / 1ps
`include "mw_defs.vh"
`include "mw_spmv_regs.svh"

module cnt_harness #(
    parameter int LANES    = 4,
    parameter int RD_PORTS = 2,
    parameter int ROUNDS   = 6,
    parameter int SEED     = 1
) (
    input  logic clk,
    input  logic start,
    output logic done,
    output int   errors
);

  localparam int CLASS_W = `MW_LCYC_W;
  localparam int ECC_W = `MW_ECC_CNT_W;

  logic                      rst_n = 1'b0;
  logic                      read_en = 1'b0;
  logic [              11:0] offset = '0;
  logic                      clear = 1'b0;
  logic                      hold = 1'b0;
  logic [               3:0] lane_sel = '0;
  logic [              31:0] rdata;
  logic                      hit;
  logic                      job_done = 1'b0;
  logic                      nnz_add_valid = 1'b0;
  logic [              63:0] nnz_add = '0;
  logic                      datapath_active = 1'b0;
  logic [      RD_PORTS-1:0] rd_beats = '0;
  logic                      wr_beat = 1'b0;
  logic [         ECC_W-1:0] xecc_corr = '0;
  logic [         ECC_W-1:0] yecc_corr = '0;
  logic [         ECC_W-1:0] xecc_uncorr = '0;
  logic [         ECC_W-1:0] yecc_uncorr = '0;
  logic [         LANES-1:0] lane_busy = '0;
  logic [LANES*CLASS_W-1:0] lane_class = '0;

  mw_cmd_cnt #(
      .LANES   (LANES),
      .RD_PORTS(RD_PORTS)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .read_en        (read_en),
      .offset         (offset),
      .clear          (clear),
      .hold           (hold),
      .lane_sel       (lane_sel),
      .rdata          (rdata),
      .hit            (hit),
      .job_done       (job_done),
      .nnz_add_valid  (nnz_add_valid),
      .nnz_add        (nnz_add),
      .datapath_active(datapath_active),
      .rd_beats       (rd_beats),
      .wr_beat        (wr_beat),
      .xecc_corr      (xecc_corr),
      .yecc_corr      (yecc_corr),
      .xecc_uncorr    (xecc_uncorr),
      .yecc_uncorr    (yecc_uncorr),
      .lane_busy      (lane_busy),
      .lane_class     (lane_class)
  );

  // Reference counts, in whole events
  longint unsigned ref_jobs, ref_nnz, ref_busy, ref_rd, ref_wr, ref_corr, ref_uncorr;
  longint unsigned ref_lane[LANES][4];
  logic [CLASS_W-1:0] class_before[LANES];
  bit events_on = 1'b0;

  // Event classes the hold test quiets or forces around the rise of hold
  bit quiet_registered = 1'b0;
  bit force_registered = 1'b0;
  bit quiet_lanes = 1'b0;

  // Byte and SECDED events as the block registers them, counted one edge later
  int unsigned pending_rd, pending_wr;
  longint unsigned pending_corr, pending_uncorr;

  task automatic clear_reference();
    ref_jobs = 0;
    ref_nnz = 0;
    ref_busy = 0;
    ref_rd = 0;
    ref_wr = 0;
    ref_corr = 0;
    ref_uncorr = 0;
    for (int l = 0; l < LANES; l++) for (int c = 0; c < 4; c++) ref_lane[l][c] = 0;
  endtask

  // Count as the block should, a lane class against the next cycle's busy
  // Nothing counts at an edge with clear or hold, and a registered event of that edge counts at the
  // next one unless it is cleared or held as well.
  always @(posedge clk) begin
    if (!rst_n) begin
      clear_reference();
      pending_rd = 0;
      pending_wr = 0;
      pending_corr = 0;
      pending_uncorr = 0;
      for (int l = 0; l < LANES; l++) class_before[l] = `MW_LCYC_STREAM;
    end else begin
      if (clear) clear_reference();
      if (!clear && !hold) begin
        ref_jobs += job_done;
        if (nnz_add_valid) ref_nnz += nnz_add;
        ref_busy += datapath_active;
        ref_rd += pending_rd;
        ref_wr += pending_wr;
        ref_corr += pending_corr;
        ref_uncorr += pending_uncorr;
        for (int l = 0; l < LANES; l++) if (lane_busy[l]) ref_lane[l][class_before[l]] += 1;
      end
      pending_rd = $countones(rd_beats);
      pending_wr = wr_beat;
      pending_corr = xecc_corr + yecc_corr;
      pending_uncorr = xecc_uncorr + yecc_uncorr;
      for (int l = 0; l < LANES; l++) class_before[l] = lane_class[l*CLASS_W+:CLASS_W];
    end
  end

  // Drive random events
  always @(negedge clk) begin
    if (events_on) begin
      job_done        <= ($urandom % 50) == 0;
      nnz_add_valid   <= ($urandom % 40) == 0;
      nnz_add         <= {$urandom, $urandom} >> ($urandom % 40);
      datapath_active <= ($urandom % 4) != 0;
      rd_beats        <= RD_PORTS'($urandom);
      wr_beat         <= ($urandom % 3) == 0;
      xecc_corr       <= ECC_W'(($urandom % 8 == 0) ? $urandom % 33 : 0);
      yecc_corr       <= ECC_W'(($urandom % 8 == 0) ? $urandom % 9 : 0);
      xecc_uncorr     <= ECC_W'(($urandom % 16 == 0) ? $urandom % 33 : 0);
      yecc_uncorr     <= ECC_W'(($urandom % 16 == 0) ? $urandom % 9 : 0);
      lane_busy       <= LANES'({$urandom, $urandom} | {$urandom, $urandom});
      lane_class      <= (LANES * CLASS_W)'({$urandom, $urandom});
    end else begin
      job_done        <= 1'b0;
      nnz_add_valid   <= 1'b0;
      datapath_active <= 1'b0;
      rd_beats        <= '0;
      wr_beat         <= 1'b0;
      xecc_corr       <= '0;
      yecc_corr       <= '0;
      xecc_uncorr     <= '0;
      yecc_uncorr     <= '0;
      lane_busy       <= '0;
    end

    // Override the registered classes and the lanes for the cycles around the rise of hold
    if (quiet_registered || force_registered) begin
      rd_beats    <= force_registered ? '1 : '0;
      wr_beat     <= force_registered;
      xecc_corr   <= ECC_W'(force_registered);
      yecc_corr   <= ECC_W'(force_registered);
      xecc_uncorr <= ECC_W'(force_registered);
      yecc_uncorr <= ECC_W'(force_registered);
    end
    if (quiet_lanes) lane_busy <= '0;
  end

  task automatic fail(string msg);
    $display("FAIL cnt %0d lanes: %s", LANES, msg);
    errors++;
  endtask

  // Read a register through the access port
  task automatic read_reg(input logic [11:0] where, output logic [31:0] value);
    @(negedge clk);
    offset  = where;
    read_en = 1'b1;
    #1;
    value = rdata;
    if (!hit) fail($sformatf("offset %03h not mapped", where));
    @(negedge clk);
    read_en = 1'b0;
  endtask

  task automatic expect_reg(input logic [11:0] where, input longint unsigned want, input string name);
    logic [31:0] value;
    read_reg(where, value);
    if (value !== want[31:0]) fail($sformatf("%s reads %08h, expected %08h", name, value, want[31:0]));
  endtask

  // High halves as the latches hold them after the last low read made outside a hold
  logic [31:0] latch_seen[logic [11:0]];

  // Read a 64-bit pair, low half first
  // While hold is high, a high half that equals the latch of the last low read before the hold is
  // also taken, because the interface specification does not say whether a read loads the latch
  // after a fatal stop.
  task automatic expect_pair(input logic [11:0] low, input logic [11:0] high, input longint unsigned want,
                             input string name);
    logic [31:0] value_low;
    logic [31:0] value_high;
    bit held;
    held = hold;
    read_reg(low, value_low);
    read_reg(high, value_high);
    if (!held) latch_seen[low] = value_high;
    if (held && value_low === want[31:0] && latch_seen.exists(low) && value_high === latch_seen[low] &&
        value_high !== want[63:32])
      return;
    if ({value_high, value_low} !== want)
      fail($sformatf("%s reads %016h, expected %016h", name, {value_high, value_low}, want));
  endtask

  task automatic settle();
    events_on = 1'b0;
    repeat (4) @(negedge clk);
  endtask

  // Drive random events for a number of cycles and let them settle
  task automatic run_events(input int cycles);
    events_on = 1'b1;
    repeat (cycles) @(negedge clk);
    settle();
  endtask

  // Pulse CNT_CLEAR for one cycle
  task automatic pulse_clear();
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
  endtask

  // Read the high half of a pair whose low half was read earlier
  // The high half must still hold the latch that the low read loaded, whatever the counter did since.
  task automatic expect_latched(input logic [11:0] high, input logic [31:0] value_low, input longint unsigned want,
                                input string name);
    logic [31:0] value_high;
    read_reg(high, value_high);
    if ({value_high, value_low} !== want)
      fail($sformatf("%s pair %08h_%08h with the high half read later, expected %016h", name, value_high,
                     value_low, want));
  endtask

  task automatic check_all(input string when);
    $display("cnt %0d lanes: checking every counter %s", LANES, when);
    expect_reg(`MW_SW_REG_CNT_JOBS, ref_jobs, "CNT_JOBS");
    expect_pair(`MW_SW_REG_CNT_NNZ_LO, `MW_SW_REG_CNT_NNZ_HI, ref_nnz, "CNT_NNZ");
    expect_pair(`MW_SW_REG_CNT_BUSY_LO, `MW_SW_REG_CNT_BUSY_HI, ref_busy, "CNT_BUSY");
    expect_pair(`MW_SW_REG_CNT_RD_BYTES_LO, `MW_SW_REG_CNT_RD_BYTES_HI, 32 * ref_rd, "CNT_RD_BYTES");
    expect_pair(`MW_SW_REG_CNT_WR_BYTES_LO, `MW_SW_REG_CNT_WR_BYTES_HI, 32 * ref_wr, "CNT_WR_BYTES");
    expect_reg(`MW_SW_REG_CNT_ECC_CORR, ref_corr, "CNT_ECC_CORR");
    expect_reg(`MW_SW_REG_CNT_ECC_UNCORR, ref_uncorr, "CNT_ECC_UNCORR");
    for (int l = 0; l < 16; l++) begin
      longint unsigned want_busy;
      longint unsigned want[4];
      lane_sel = 4'(l);
      for (int c = 0; c < 4; c++) want[c] = (l < LANES) ? ref_lane[l][c] : 0;
      want_busy = want[0] + want[1] + want[2] + want[3];
      @(negedge clk);
      expect_reg(`MW_SW_REG_CNT_LANE_BUSY, want_busy, $sformatf("lane %0d CNT_LANE_BUSY", l));
      expect_reg(`MW_SW_REG_CNT_LANE_NNZ, want[`MW_LCYC_NNZ], $sformatf("lane %0d CNT_LANE_NNZ", l));
      expect_reg(`MW_SW_REG_CNT_LANE_STALL_X, want[`MW_LCYC_X], $sformatf("lane %0d STALL_X", l));
      expect_reg(`MW_SW_REG_CNT_LANE_STALL_STREAM, want[`MW_LCYC_STREAM],
                 $sformatf("lane %0d STALL_STREAM", l));
      expect_reg(`MW_SW_REG_CNT_LANE_STALL_Y, want[`MW_LCYC_Y], $sformatf("lane %0d STALL_Y", l));
    end
  endtask

  event load_lanes;

  // Load the counters and the reference with start values a few events short of a wrap
  // The values are deposited into the counter registers from here, in the cycle after a reset, because
  // the bench cannot reach 2^32 events in a few seconds and the block has no preload of its own.
  // The reset keeps the bound checker from comparing the deposit with the cycle before it. The byte
  // counters are deposited as beat counts, which read as bytes with five zero bits below.
  task automatic preload(input longint unsigned wide_start, input string what);
    $display("cnt %0d lanes: preloading every counter %s", LANES, what);
    settle();
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    clear_reference();
    ref_jobs = 64'hFFFF_FFFC;
    ref_nnz = wide_start - 64'h1000;
    ref_busy = wide_start - 64'd300;
    ref_rd = (wide_start >> 5) - 64'd40 * RD_PORTS;
    ref_wr = (wide_start >> 5) - 64'd100;
    ref_corr = 64'hFFFF_FF00;
    ref_uncorr = 64'hFFFF_FF80;
    for (int l = 0; l < LANES; l++) begin
      ref_lane[l][`MW_LCYC_NNZ] = 64'hFFFF_FFFF - 64'd40 - 64'(l);
      ref_lane[l][`MW_LCYC_X] = 64'hFFFF_FFFF - 64'd60 - 64'(2 * l);
      ref_lane[l][`MW_LCYC_STREAM] = 64'hFFFF_FFFF - 64'd20 - 64'(3 * l);
      ref_lane[l][`MW_LCYC_Y] = 64'hFFFF_FFFF - 64'd80 + 64'(l);
    end
    dut.jobs_reg = ref_jobs[31:0];
    dut.nnz_reg = ref_nnz;
    dut.busy_reg = ref_busy;
    dut.rd_count_reg = ref_rd;
    dut.wr_count_reg = ref_wr;
    dut.corr_count_reg = ref_corr[31:0];
    dut.uncorr_count_reg = ref_uncorr[31:0];
    ->load_lanes;
    @(negedge clk);
    check_all($sformatf("preloaded %s", what));
  endtask

  // Tell whether a beat count moved from start past a boundary, modulo the 2^59 beats of 2^64 bytes
  function automatic bit passed_beats(longint unsigned start, longint unsigned now, longint unsigned boundary);
    longint unsigned mask = 64'h07FF_FFFF_FFFF_FFFF;
    longint unsigned distance = (boundary - start) & mask;
    return distance != 0 && ((now - start) & mask) >= distance;
  endfunction

  // Drive events across the wrap, with the high halves of CNT_BUSY and the byte counters latched while
  // their low halves carry
  task automatic wrap_round(input longint unsigned wide_start, input string what);
    logic [31:0] low_busy, low_rd, low_wr;
    longint unsigned busy_at_read, rd_at_read, wr_at_read;
    longint unsigned beat_wrap, rd_start, wr_start;
    preload(wide_start, what);
    rd_start = ref_rd;
    wr_start = ref_wr;
    read_reg(`MW_SW_REG_CNT_BUSY_LO, low_busy);
    busy_at_read = ref_busy;
    read_reg(`MW_SW_REG_CNT_RD_BYTES_LO, low_rd);
    rd_at_read = 32 * ref_rd;
    read_reg(`MW_SW_REG_CNT_WR_BYTES_LO, low_wr);
    wr_at_read = 32 * ref_wr;
    run_events(1000);
    expect_latched(`MW_SW_REG_CNT_BUSY_HI, low_busy, busy_at_read, "CNT_BUSY");
    expect_latched(`MW_SW_REG_CNT_RD_BYTES_HI, low_rd, rd_at_read, "CNT_RD_BYTES");
    expect_latched(`MW_SW_REG_CNT_WR_BYTES_HI, low_wr, wr_at_read, "CNT_WR_BYTES");
    if (ref_busy[63:32] == busy_at_read[63:32]) fail("CNT_BUSY did not carry into its high half");

    // A byte count passes 2^32 bytes at 2^27 beats and wraps at 2^64 bytes, 2^59 beats
    beat_wrap = wide_start >> 5;
    if (!passed_beats(rd_start, ref_rd, beat_wrap) || !passed_beats(wr_start, ref_wr, beat_wrap))
      fail("a byte counter did not pass its carry or wrap");
    if (ref_jobs < 64'h1_0000_0000 || ref_corr < 64'h1_0000_0000 || ref_uncorr < 64'h1_0000_0000)
      fail("a 32-bit counter did not pass its width");
    for (int l = 0; l < LANES; l++)
      for (int c = 0; c < 4; c++)
        if (ref_lane[l][c] < 64'h1_0000_0000)
          fail($sformatf("lane %0d class %0d counter did not pass its width", l, c));
    check_all($sformatf("past the wrap %s", what));
  endtask

  // Hold the counters as after a fatal stop, clear them while held and let them run again
  // Only the cycles that the interface specification gives around the rise carry events of the
  // registered classes: one in the cycle before the rise, which must be dropped, none in the cycle
  // before that. The lanes are quiet in both cycles and every class is quiet around the fall.
  task automatic hold_round();
    $display("cnt %0d lanes: hold raised with events running", LANES);
    events_on = 1'b1;
    repeat (100 + $urandom % 100) @(negedge clk);
    @(posedge clk);
    #1;
    quiet_registered = 1'b1;
    quiet_lanes = 1'b1;
    @(posedge clk);
    #1;
    quiet_registered = 1'b0;
    force_registered = 1'b1;
    @(posedge clk);
    #1;
    hold = 1'b1;
    @(posedge clk);
    #1;
    force_registered = 1'b0;
    quiet_lanes = 1'b0;
    run_events(300);
    check_all("held, after 300 cycles of events");

    $display("cnt %0d lanes: more events while held", LANES);
    run_events(300);
    check_all("held, after 600 cycles of events");

    $display("cnt %0d lanes: CNT_CLEAR while held, with events running", LANES);
    events_on = 1'b1;
    repeat (20) @(negedge clk);
    pulse_clear();
    run_events(300);
    check_all("held, after the clear");

    $display("cnt %0d lanes: hold dropped", LANES);
    hold = 1'b0;
    repeat (4) @(negedge clk);
    run_events(500);
    check_all("after the hold fell");
  endtask

  initial begin
    logic [31:0] low_nnz;
    longint unsigned nnz_at_read;
    void'($urandom(SEED));
    errors = 0;
    done = 1'b0;
    clear_reference();
    wait (start);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    check_all("after reset");

    for (int round = 0; round < ROUNDS; round++) begin
      $display("cnt %0d lanes: round %0d of random events", LANES, round);
      run_events(200 + $urandom % 800);
      check_all($sformatf("after round %0d", round));

      // Keep the high half latched by the low read while the counter moves
      read_reg(`MW_SW_REG_CNT_NNZ_LO, low_nnz);
      nnz_at_read = ref_nnz;
      run_events(100);
      expect_latched(`MW_SW_REG_CNT_NNZ_HI, low_nnz, nnz_at_read, "CNT_NNZ");

      // Clear on some rounds
      if (round % 2 == 1) begin
        $display("cnt %0d lanes: CNT_CLEAR", LANES);
        @(negedge clk);
        pulse_clear();
        check_all("after the clear");
      end
    end

    // Wrap the loaded 32-bit counters, carry the 64-bit ones into their high half, then wrap them
    wrap_round(64'h1_0000_0000, "below 2^32");
    wrap_round(64'h0, "below 2^64");
    hold_round();
    done = 1'b1;
  end

endmodule

module tb_cnt;

  logic clk = 1'b0;
  logic start = 1'b0;
  logic done_small;
  logic done_large;
  int errors_small;
  int errors_large;

  always #5 clk = ~clk;

  cnt_harness #(
      .LANES   (4),
      .RD_PORTS(2),
      .SEED    (11)
  ) u_small (
      .clk   (clk),
      .start (start),
      .done  (done_small),
      .errors(errors_small)
  );

  cnt_harness #(
      .LANES   (16),
      .RD_PORTS(8),
      .SEED    (23)
  ) u_large (
      .clk   (clk),
      .start (start),
      .done  (done_large),
      .errors(errors_large)
  );

  // Deposit the lane counters of each harness from its reference
  // The deposits are made from here because Verilator fails on a write into a generate scope of the
  // counter block from the harness, which is built twice with different parameters. A macro stands
  // in for a loop over the two harnesses, which a hierarchical name cannot index.
`define CNT_LOAD_LANES(harness, lanes) \
  for (genvar l = 0; l < lanes; l++) begin : g_load_``harness \
    always @(harness.load_lanes) begin \
      harness.dut.g_lane[l].nnz_count_reg = 32'(harness.ref_lane[l][`MW_LCYC_NNZ]); \
      harness.dut.g_lane[l].x_count_reg = 32'(harness.ref_lane[l][`MW_LCYC_X]); \
      harness.dut.g_lane[l].stream_count_reg = 32'(harness.ref_lane[l][`MW_LCYC_STREAM]); \
      harness.dut.g_lane[l].y_count_reg = 32'(harness.ref_lane[l][`MW_LCYC_Y]); \
    end \
  end

  `CNT_LOAD_LANES(u_small, 4)
  `CNT_LOAD_LANES(u_large, 16)
`undef CNT_LOAD_LANES

  initial begin
    #20 start = 1'b1;
    fork
      wait (done_small && done_large);
      #50ms;
    join_any
    if (!(done_small && done_large)) begin
      $display("FAIL cnt: time-out");
    end else if (errors_small + errors_large != 0) begin
      $display("FAIL cnt: %0d errors", errors_small + errors_large);
    end else begin
      $display("PASS cnt: both builds");
    end
    $finish;
  end

endmodule
