// Self-checking random test of mw_fifo at a small register depth and at two
// RAM-backed depths (one not a power of two). Each harness mixes random push
// and pop rates, random flushes, and full-rate phases started at every kind
// of fill level in which a push and a pop must happen in every cycle. Two more
// harnesses set KNOWN_EMPTY and check that m_data shows no unwritten word.

module fifo_harness #(
    parameter int WIDTH  = 8,
    parameter int DEPTH  = 5,
    parameter int EPOCHS = 80,
    parameter int SEED   = 1,
    parameter int KNOWN  = 0
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   errors
);

  localparam int CW = $clog2(DEPTH + 1);

  logic             s_valid = 1'b0;
  logic             s_ready;
  logic [WIDTH-1:0] s_data = '0;
  logic             m_valid;
  logic             m_ready = 1'b0;
  logic [WIDTH-1:0] m_data;
  logic [   CW-1:0] count;
  logic             flush = 1'b0;

  mw_fifo #(
      .WIDTH      (WIDTH),
      .DEPTH      (DEPTH),
      .KNOWN_EMPTY(KNOWN)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .count  (count),
      .flush  (flush)
  );

  logic [WIDTH-1:0] sb[$];
  int mode = 0;  // 0 random, 1 fill, 2 full rate
  int epoch = 0, cyc = 0, target = 0;
  int p_push = 50, p_pop = 50, p_flush = 0;
  int n_push = 0, n_pop = 0, n_full = 0;

  function automatic int rnd(int n);
    return int'($urandom % n);
  endfunction

  task automatic fail(string msg);
    $display("FAIL fifo W%0d D%0d cycle %0d: %s", WIDTH, DEPTH, cyc, msg);
    errors++;
  endtask

  initial begin
    void'($urandom(SEED));
    errors = 0;
    done   = 1'b0;
  end

  always @(posedge clk) begin
    if (rst_n && !done) begin
      cyc <= cyc + 1;
      // Observe this cycle's transfers.
      if (flush) begin
        if ((s_valid && s_ready) || (m_valid && m_ready)) fail("transfer during flush");
        sb.delete();
      end else begin
        if (m_valid && m_ready) begin
          n_pop++;
          if (sb.size() == 0) fail("pop from empty");
          else begin
            if (m_data !== sb[0]) fail($sformatf("data %h, expected %h", m_data, sb[0]));
            void'(sb.pop_front());
          end
        end
        if (s_valid && s_ready) begin
          n_push++;
          sb.push_back(s_data);
        end
      end
      // A full-rate phase keeps one push and one pop in every cycle (from a
      // few cycles in); a one-word FIFO cannot, as s_ready means not full.
      if (mode == 2 && target > 3 && DEPTH > 1) begin
        if (!(s_valid && s_ready && m_valid && m_ready)) fail("bubble at full rate");
        else n_full++;
      end

      // Drive the next cycle.
      case (mode)
        0: begin
          if (!(s_valid && !s_ready) || flush) begin
            s_valid <= rnd(100) < p_push;
            s_data  <= WIDTH'($urandom);
          end
          m_ready <= rnd(100) < p_pop;
          flush   <= rnd(1000) < p_flush;
          target  <= target + 1;
          if (target == 400) begin
            mode   <= 1;
            target <= rnd(DEPTH + 1);
            flush  <= 1'b0;
          end
        end
        1: begin
          m_ready <= 1'b0;
          flush   <= 1'b0;
          if (!(s_valid && !s_ready)) s_data <= WIDTH'($urandom);
          // Stop filling once the next count reaches the target; a stalled
          // word is held (the FIFO is full, so the target is reached).
          if (sb.size() + ((s_valid && s_ready) ? 1 : 0) >= target) begin
            if (!(s_valid && !s_ready)) s_valid <= 1'b0;
            mode   <= 2;
            target <= 0;
          end else s_valid <= 1'b1;
        end
        default: begin
          s_valid <= 1'b1;
          if (s_valid && s_ready) s_data <= WIDTH'($urandom);
          m_ready <= 1'b1;
          flush   <= 1'b0;
          target  <= target + 1;
          if (target == 60) begin
            mode    <= 0;
            target  <= 0;
            epoch   <= epoch + 1;
            p_push  <= 10 + rnd(91);
            p_pop   <= 10 + rnd(91);
            p_flush <= (rnd(4) == 0) ? 5 : 0;
            if (epoch + 1 == EPOCHS) done <= 1'b1;
          end
        end
      endcase
    end
  end

  // The count output equals the words held.
  always @(negedge clk) begin
    if (rst_n && !done && int'(count) != sb.size())
      fail($sformatf("count %0d, model holds %0d", count, sb.size()));
  end

  // With KNOWN_EMPTY, a register FIFO reads zero while empty, and either kind
  // reads zero until its first push
  localparam bit REG_FIFO = (WIDTH * DEPTH <= 4096);
  bit pushed = 1'b0;
  int n_known = 0;

  always @(negedge clk) begin
    if (KNOWN != 0 && rst_n && !done) begin
      if ((!pushed || (REG_FIFO && count == 0)) && m_data != '0)
        fail($sformatf("m_data %h while empty", m_data));
      if (!pushed || (REG_FIFO && count == 0)) n_known++;
    end
    if (s_valid && s_ready) pushed = 1'b1;
  end

  string kind = (KNOWN != 0) ? " known-empty" : "";

  final
    $display(
        "fifo W%0d D%0d%s: %0d pushes, %0d pops, %0d full-rate cycles, %0d empty cycles checked, %0d errors",
        WIDTH,
        DEPTH,
        kind,
        n_push,
        n_pop,
        n_full,
        n_known,
        errors
    );

endmodule

module tb_fifo;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic d0, d1, d2, d3, d4, d5;
  int e0, e1, e2, e3, e4, e5;

  fifo_harness #(
      .WIDTH(8),
      .DEPTH(5),
      .SEED (11)
  ) h_small (
      .clk,
      .rst_n,
      .done  (d0),
      .errors(e0)
  );
  fifo_harness #(
      .WIDTH(1),
      .DEPTH(1),
      .SEED (12)
  ) h_one (
      .clk,
      .rst_n,
      .done  (d1),
      .errors(e1)
  );
  fifo_harness #(
      .WIDTH(16),
      .DEPTH(300),
      .SEED (13)
  ) h_ram (
      .clk,
      .rst_n,
      .done  (d2),
      .errors(e2)
  );
  fifo_harness #(
      .WIDTH(64),
      .DEPTH(384),
      .SEED (14)
  ) h_lane (
      .clk,
      .rst_n,
      .done  (d3),
      .errors(e3)
  );
  fifo_harness #(
      .WIDTH(8),
      .DEPTH(5),
      .SEED (15),
      .KNOWN(1)
  ) h_known_reg (
      .clk,
      .rst_n,
      .done  (d4),
      .errors(e4)
  );
  fifo_harness #(
      .WIDTH(16),
      .DEPTH(300),
      .SEED (16),
      .KNOWN(1)
  ) h_known_ram (
      .clk,
      .rst_n,
      .done  (d5),
      .errors(e5)
  );

  initial begin
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    fork
      wait (d0 && d1 && d2 && d3 && d4 && d5);
      begin
        repeat (2_000_000) @(posedge clk);
        $display("FAIL timeout");
        $finish;
      end
    join_any
    repeat (2) @(posedge clk);
    if (e0 + e1 + e2 + e3 + e4 + e5 == 0) $display("PASS");
    else $display("FAIL %0d errors", e0 + e1 + e2 + e3 + e4 + e5);
    $finish;
  end

endmodule
