// Bound checker of mw_fifo: handshake rules on both sides, fill count, flush,
// and the data order (a scoreboard of the words held).

module mw_fifo_chk #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       s_valid,
    input logic                       s_ready,
    input logic [          WIDTH-1:0] s_data,
    input logic                       m_valid,
    input logic                       m_ready,
    input logic [          WIDTH-1:0] m_data,
    input logic [$clog2(DEPTH+1)-1:0] count,
    input logic                       flush
);

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  // No push when full, no pop when empty, nothing moves while flush.
  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> int'(count) < DEPTH)
  else $error("mw_fifo_chk %m: push when full");
  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count != 0)
  else $error("mw_fifo_chk %m: pop when empty");
  a_no_move_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> !push && !pop)
  else $error("mw_fifo_chk %m: push or pop while flush");
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) <= DEPTH)
  else $error("mw_fifo_chk %m: count %0d above depth", count);

  // Count follows the transfers; a flush empties the FIFO.
  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) !flush |=> count == $past(
      count
  ) + $past(
      push
  ) - $past(
      pop
  ))
  else $error("mw_fifo_chk %m: count does not follow push and pop");
  a_count_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> count == 0)
  else $error("mw_fifo_chk %m: not empty after flush");

  // Ready whenever there is room, valid soon after data is held.
  a_ready_room :
  assert property (@(posedge clk) disable iff (!rst_n) !flush && int'(count) < DEPTH |-> s_ready)
  else $error("mw_fifo_chk %m: not ready with room");
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) (count != 0 && !flush) [* 3] |-> m_valid)
  else $error("mw_fifo_chk %m: holds data but not valid for 3 cycles");

  // Valid held until ready and data stable while stalled, both sides. A
  // flush in the next cycle releases either side.
  a_m_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_valid && !m_ready |=> flush || (m_valid && m_data == $past(
      m_data
  )))
  else $error("mw_fifo_chk %m: output dropped or changed while stalled");
  a_s_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_valid && !s_ready && !flush |=> flush || (s_valid && s_data == $past(
      s_data
  )))
  else $error("mw_fifo_chk %m: input dropped or changed while stalled");

  // Scoreboard: words leave in the order they came in.
  logic [WIDTH-1:0] sb[$];
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      sb.delete();
    end else begin
      if (pop) begin
        if (sb.size() == 0) $error("mw_fifo_chk %m: pop with empty scoreboard");
        else begin
          a_data :
          assert (m_data == sb[0])
          else $error("mw_fifo_chk %m: popped %h, expected %h", m_data, sb[0]);
          void'(sb.pop_front());
        end
      end
      if (push) sb.push_back(s_data);
    end
  end

endmodule

bind mw_fifo mw_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_mw_fifo_chk (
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
