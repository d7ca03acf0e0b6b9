// Decoder structure window scan

`include "mw_defs.vh"

module mw_decode_window (
    input  wire [`MW_STR_W*`MW_STR_WIN-1:0] window,
    input  wire [        `MW_STR_WIN_W-1:0] visible,
    input  wire [            `MW_CNT_W-1:0] left,
    output reg                              found,
    output wire                             leave,
    output wire [        `MW_STR_WIN_W-1:0] pop_done,
    output reg  [        `MW_STR_WIN_W-1:0] pop_zero,
    output wire [            `MW_LEN_W-1:0] load_len
);

  localparam WIN = `MW_STR_WIN;
  localparam WIN_W = `MW_STR_WIN_W;
  localparam STR_W = `MW_STR_W;
  localparam LEN_W = `MW_LEN_W;

  reg     [WIN_W-1:0] position;
  reg                 leading;
  reg     [  WIN-1:0] available;
  reg     [  WIN-1:0] zero_type;
  reg     [STR_W-1:0] entry;
  integer             j;

  // Classify the visible entries
  always @(*) begin
    for (j = 0; j < WIN; j = j + 1) begin
      entry = window[j*STR_W+:STR_W];
      available[j] = (visible > j[WIN_W-1:0]) && (left > j);
      zero_type[j] = entry[`MW_SE_CONT] ? entry[`MW_SE_EMPTY] : (entry[`MW_SE_LEN] == {LEN_W{1'b0}});
    end
  end

  // Find the first nonzero-length entry behind the leading zero-type run
  always @(*) begin
    found = 1'b0;
    position = {WIN_W{1'b0}};
    pop_zero = {WIN_W{1'b0}};
    leading = 1'b1;
    for (j = 0; j < WIN; j = j + 1) begin
      if (leading && available[j]) begin
        if (zero_type[j]) begin
          pop_zero = pop_zero + 1'b1;
        end else begin
          found = 1'b1;
          position = j[WIN_W-1:0];
          leading = 1'b0;
        end
      end else begin
        leading = 1'b0;
      end
    end
  end

  // Leave once every remaining entry is visible and zero-type
  assign leave = !found && (left <= {{(`MW_CNT_W - WIN_W) {1'b0}}, visible});
  assign pop_done = found ? position + 1'b1 : left[WIN_W-1:0];
  assign load_len = window[position*STR_W+:LEN_W];

endmodule
