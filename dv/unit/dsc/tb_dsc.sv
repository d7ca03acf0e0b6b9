// Descriptor fetch test

`timescale 1ns / 1ps
`include "mw_defs.vh"

module tb_dsc;

  localparam int LANES = 4;
  localparam int TILE_ENTRIES = 4096;
  localparam logic [47:0] RING_BASE = 48'h0000_1234_0000;

  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  logic                      fetch_allowed = 1'b0;
  logic [              15:0] dring_cons = '0;
  logic                      req_valid;
  logic                      req_ready = 1'b0;
  logic [              47:0] req_addr;
  logic                      rsp_valid = 1'b0;
  logic                      rsp_ready;
  logic [             255:0] rsp_data = '0;
  logic                      rsp_err = 1'b0;
  logic                      rsp_last = 1'b0;
  logic                      idle;
  logic                      hold_valid;
  logic                      hold_take = 1'b0;
  logic                      hold_drop = 1'b0;
  logic [  `MW_STATUS_W-1:0] hold_status;
  logic [  `MW_DETAIL_W-1:0] hold_detail;
  logic [              31:0] hold_tag;
  int                        errors = 0;

  always #5 clk = ~clk;

  /* verilator lint_off PINCONNECTEMPTY */
  mw_cmd_dsc #(
      .LANES       (LANES),
      .TILE_ENTRIES(TILE_ENTRIES)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .fetch_allowed  (fetch_allowed),
      .dring_base     (RING_BASE),
      .dring_cons     (dring_cons),
      .m_dsc_req_valid(req_valid),
      .m_dsc_req_ready(req_ready),
      .m_dsc_req_addr (req_addr),
      .s_dsc_rsp_valid(rsp_valid),
      .s_dsc_rsp_ready(rsp_ready),
      .s_dsc_rsp_data (rsp_data),
      .s_dsc_rsp_err  (rsp_err),
      .s_dsc_rsp_last (rsp_last),
      .idle           (idle),
      .hold_valid     (hold_valid),
      .hold_take      (hold_take),
      .hold_drop      (hold_drop),
      .hold_status    (hold_status),
      .hold_detail    (hold_detail),
      .hold_tag       (hold_tag),
      .hold_prec      (),
      .hold_fmt       (),
      .hold_fence     (),
      .hold_irq       (),
      .hold_m         (),
      .hold_n         (),
      .hold_h         (),
      .hold_w         (),
      .hold_alpha     (),
      .hold_beta      (),
      .hold_xaddr     (),
      .hold_yaddr     (),
      .hold_ltaddr    (),
      .hold_ttaddr    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Build the four beats of a valid descriptor
  function automatic logic [255:0] beat_of(int index, logic [31:0] tag, logic [31:0] rows,
                                           logic [7:0] opcode);
    logic [255:0] beat;
    beat = '0;
    case (index)
      0: begin
        beat[7:0]     = opcode;
        beat[11]      = 1'b1;
        beat[23:16]   = 8'(LANES);
        beat[63:32]   = tag;
        beat[95:64]   = rows;
        beat[127:96]  = 32'd100;
        beat[159:128] = 32'd64;
        beat[191:160] = 32'd64;
      end
      1: begin
        beat[63:0]    = 64'h3FF0_0000_0000_0000;
        beat[127:64]  = 64'h0;
        beat[191:128] = 64'h0000_0010_0000;
        beat[255:192] = 64'h0000_0020_0000;
      end
      2: begin
        beat[63:0]   = 64'h0000_0030_0000;
        beat[127:64] = 64'h0000_0040_0000;
      end
      default: ;
    endcase
    return beat;
  endfunction

  // Hold off the request for some cycles, then accept it
  // The request must stay up with its address while it waits, and no beat
  // may be taken before it is accepted.
  task automatic accept_request(input int wait_cycles);
    logic [47:0] address;
    int cycles;
    req_ready = (wait_cycles == 0);
    cycles = 0;
    while (!req_valid) begin
      @(negedge clk);
      if (++cycles > 100) begin
        $display("FAIL: no request for entry %0d", dring_cons);
        errors++;
        return;
      end
    end
    address = req_addr;
    for (int cycle = 0; cycle < wait_cycles; cycle++) begin
      @(negedge clk);
      if (!req_valid || req_addr != address || rsp_ready || idle) begin
        $display("FAIL: request held off for %0d cycles: valid %b, address %h (was %h), rsp_ready %b",
                 cycle + 1, req_valid, req_addr, address, rsp_ready);
        errors++;
      end
    end
    req_ready = 1'b1;
    if (address != RING_BASE + 48'(dring_cons) * 128) begin
      $display("FAIL: request address %h for entry %0d", address, dring_cons);
      errors++;
    end
    @(negedge clk);
    req_ready = 1'b0;
  endtask

  // Return the beats of one descriptor: beats returned, beat with an error (-1 for none),
  // idle cycles before every later beat
  // With drop set, hold_drop is raised with the last beat, so that the check state sees it.
  task automatic respond(input int beats, input int err_beat, input logic [31:0] tag,
                         input logic [31:0] rows, input logic [7:0] opcode, input int gap,
                         input bit drop);
    for (int index = 0; index < beats; index++) begin
      if (index > 0) begin
        rsp_valid = 1'b0;
        repeat (gap) @(negedge clk);
      end
      rsp_valid = 1'b1;
      rsp_data  = beat_of(index, tag, rows, opcode);
      rsp_err   = (index == err_beat);
      rsp_last  = (index == beats - 1);
      if (rsp_err) rsp_data = '0;
      if (drop && rsp_last) hold_drop = 1'b1;
      @(posedge clk);
      while (!rsp_ready) @(posedge clk);
      @(negedge clk);
    end
    rsp_valid = 1'b0;
    rsp_last  = 1'b0;
    rsp_err   = 1'b0;
  endtask

  // Fetch one descriptor up to its hold
  task automatic fetch(input int beats, input int err_beat, input logic [31:0] tag,
                       input logic [31:0] rows, input logic [7:0] opcode, input int wait_cycles = 0,
                       input int gap = 0);
    @(negedge clk);
    fetch_allowed = 1'b1;
    @(negedge clk);
    fetch_allowed = 1'b0;
    accept_request(wait_cycles);
    respond(beats, err_beat, tag, rows, opcode, gap, 1'b0);
    while (!hold_valid) @(negedge clk);
  endtask

  // Fetch one descriptor while the command logic stops, so that it is dropped unheld
  task automatic fetch_dropped(input string name, input logic [31:0] tag);
    int cycles;
    @(negedge clk);
    fetch_allowed = 1'b1;
    @(negedge clk);
    fetch_allowed = 1'b0;
    accept_request(0);
    respond(4, -1, tag, 32'd100, `MW_OPCODE_SPMV, 0, 1'b1);
    cycles = 0;
    while (!idle && cycles < 8) begin
      if (hold_valid) break;
      @(negedge clk);
      cycles++;
    end
    if (hold_valid || !idle) begin
      $display("FAIL: %s: hold_valid %b, idle %b after the drop", name, hold_valid, idle);
      errors++;
    end else begin
      $display("%s: no hold, idle %0d cycles after the last beat", name, cycles);
    end
    repeat (2) @(negedge clk);
    if (hold_valid || !idle || req_valid) begin
      $display("FAIL: %s: did not stay idle after the drop", name);
      errors++;
    end
    hold_drop = 1'b0;
  endtask

  // Compare the held descriptor and take it
  task automatic expect_hold(input string name, input logic [7:0] status,
                             input logic [31:0] tag);
    logic [63:0] address;
    address = 64'(RING_BASE + 48'(dring_cons) * 128);
    if (hold_status != status) begin
      $display("FAIL: %s: status %h, expected %h", name, hold_status, status);
      errors++;
    end else if (status == `MW_ST_READ_ERROR && hold_detail != address) begin
      $display("FAIL: %s: detail %h, expected %h", name, hold_detail, address);
      errors++;
    end else if (hold_tag != tag) begin
      $display("FAIL: %s: tag %h, expected %h", name, hold_tag, tag);
      errors++;
    end else begin
      $display("%s: status %h, tag %h", name, hold_status, hold_tag);
    end
    hold_take = 1'b1;
    @(negedge clk);
    hold_take = 1'b0;
    while (!idle) @(negedge clk);
    dring_cons = dring_cons + 16'd1;
  endtask

  // Drop the held descriptor instead of taking it
  task automatic drop_hold(input string name);
    repeat (2) @(negedge clk);
    if (!hold_valid) begin
      $display("FAIL: %s: hold_valid fell before the drop", name);
      errors++;
    end
    hold_drop = 1'b1;
    @(negedge clk);
    hold_drop = 1'b0;
    if (hold_valid || !idle) begin
      $display("FAIL: %s: hold_valid %b, idle %b after the drop", name, hold_valid, idle);
      errors++;
    end else begin
      $display("%s: held for three cycles, idle after the drop", name);
    end
  endtask

  initial begin
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Run a valid read, then short reads that follow it
    fetch(4, -1, 32'hA001, 32'd100, `MW_OPCODE_SPMV);
    expect_hold("full read", `MW_ST_OK, 32'hA001);
    fetch(2, -1, 32'hA002, 32'd100, `MW_OPCODE_SPMV);
    expect_hold("read ended after two beats", `MW_ST_READ_ERROR, 32'hA002);
    fetch(4, -1, 32'hA003, 32'd100, `MW_OPCODE_SPMV);
    expect_hold("full read after a short one", `MW_ST_OK, 32'hA003);
    fetch(1, -1, 32'hA004, 32'd100, `MW_OPCODE_SPMV);
    expect_hold("read ended after one beat", `MW_ST_READ_ERROR, 32'hA004);
    fetch(3, -1, 32'hA005, 32'd100, 8'h7F);
    expect_hold("invalid read ended after three beats", `MW_ST_READ_ERROR, 32'hA005);

    // Compare with an error response on a later beat
    fetch(4, 2, 32'hA006, 32'd100, `MW_OPCODE_SPMV);
    expect_hold("error on the third beat", `MW_ST_READ_ERROR, 32'hA006);
    fetch(4, -1, 32'hA007, 32'd0, `MW_OPCODE_SPMV);
    expect_hold("full read with no rows", `MW_ST_DESC_INVALID, 32'hA007);

    // Hold off the request, then drop a descriptor in its check state
    fetch(4, -1, 32'hA008, 32'd100, `MW_OPCODE_SPMV, 3, 1);
    expect_hold("request held off for three cycles, gaps between beats", `MW_ST_OK, 32'hA008);
    fetch(4, 1, 32'hA009, 32'd100, `MW_OPCODE_SPMV, 1);
    expect_hold("error after a held-off request", `MW_ST_READ_ERROR, 32'hA009);
    fetch_dropped("drop in the check state", 32'hA00A);
    fetch(4, -1, 32'hA00B, 32'd100, `MW_OPCODE_SPMV, 2);
    expect_hold("same entry fetched again after the drop", `MW_ST_OK, 32'hA00B);
    fetch(4, -1, 32'hA00C, 32'd100, `MW_OPCODE_SPMV);
    drop_hold("drop while held");
    fetch(4, -1, 32'hA00D, 32'd100, `MW_OPCODE_SPMV);
    expect_hold("same entry fetched again after the held drop", `MW_ST_OK, 32'hA00D);

    if (errors == 0) $display("PASS: tb_dsc");
    else $display("FAIL: tb_dsc with %0d errors", errors);
    $finish;
  end

  initial begin
    #200000;
    $display("FAIL: tb_dsc timed out");
    $finish;
  end

endmodule
