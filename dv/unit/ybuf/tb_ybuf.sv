// y buffer unit test

`include "mw_defs.vh"

module tb_ybuf;

  localparam int LANES = 4;
  localparam int TILE_ENTRIES = 4096;
  localparam int RW = `MW_ROW_W;
  localparam int FW = `MW_FP_W;

  localparam logic JOB_FMT = `MW_FMT_ROW;

  `include "tb_ybuf_dut.svh"

  int corrected = 0;
  int failures = 0;
  int bursts_after_error = 0;
  logic [RW-1:0] failed_entry;
  bit error_seen = 0;

  // Count ECC reports and the bursts after an uncorrectable word
  always @(posedge clk) begin
    if (rst_n) begin
      corrected <= corrected + int'(ecc_corr);
      if (ecc_err_valid) begin
        failures <= failures + 1;
        failed_entry <= ecc_err_entry;
        error_seen <= 1'b1;
      end
      if (inject_done) ecc_inject <= 2'b00;
      if (wb_valid && error_seen) bursts_after_error <= bursts_after_error + 1;
    end
  end

  // Drive one handshake a cycle after the falling edge
  task automatic send_update(int lane, int row, real value, bit tile_end);
    @(negedge clk);
    upd_valid[lane] = 1'b1;
    upd_tile_end[lane] = tile_end;
    upd_row[lane*RW+:RW] = RW'(row);
    upd_data[lane*FW+:FW] = $realtobits(value);
    #1;
    while (!upd_ready[lane]) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1 upd_valid[lane] = 1'b0;
  endtask

  task automatic end_column();
    for (int lane = 0; lane < LANES; lane++) send_update(lane, 0, 0.0, 1'b1);
  endtask

  task automatic wait_issued(int limit);
    int cycles = 0;
    while (!ytile_issued && cycles < limit) begin
      @(posedge clk);
      cycles++;
    end
    if (!ytile_issued) begin
      $display("FAIL: row tile not issued within %0d cycles", limit);
      errors++;
    end
    repeat (40) @(posedge clk);
  endtask

  task automatic expect_row(int addr, real value);
    if (!memory.exists(addr)) begin
      $display("FAIL: no write at %h", addr);
      errors++;
    end else if (memory[addr] != $realtobits(value)) begin
      $display("FAIL: %h holds %h, expected %h", addr, memory[addr], $realtobits(value));
      errors++;
    end
  endtask

  // Bank sleep: 4 slices of 1024 rows (256 rows in each of the 4 banks)
  localparam int SLICES = 4;
  localparam int SLICE_SPAN = 1024;
  localparam int STEP = 61;

  task automatic start_job(bit sleep);
    @(negedge clk);
    sleep_en  = sleep;
    job_start = 1'b1;
    @(negedge clk);
    job_start = 1'b0;
  endtask

  task automatic check_sleep(string label, int rows, bit sleep);
    logic [SLICES-1:0] expected;
    for (int j = 0; j < SLICES; j++) expected[j] = sleep && (j * SLICE_SPAN >= rows);
    if (dut.u_store.sleep_reg !== expected) begin
      $display("FAIL: %s: slices asleep %b, expected %b", label, dut.u_store.sleep_reg, expected);
      errors++;
    end else begin
      $display("tb_ybuf: sleep %0d, %s: slices asleep %b", sleep, label, expected);
    end
  endtask

  // Every slice is awake while the sweep writes it
  int sweep_cycles = 0;
  always @(posedge clk) begin
    if (rst_n && dut.u_store.sweep_reg) begin
      sweep_cycles <= sweep_cycles + 1;
      if (dut.u_store.sleep_reg != 0) begin
        $display("FAIL: slices %b asleep during the sweep", dut.u_store.sleep_reg);
        errors++;
      end
    end
  end

  // Four rows over one or two column tiles
  task automatic four_rows(int cols, int addr);
    start_tile(4, cols, addr);
    for (int col = 0; col < cols; col++) begin
      if (col == cols - 1) begin
        for (int row = 0; row < 4; row++) send_mark(row % 2, row, row + 1, row == 3);
      end
      for (int row = 0; row < 4; row++) send_update(row % 2, row, real'(row + 1), 1'b0);
      end_column();
    end
  endtask

  // Inject into row 1, or into row 2 for a double flip
  task automatic inject_tile(int bit0, int bit1, bit double, int cols, int addr);
    ecc_inject_entry = RW'(double ? 2 : 1);
    ecc_inject_bit0 = 7'(bit0);
    ecc_inject_bit1 = 7'(bit1);
    ecc_inject = double ? 2'b10 : 2'b01;
    four_rows(cols, addr);
  endtask

  // A flipped tag or check bit is corrected, counted once and leaves the sums exact
  task automatic corrected_bit(int bit0, int cols, int addr);
    $display("tb_ybuf: single flip of stored bit %0d, %0d column tiles", bit0, cols);
    corrected_word(bit0, 0, 1'b0, cols, addr);
  endtask

  // A double injection whose second position lies above the word flips BIT0 alone
  task automatic corrected_double(int bit0, int bit1, int addr);
    $display("tb_ybuf: double injection of bits %0d and %0d, above the top bit", bit0, bit1);
    corrected_word(bit0, bit1, 1'b1, 1, addr);
  endtask

  // Inject into one word and check that it is corrected once
  task automatic corrected_word(int bit0, int bit1, bit double, int cols, int addr);
    int earlier;
    earlier = corrected;
    inject_tile(bit0, bit1, double, cols, addr);
    wait_issued(2000);
    for (int row = 0; row < 4; row++) expect_row(addr + 8 * row, real'((row + 1) * cols));
    if (corrected != earlier + 1 || ecc_inject != 2'b00) begin
      $display("FAIL: bit %0d: %0d corrected words, injection %b, expected 1 and 00", bit0,
               corrected - earlier, ecc_inject);
      errors++;
    end
  endtask

  // A double flip is reported once for its row, stops every burst of the
  // row tile, and the abort leaves a sweep that rewrites the failed word
  task automatic failed_bits(int bit0, int bit1, int addr);
    int earlier;
    int swept;
    earlier = failures;
    swept = sweep_cycles;
    $display("tb_ybuf: double flip of stored bits %0d and %0d", bit0, bit1);
    inject_tile(bit0, bit1, 1'b1, 1, addr);
    repeat (100) @(posedge clk);
    if (failures != earlier + 1 || failed_entry != RW'(2)) begin
      $display("FAIL: bits %0d and %0d: %0d uncorrectable reports, entry %0d, expected one of row 2",
               bit0, bit1, failures - earlier, failed_entry);
      errors++;
    end
    if (bursts_after_error != 0 || memory.exists(addr)) begin
      $display("FAIL: bits %0d and %0d: burst offered after the uncorrectable word", bit0, bit1);
      errors++;
    end
    @(negedge clk) abort = 1'b1;
    repeat (30) @(posedge clk);
    #1 abort = 1'b0;
    error_seen = 1'b0;
    four_rows(1, addr + 'h100);
    wait_issued(2000);
    for (int row = 0; row < 4; row++) expect_row(addr + 'h100 + 8 * row, real'(row + 1));
    if (sweep_cycles != swept + 256) begin
      $display("FAIL: %0d sweep cycles after the uncorrectable word, expected 256",
               sweep_cycles - swept);
      errors++;
    end
  endtask

  function automatic bit updated(int row, int rows);
    return (row % STEP == 0) || (row == rows - 1);
  endfunction

  // One row tile: every STEP-th row and the last one get an update in every
  // column tile, alternating over lanes 0 and 1, and the rest must read +0
  task automatic tile_pass(int rows, int cols, int addr, bit sleep);
    start_tile(rows, cols, addr);
    repeat (2) @(posedge clk);
    check_sleep($sformatf("row tile of %0d rows", rows), rows, sleep);
    for (int col = 0; col < cols; col++) begin
      if (col == cols - 1) begin
        for (int row = 0; row < rows; row++) begin
          if (updated(row, rows)) send_mark((row / STEP) % 2, row, row + 1, row == rows - 1);
        end
      end
      for (int row = 0; row < rows; row++) begin
        if (updated(row, rows)) begin
          send_update((row / STEP) % 2, row, (col == 0) ? real'(row % 97 + 1) : 0.25, 1'b0);
        end
      end
      end_column();
    end
    wait_issued(4 * rows + 2000);
    for (int row = 0; row < rows; row++) begin
      expect_row(addr + 8 * row, updated(row, rows) ? real'(row % 97 + 1) + 0.25 * (cols - 1) :
                 0.0);
    end
  endtask

  // Row tiles that grow, shrink and grow again over the slices
  task automatic sleep_sequence(bit sleep, int addr);
    $display("tb_ybuf: bank sleep %s", sleep ? "on" : "off");
    start_job(sleep);
    tile_pass(5, 2, addr, sleep);
    tile_pass(2100, 2, addr + 'h10000, sleep);
    tile_pass(700, 1, addr + 'h20000, sleep);
    tile_pass(4096, 2, addr + 'h30000, sleep);
    tile_pass(1025, 3, addr + 'h40000, sleep);
  endtask

  initial begin
    reset_bench();

    // Sum two column tiles, with a single-bit error in row 3 and no update of row 6
    $display("tb_ybuf: two column tiles with a corrected word");
    ecc_inject_entry = RW'(3);
    ecc_inject_bit0 = 7'd5;
    ecc_inject = 2'b01;
    start_tile(8, 2, 'h1000);
    for (int row = 0; row < 8; row++) send_update(row % 2, row, real'(row + 1), 1'b0);
    end_column();
    for (int row = 0; row < 8; row++) begin
      if (row != 6) send_mark(row % 2, row, row + 1, row == 7);
    end
    for (int row = 0; row < 8; row++) begin
      if (row != 6) send_update(row % 2, row, 0.5, 1'b0);
    end
    end_column();
    wait_issued(2000);
    for (int row = 0; row < 8; row++) begin
      expect_row('h1000 + 8 * row, (row == 6) ? 7.0 : real'(row) + 1.5);
    end
    $display("tb_ybuf: %0d rows written, %0d corrected words", memory.size(), corrected);
    if (corrected != 1) begin
      $display("FAIL: %0d corrected words, expected 1", corrected);
      errors++;
    end
    if (ecc_inject != 2'b00) begin
      $display("FAIL: single-bit injection not applied");
      errors++;
    end

    // Leave out a row in a later row tile, which must read +0 despite its old word
    $display("tb_ybuf: row without an update in the next row tile");
    start_tile(4, 1, 'h2000);
    send_mark(0, 0, 1, 1'b0);
    send_mark(1, 1, 2, 1'b0);
    send_mark(1, 3, 4, 1'b1);
    send_update(0, 0, 2.0, 1'b0);
    send_update(1, 1, 3.0, 1'b0);
    send_update(1, 3, 4.0, 1'b0);
    end_column();
    wait_issued(2000);
    expect_row('h2000, 2.0);
    expect_row('h2008, 3.0);
    expect_row('h2010, 0.0);
    expect_row('h2018, 4.0);

    // Flips of tag bits, of a check bit and of the top data bit
    corrected_bit(72, 1, 'h2100);
    corrected_bit(79, 2, 'h2200);
    corrected_bit(68, 1, 'h2300);
    corrected_bit(63, 2, 'h2400);
    corrected_double(12, 80, 'h2500);
    corrected_double(75, 127, 'h2600);

    // A double-bit error in row 2 stops every later burst of the job
    $display("tb_ybuf: uncorrectable word");
    ecc_inject_entry = RW'(2);
    ecc_inject_bit0 = 7'd7;
    ecc_inject_bit1 = 7'd70;
    ecc_inject = 2'b10;
    start_tile(4, 2, 'h3000);
    for (int row = 0; row < 4; row++) send_update(0, row, 1.0, 1'b0);
    end_column();
    for (int row = 0; row < 4; row++) send_mark(0, row, row + 1, row == 3);
    for (int row = 0; row < 4; row++) send_update(0, row, 1.0, 1'b0);
    end_column();
    repeat (100) @(posedge clk);
    $display("tb_ybuf: %0d uncorrectable reports, last entry %0d", failures, failed_entry);
    if (failures != 1 || failed_entry != RW'(2)) begin
      $display("FAIL: %0d uncorrectable reports, entry %0d, expected one of row 2", failures,
               failed_entry);
      errors++;
    end
    if (bursts_after_error != 0 || memory.exists('h3000)) begin
      $display("FAIL: burst offered after the uncorrectable word");
      errors++;
    end

    // Abort and run a clean row tile
    $display("tb_ybuf: abort and recover");
    @(negedge clk) abort = 1'b1;
    repeat (30) @(posedge clk);
    #1 abort = 1'b0;
    error_seen = 1'b0;
    start_tile(2, 1, 'h4000);
    send_mark(0, 0, 1, 1'b0);
    send_mark(0, 1, 2, 1'b1);
    send_update(0, 0, 5.0, 1'b0);
    send_update(0, 1, 6.0, 1'b0);
    end_column();
    wait_issued(2000);
    expect_row('h4000, 5.0);
    expect_row('h4008, 6.0);

    // Double flips within the tag, across tag and check bits, and across tag and sum
    failed_bits(72, 73, 'h5000);
    failed_bits(70, 79, 'h6000);
    failed_bits(5, 75, 'h7000);

    // The same row tiles with bank sleep off and on give the same words
    sleep_sequence(1'b0, 'h100000);
    sleep_sequence(1'b1, 'h200000);
    begin
      int compared;
      compared = 0;
      foreach (memory[a]) begin
        if (a >= 'h100000 && a < 'h200000) begin
          compared++;
          if (!memory.exists(a + 'h100000) || memory[a + 'h100000] !== memory[a]) begin
            $display("FAIL: %h differs with sleep on", a);
            errors++;
          end
        end
      end
      $display("tb_ybuf: %0d words compared between sleep off and on", compared);
    end

    // Abort with updates in flight while the upper slices sleep
    $display("tb_ybuf: abort under bank sleep");
    start_tile(1500, 2, 'h300000);
    for (int row = 0; row < 1500; row += 7) send_update(row % 2, row, 1.0, 1'b0);
    @(negedge clk) abort = 1'b1;
    repeat (30) @(posedge clk);
    #1 abort = 1'b0;
    check_sleep("after the abort", 1500, 1'b1);
    tile_pass(900, 2, 'h310000, 1'b1);

    // Run one-row tiles with sleep on until the tag wraps, so the sweep wakes every slice
    $display("tb_ybuf: sweep under bank sleep");
    begin
      int tiles;
      int swept;
      tiles = 0;
      swept = sweep_cycles;
      while (sweep_cycles == swept && tiles < 300) begin
        start_tile(1, 1, 'h400000 + 64 * tiles);
        send_mark(0, 0, 1, 1'b1);
        send_update(0, 0, real'(tiles), 1'b0);
        end_column();
        wait_issued(2000);
        expect_row('h400000 + 64 * tiles, real'(tiles));
        tiles++;
      end
      if (sweep_cycles == swept) begin
        $display("FAIL: no sweep after %0d row tiles", tiles);
        errors++;
      end else begin
        $display("tb_ybuf: sweep after %0d row tiles with sleep on", tiles);
      end
      tile_pass(3000, 2, 'h500000, 1'b1);
    end

    finish_bench("tb_ybuf");
  end

endmodule
