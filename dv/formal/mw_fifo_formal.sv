// FIFO order and count proof

module mw_fifo_formal #(
    parameter int WIDTH   = 4,
    parameter int DEPTH   = 4,
    parameter int CHECK_W = WIDTH
) (
    input logic             clk,
    input logic             rst_n,
    input logic             s_valid,
    input logic [WIDTH-1:0] s_data,
    input logic             m_ready,
    input logic             flush,
    input logic             track
);

  localparam int CW = $clog2(DEPTH + 1);

  logic             s_ready;
  logic             m_valid;
  logic [WIDTH-1:0] m_data;
  logic [   CW-1:0] count;

  mw_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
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

  // Start in reset
  logic initial_cycle = 1'b1;

  always_ff @(posedge clk) initial_cycle <= 1'b0;

  always_comb begin
    if (initial_cycle) assume (!rst_n);
  end

  logic push;
  logic pop;

  assign push = s_valid && s_ready;
  assign pop  = m_valid && m_ready;

  // Count the words held
  logic [CW:0] level;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) level <= '0;
    else level <= level + (CW + 1)'(push) - (CW + 1)'(pop);
  end

  // Follow one word chosen by the solver from push to pop
  logic               tracking;
  logic [CHECK_W-1:0] tracked;
  logic [       CW:0] ahead;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      tracking <= 1'b0;
    end else if (tracking) begin
      if (pop && ahead == '0) tracking <= 1'b0;
      else if (pop) ahead <= ahead - 1'b1;
    end else if (push && track) begin
      tracking <= 1'b1;
      tracked  <= s_data[CHECK_W-1:0];
      ahead    <= level - (CW + 1)'(pop);
    end
  end

  // Remember the output while it stalls
  logic               stalled;
  logic [CHECK_W-1:0] stalled_data;
  logic [        1:0] waiting;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stalled <= 1'b0;
      waiting <= '0;
    end else begin
      stalled <= m_valid && !m_ready;
      if (level == '0 || flush || m_valid) waiting <= '0;
      else if (waiting != 2'd3) waiting <= waiting + 1'b1;
    end
    stalled_data <= m_data[CHECK_W-1:0];
  end

  // Check order, count and the handshakes
  always_comb begin
    if (rst_n) begin
      a_order : assert (!(pop && tracking && ahead == '0) || m_data[CHECK_W-1:0] == tracked);
      a_count : assert ((CW + 1)'(count) == level);
      a_no_overflow : assert (!push || level < (CW + 1)'(DEPTH));
      a_no_underflow : assert (!pop || level != '0);
      a_ready_room : assert (flush || level == (CW + 1)'(DEPTH) || s_ready);
      a_flush_still : assert (!flush || (!s_ready && !m_valid));
      a_valid_soon : assert (waiting != 2'd3);
      a_output_held :
      assert (!stalled || flush || (m_valid && m_data[CHECK_W-1:0] == stalled_data));
    end
  end

endmodule
