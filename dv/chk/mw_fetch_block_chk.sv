// Descriptor and table client checker

module mw_fetch_block_chk #(
    parameter int BURSTS = 1,
    parameter int MAX_BEATS = 8,
    parameter int RSP_DEPTH = 8,
    parameter int COUNT_W = 4
) (
    input logic               clk,
    input logic               rst_n,
    input logic               abort,
    input logic               accept,
    input logic [        3:0] req_beats,
    input logic               beat_in,
    input logic               length_valid,
    input logic [COUNT_W-1:0] reserved_reg,
    input logic [COUNT_W-1:0] rsp_count
);

  // Reserved beats fit the return buffer, and so does what it holds
  a_reserved_fits :
  assert property (@(posedge clk) disable iff (!rst_n) int'(reserved_reg) <= RSP_DEPTH)
  else $error("mw_fetch_block_chk %m: %0d beats reserved", reserved_reg);
  a_held_reserved :
  assert property (@(posedge clk) disable iff (!rst_n || abort) rsp_count <= reserved_reg)
  else $error("mw_fetch_block_chk %m: more beats held than reserved");

  // A request fits the beats reserved for it
  a_request_fits :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> int'(req_beats) <= MAX_BEATS)
  else $error("mw_fetch_block_chk %m: request of %0d beats", req_beats);

  // A beat returns only for a request whose length is queued
  a_beat_has_length :
  assert property (@(posedge clk) disable iff (!rst_n) beat_in |-> length_valid)
  else $error("mw_fetch_block_chk %m: beat with no request pending");

endmodule

bind mw_fetch_block mw_fetch_block_chk #(
    .BURSTS   (BURSTS),
    .MAX_BEATS(MAX_BEATS),
    .RSP_DEPTH(RSP_DEPTH),
    .COUNT_W  (RSP_COUNT_W)
) u_mw_fetch_block_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .abort       (abort),
    .accept      (accept),
    .req_beats   (s_req_beats),
    .beat_in     (beat_in),
    .length_valid(length_valid),
    .reserved_reg(reserved_reg),
    .rsp_count   (rsp_count)
);
