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

  logic                 clk;
  logic                 rst_n;
  logic                 ytile_valid;
  logic                 ytile_ready;
  logic [       RW-1:0] ytile_rows;
  logic [         47:0] ytile_addr;
  logic [         31:0] ytile_cols;
  logic                 ytile_issued;
  logic [    LANES-1:0] upd_valid;
  logic [    LANES-1:0] upd_ready;
  logic [ LANES*FW-1:0] upd_data;
  logic [ LANES*RW-1:0] upd_row;
  logic [    LANES-1:0] upd_tile_end;
  logic                 rmark_valid;
  logic                 rmark_ready;
  logic [       RW-1:0] rmark_upto;
  logic [    LANES-1:0] rmark_set;
  logic [ LANES*RW-1:0] rmark_row;
  logic                 rmark_final;
  logic                 yold_req_valid;
  logic [         47:0] yold_req_addr;
  logic [          3:0] yold_req_beats;
  logic                 yold_rsp_ready;
  logic                 wb_valid;
  logic [         47:0] wb_addr;
  logic [          2:0] wb_len;
  logic                 wb_last_of_job;
  logic                 wbd_valid;
  logic [        255:0] wbd_data;
  logic [         31:0] wbd_strb;
  logic                 wbd_last;
  logic                 inject_done;
  logic [          5:0] ecc_corr;
  logic [          5:0] ecc_uncorr;
  logic                 ecc_err_valid;
  logic [       RW-1:0] ecc_err_entry;
  logic                 abort;
  logic                 idle;

  mw_ybuf #(
      .LANES       (LANES),
      .TILE_ENTRIES(TILE_ENTRIES)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_ytile_valid   (ytile_valid),
      .s_ytile_ready   (ytile_ready),
      .s_ytile_rows    (ytile_rows),
      .s_ytile_addr    (ytile_addr),
      .s_ytile_cols    (ytile_cols),
      .s_ytile_last_job(1'b1),
      .m_ytile_issued  (ytile_issued),
      .sleep_en        (1'b0),
      .job_start       (1'b0),
      .s_upd_valid     (upd_valid),
      .s_upd_ready     (upd_ready),
      .s_upd_data      (upd_data),
      .s_upd_row       (upd_row),
      .s_upd_tile_end  (upd_tile_end),
      .s_rmark_valid   (rmark_valid),
      .s_rmark_ready   (rmark_ready),
      .s_rmark_upto    (rmark_upto),
      .s_rmark_set     (rmark_set),
      .s_rmark_row     (rmark_row),
      .s_rmark_final   (rmark_final),
      .m_yold_req_valid(yold_req_valid),
      .m_yold_req_ready(1'b1),
      .m_yold_req_addr (yold_req_addr),
      .m_yold_req_beats(yold_req_beats),
      .s_yold_rsp_valid(1'b0),
      .s_yold_rsp_ready(yold_rsp_ready),
      .s_yold_rsp_data (256'd0),
      .s_yold_rsp_err  (1'b0),
      .m_wb_valid      (wb_valid),
      .m_wb_ready      (1'b1),
      .m_wb_addr       (wb_addr),
      .m_wb_len        (wb_len),
      .m_wb_last_of_job(wb_last_of_job),
      .m_wbd_valid     (wbd_valid),
      .m_wbd_ready     (1'b1),
      .m_wbd_data      (wbd_data),
      .m_wbd_strb      (wbd_strb),
      .m_wbd_last      (wbd_last),
      .ecc_inject      (2'b00),
      .ecc_inject_bit0 (7'd0),
      .ecc_inject_bit1 (7'd0),
      .ecc_inject_entry({RW{1'b0}}),
      .m_inject_done   (inject_done),
      .m_ecc_corr      (ecc_corr),
      .m_ecc_uncorr    (ecc_uncorr),
      .m_ecc_err_valid (ecc_err_valid),
      .m_ecc_err_entry (ecc_err_entry),
      .job_prec        (`MW_PREC_B64),
      .job_fmt         (`MW_FMT_BLOCK),
      .job_alpha       (64'h3FF0_0000_0000_0000),
      .job_beta        (64'h0),
      .job_id          (2'd0),
      .abort           (abort),
      .idle            (idle)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int errors = 0;
  int cycle = 0;
  logic [FW-1:0] memory[int];
  logic [47:0] beat_addr;

  // Collect the written rows
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (wb_valid) beat_addr <= wb_addr;
      if (wbd_valid) begin
        for (int slot = 0; slot < 4; slot++) begin
          if (wbd_strb[slot*8]) memory[int'(beat_addr)+8*slot] = wbd_data[slot*64+:64];
        end
        beat_addr <= beat_addr + 32;
      end
    end
  end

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

  task automatic start_tile(int rows, int cols, int addr);
    @(negedge clk);
    ytile_valid = 1'b1;
    ytile_rows  = RW'(rows);
    ytile_cols  = cols;
    ytile_addr  = 48'(addr);
    #1;
    while (!ytile_ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1 ytile_valid = 1'b0;
  endtask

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

  task automatic send_mark(int row, int upto, bit final_mark);
    @(negedge clk);
    rmark_valid = 1'b1;
    rmark_set = '0;
    rmark_set[0] = 1'b1;
    rmark_row[RW-1:0] = RW'(row);
    rmark_upto = RW'(upto);
    rmark_final = final_mark;
    #1;
    while (!rmark_ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1 rmark_valid = 1'b0;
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
    for (int row = BANK; row < ROWS; row += Y_BANKS) send_mark(row, row + 1, row == ROWS - 1);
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
    rst_n = 1'b0;
    abort = 1'b0;
    measure = 1'b0;
    ytile_valid = 1'b0;
    upd_valid = '0;
    upd_tile_end = '0;
    upd_row = '0;
    upd_data = '0;
    rmark_valid = 1'b0;
    rmark_set = '0;
    rmark_row = '0;
    slot_wait_max = '{0, 0};
    frontier_stop_max = 0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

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

    $display("tb_ybuf_bank: finished at cycle %0d", cycle);
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

  // Stop a hung run
  initial begin
    #2000000;
    $display("FAIL: timeout");
    $finish;
  end

endmodule
