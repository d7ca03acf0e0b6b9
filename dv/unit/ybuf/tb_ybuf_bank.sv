// y buffer update slots on one bank

`include "mw_defs.vh"

module tb_ybuf_bank;

  localparam int LANES = 16;
  localparam int TILE_ENTRIES = 16384;
  localparam int RW = `MW_ROW_W;
  localparam int FW = `MW_FP_W;
  localparam int ROWS = 2048;
  localparam int BANK = 7;
  localparam int Y_BANKS = 8;
  localparam int SLOT_WAIT_LIMIT = 32;
  localparam int BASE = 'h10000;

  localparam logic JOB_FMT = `MW_FMT_BLOCK;

  `include "tb_ybuf_dut.svh"

  // Measure the longest wait of an update in its slot, and the frontier's longest stop
  int slot_wait[2];
  int slot_wait_max[2];
  int frontier_stop;
  int frontier_stop_max;
  bit measure;

  always @(posedge clk) begin
    if (!rst_n || !measure) begin
      slot_wait = '{0, 0};
      frontier_stop = 0;
    end else begin
      for (int u = 0; u < 2; u++) begin
        if (dut.u_upd.slot_valid_reg[u] && !dut.u_upd.issue[u]) begin
          slot_wait[u]++;
          if (slot_wait[u] > slot_wait_max[u]) slot_wait_max[u] = slot_wait[u];
        end else begin
          slot_wait[u] = 0;
        end
      end
      if (dut.tile_active_reg && dut.last_col && !dut.frontier_done && !dut.group_issue) begin
        frontier_stop++;
        if (frontier_stop > frontier_stop_max) frontier_stop_max = frontier_stop;
      end else begin
        frontier_stop = 0;
      end
    end
  end

  // Offer updates back to back on one port, as the combiner does
  bit halt = 1'b0;

  task automatic stream(int lane, int first, int step, int count, real value);
    for (int k = 0; k < count && !halt; k++) begin
      @(negedge clk);
      upd_valid[lane] = 1'b1;
      upd_tile_end[lane] = 1'b0;
      upd_row[lane*RW+:RW] = RW'(first + k * step);
      upd_data[lane*FW+:FW] = $realtobits(value + real'((first + k * step) % 97));
      #1;
      while (!upd_ready[lane] && !halt) begin
        @(negedge clk);
        #1;
      end
      @(posedge clk);
      #1 upd_valid[lane] = 1'b0;
    end
  endtask

  // Offer the tile end on every port, each held until its own port takes it
  task automatic end_column();
    logic [LANES-1:0] taken;
    @(negedge clk);
    upd_valid = '1;
    upd_tile_end = '1;
    while (upd_valid != '0) begin
      #1 taken = upd_valid & upd_ready;
      @(posedge clk);
      #1 upd_valid = upd_valid & ~taken;
      if (upd_valid != '0) @(negedge clk);
    end
    upd_tile_end = '0;
  endtask

  // Every update of the tile goes to one bank, in turn over ports 0 and 1
  // Rows BANK, BANK + 16, ... arrive on port 0 and rows BANK + 8, BANK + 24, ... on port 1.
  task automatic one_bank_tile(int addr);
    int per_port;
    int cycles;
    per_port = ROWS / Y_BANKS / 2;
    start_tile(ROWS, 2, addr);
    fork
      stream(0, BANK, 2 * Y_BANKS, per_port, 1.0);
      stream(1, BANK + Y_BANKS, 2 * Y_BANKS, per_port, 1.0);
    join
    end_column();
    $display("tb_ybuf_bank: first column tile written");
    for (int row = BANK; row < ROWS; row += Y_BANKS) send_mark(0, row, row + 1, row == ROWS - 1);
    measure = 1'b1;
    fork
      stream(0, BANK, 2 * Y_BANKS, per_port, 0.25);
      stream(1, BANK + Y_BANKS, 2 * Y_BANKS, per_port, 0.25);
    join
    end_column();
    cycles = 0;
    while (!ytile_issued && cycles < 20000) begin
      @(posedge clk);
      cycles++;
    end
    measure = 1'b0;
    if (!ytile_issued) begin
      $display("FAIL: row tile not issued within 20000 cycles");
      errors++;
    end
    repeat (40) @(posedge clk);
  endtask

  task automatic check_rows(int addr);
    int checked;
    checked = 0;
    for (int row = 0; row < ROWS; row++) begin
      automatic real expected = (row % Y_BANKS == BANK) ? 2.0 * real'(row % 97) + 1.25 : 0.0;
      if (!memory.exists(addr + 8 * row)) begin
        $display("FAIL: no write of row %0d", row);
        errors++;
      end else if (memory[addr+8*row] != $realtobits(expected)) begin
        $display("FAIL: row %0d holds %h, expected %h", row, memory[addr+8*row],
                 $realtobits(expected));
        errors++;
      end else begin
        checked++;
      end
    end
    $display("tb_ybuf_bank: %0d of %0d rows exact", checked, ROWS);
  endtask

  initial begin
    measure = 1'b0;
    slot_wait_max = '{0, 0};
    frontier_stop_max = 0;
    reset_bench();

    // Run the tile, then abort in the middle of the same stream and run it again
    $display("tb_ybuf_bank: %0d rows, every update on bank %0d from ports 0 and 1", ROWS, BANK);
    one_bank_tile(BASE);
    check_rows(BASE);
    $display("tb_ybuf_bank: longest slot wait %0d and %0d cycles (limit %0d), frontier stop %0d",
             slot_wait_max[0], slot_wait_max[1], SLOT_WAIT_LIMIT, frontier_stop_max);
    if (slot_wait_max[0] > SLOT_WAIT_LIMIT || slot_wait_max[1] > SLOT_WAIT_LIMIT) begin
      $display("FAIL: an update waited in its slot more than %0d cycles", SLOT_WAIT_LIMIT);
      errors++;
    end

    $display("tb_ybuf_bank: abort with both slots waiting on the bank");
    start_tile(ROWS, 1, BASE + 'h10000);
    fork
      stream(0, BANK, 2 * Y_BANKS, 20, 1.0);
      stream(1, BANK + Y_BANKS, 2 * Y_BANKS, 20, 1.0);
    join_none
    wait (dut.u_upd.slot_valid_reg == 2'b11);
    @(negedge clk) abort = 1'b1;
    halt = 1'b1;
    repeat (30) @(posedge clk);
    #1 abort = 1'b0;
    halt = 1'b0;
    upd_valid = '0;
    if (dut.u_upd.slot_turn_reg !== 1'b0) begin
      $display("FAIL: slot turn %b after the abort, expected 0", dut.u_upd.slot_turn_reg);
      errors++;
    end
    memory.delete();
    slot_wait_max = '{0, 0};
    one_bank_tile(BASE + 'h20000);
    check_rows(BASE + 'h20000);
    $display("tb_ybuf_bank: after the abort, longest slot wait %0d and %0d cycles",
             slot_wait_max[0], slot_wait_max[1]);
    if (slot_wait_max[0] > SLOT_WAIT_LIMIT || slot_wait_max[1] > SLOT_WAIT_LIMIT) begin
      $display("FAIL: an update waited in its slot more than %0d cycles", SLOT_WAIT_LIMIT);
      errors++;
    end

    finish_bench("tb_ybuf_bank");
  end

endmodule
