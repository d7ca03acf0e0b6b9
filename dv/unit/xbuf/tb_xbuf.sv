// x buffer unit test

module tb_xbuf;

  localparam int CONFIGS = 3;

  logic               clk;
  logic [CONFIGS-1:0] finished;
  logic [CONFIGS-1:0] failed;

  // One replica of the large build
  tb_xbuf_harness #(
      .NAME        ("large-replica"),
      .LANES       (8),
      .RD_PORTS    (4),
      .TILE_ENTRIES(16384),
      .SEED        (11),
      .RATE_CYCLES (20000)
  ) u_replica (
      .clk     (clk),
      .finished(finished[0]),
      .failed  (failed[0])
  );

  // Large build
  tb_xbuf_harness #(
      .NAME        ("large"),
      .LANES       (16),
      .RD_PORTS    (8),
      .TILE_ENTRIES(16384),
      .SEED        (23),
      .RATE_CYCLES (10000)
  ) u_large (
      .clk     (clk),
      .finished(finished[1]),
      .failed  (failed[1])
  );

  // Small build
  tb_xbuf_harness #(
      .NAME        ("small"),
      .LANES       (4),
      .RD_PORTS    (2),
      .TILE_ENTRIES(4096),
      .SEED        (37),
      .RATE_CYCLES (10000)
  ) u_small (
      .clk     (clk),
      .finished(finished[2]),
      .failed  (failed[2])
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Stop when every configuration has finished
  initial begin
    wait (&finished);
    if (failed != 0) $display("FAIL: x buffer unit test");
    else $display("PASS: x buffer unit test");
    $finish;
  end

  // Give up on a hang
  initial begin
    #4000000;
    $display("FAIL: x buffer unit test timed out");
    $finish;
  end

endmodule
