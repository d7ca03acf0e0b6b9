// x load beat fairness monitor

`include "mw_defs.vh"

module tb_xbuf_fair #(
    parameter int RD_PORTS = 2,
    parameter int BANKS = 8
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              run,
    input logic                              load_active,
    input logic                              abort,
    input logic [              RD_PORTS-1:0] xld_valid,
    input logic [              RD_PORTS-1:0] xld_held,
    input logic [              RD_PORTS-1:0] xld_ready,
    input logic [RD_PORTS*`MW_XADDR_W-1:0] xld_entry,
    input logic [            RD_PORTS*4-1:0] xld_count,
    input logic [                 BANKS-1:0] load_room
);

  localparam int BANK_W = $clog2(BANKS);

  logic [BANKS-1:0] beat_banks[RD_PORTS];
  int               wait_cycles[RD_PORTS];
  int               longest;
  int               waited_beats;
  string            path;

  // Banks that each offered beat writes
  always_comb begin
    for (int p = 0; p < RD_PORTS; p++) begin
      for (int b = 0; b < BANKS; b++) begin
        logic [BANK_W-1:0] offset;
        offset = BANK_W'(b) - xld_entry[p*`MW_XADDR_W+:BANK_W];
        beat_banks[p][b] = int'(offset) < int'(xld_count[p*4+:4]);
      end
    end
  end

  // Count the cycles a beat waits although its banks have room. The port
  // priority rotates every cycle, so such a beat is taken within RD_PORTS cycles.
  // A beat of a waiting load is held on purpose and not counted.
  always @(posedge clk) begin
    for (int p = 0; p < RD_PORTS; p++) begin
      if (rst_n && run && load_active && !abort && xld_valid[p] && !xld_held[p] && !xld_ready[p] &&
          ((beat_banks[p] & ~load_room) == 0)) begin
        wait_cycles[p] <= wait_cycles[p] + 1;
        if (wait_cycles[p] + 1 > longest) longest = wait_cycles[p] + 1;
        if (wait_cycles[p] + 1 == RD_PORTS) begin
          $display("FAIL: %s: port %0d load beat refused for %0d cycles with room in its banks at %0t",
                   path, p, RD_PORTS, $time);
          if ($test$plusargs("stop_at_failure")) $finish;
        end
      end else begin
        if (wait_cycles[p] != 0 && xld_valid[p] && xld_ready[p]) waited_beats <= waited_beats + 1;
        wait_cycles[p] <= 0;
      end
    end
  end

  initial begin
    path = $sformatf("%m");
    for (int p = 0; p < RD_PORTS; p++) wait_cycles[p] = 0;
    longest = 0;
    waited_beats = 0;
  end

  // Report, and fail when no beat ever waited on another port
  final begin
    $display("%s: %0d load beats waited on another port, longest wait %0d cycles (limit %0d)",
             path, waited_beats, longest, RD_PORTS - 1);
    if (waited_beats == 0) $display("FAIL: %s: no load beat waited on another port", path);
  end

endmodule

bind mw_xbuf tb_xbuf_fair #(
    .RD_PORTS(RD_PORTS),
    .BANKS   (X_BANKS)
) u_fair (
    .clk        (clk),
    .rst_n      (rst_n),
    .run        (run),
    .load_active(load_active_reg),
    .abort      (abort),
    .xld_valid  (s_xld_valid),
    .xld_held   (beat_held),
    .xld_ready  (s_xld_ready),
    .xld_entry  (s_xld_entry),
    .xld_count  (s_xld_count),
    .load_room  (load_room_all)
);
