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
      .hold_drop      (1'b0),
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

  // Fetch one descriptor: beats returned, beat with an error (-1 for none)
  task automatic fetch(input int beats, input int err_beat, input logic [31:0] tag,
                       input logic [31:0] rows, input logic [7:0] opcode);
    @(negedge clk);
    fetch_allowed = 1'b1;
    @(negedge clk);
    fetch_allowed = 1'b0;
    req_ready = 1'b1;
    while (!req_valid) @(negedge clk);
    if (req_addr != RING_BASE + 48'(dring_cons) * 128) begin
      $display("FAIL: request address %h for entry %0d", req_addr, dring_cons);
      errors++;
    end
    @(negedge clk);
    req_ready = 1'b0;
    for (int index = 0; index < beats; index++) begin
      rsp_valid = 1'b1;
      rsp_data  = beat_of(index, tag, rows, opcode);
      rsp_err   = (index == err_beat);
      rsp_last  = (index == beats - 1);
      if (rsp_err) rsp_data = '0;
      @(posedge clk);
      while (!rsp_ready) @(posedge clk);
      @(negedge clk);
    end
    rsp_valid = 1'b0;
    rsp_last  = 1'b0;
    rsp_err   = 1'b0;
    while (!hold_valid) @(negedge clk);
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
