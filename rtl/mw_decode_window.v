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
    output wire [            `MW_LEN_W-1:0] load_len,
    output reg                              load_one,
    output wire                             after_ready,
    output wire                             after_one
);

  localparam WIN = `MW_STR_WIN;
  localparam WIN_W = `MW_STR_WIN_W;
  localparam STR_W = `MW_STR_W;
  localparam LEN_W = `MW_LEN_W;

  reg     [WIN_W-1:0] position;
  reg                 leading;
  reg     [  WIN-1:0] available;
  reg     [  WIN-1:0] zero_type;
  reg     [  WIN-1:0] length_one;
  reg                 zero_run;
  reg     [STR_W-1:0] entry;
  reg     [    WIN:0] found_from;
  reg     [    WIN:0] one_from;
  reg     [  WIN-1:0] found_at;
  reg                 after_found;
  reg                 after_length_one;
  integer             j;

  // Classify the visible entries
  always @(*) begin
    for (j = 0; j < WIN; j = j + 1) begin
      entry = window[j*STR_W+:STR_W];
      available[j] = (visible > j[WIN_W-1:0]) && (left > j);
      zero_type[j] = entry[`MW_SE_CONT] ? entry[`MW_SE_EMPTY] : (entry[`MW_SE_LEN] == {LEN_W{1'b0}});
      length_one[j] = !(entry[`MW_SE_CONT] && entry[`MW_SE_EMPTY]) &&
          (entry[`MW_SE_LEN] == {{(LEN_W - 1) {1'b0}}, 1'b1});
    end
  end

  // Flag a LENGTH of 1 on the entry found
  always @(*) begin
    load_one = 1'b0;
    zero_run = 1'b1;
    for (j = 0; j < WIN; j = j + 1) begin
      if (zero_run && available[j] && !zero_type[j] && length_one[j]) load_one = 1'b1;
      zero_run = zero_run && available[j] && zero_type[j];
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

  // Scan the entries behind every start for the next serve
  // The decoder registers whether the window left after this cycle's pop already shows the
  // lane's next serve. Entries arriving later only extend the window, so the bit is safe to
  // use one cycle on.
  always @(*) begin
    found_from[WIN] = 1'b0;
    one_from[WIN]   = 1'b0;
    for (j = WIN - 1; j >= 0; j = j - 1) begin
      found_from[j] = available[j] && (!zero_type[j] || found_from[j+1]);
      one_from[j]   = available[j] && (zero_type[j] ? one_from[j+1] : length_one[j]);
    end
  end

  // Mark the position found
  always @(*) begin
    for (j = 0; j < WIN; j = j + 1) begin
      found_at[j] = found && (position == j[WIN_W-1:0]);
    end
  end

  // Select the scan behind the entry found
  always @(*) begin
    after_found = 1'b0;
    after_length_one = 1'b0;
    for (j = 0; j < WIN; j = j + 1) begin
      if (found_at[j]) begin
        after_found = found_from[j+1];
        after_length_one = one_from[j+1];
      end
    end
  end

  assign after_ready = after_found || (left <= {{(`MW_CNT_W - WIN_W) {1'b0}}, visible});
  assign after_one = after_found && after_length_one;

  // Leave once every remaining entry is visible and zero-type
  assign leave = !found && (left <= {{(`MW_CNT_W - WIN_W) {1'b0}}, visible});
  assign pop_done = found ? position + 1'b1 : left[WIN_W-1:0];
  assign load_len = window[position*STR_W+:LEN_W];

endmodule
