// x buffer bank

`include "mw_defs.vh"

module mw_xbuf_bank #(
    parameter WIDTH = 72,
    parameter ROWS = 1024,
    parameter SLICE_ROWS = 256,
    parameter ROW_W = $clog2(ROWS),
    parameter SLICES = ROWS / SLICE_ROWS
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              en,
    input  wire              we,
    input  wire [ ROW_W-1:0] row,
    input  wire [ WIDTH-1:0] wdata,
    input  wire [SLICES-1:0] sleep,
    output wire [ WIDTH-1:0] rdata
);

  localparam SLICE_ROW_W = $clog2(SLICE_ROWS);
  localparam SLICE_W = (SLICES > 1) ? $clog2(SLICES) : 1;

  wire [SLICES*WIDTH-1:0] slice_rdata;
  wire [     SLICE_W-1:0] slice_sel;
  reg  [     SLICE_W-1:0] read_slice_reg;
  reg                     read_valid_reg;
  reg  [       WIDTH-1:0] rdata_reg;

  generate
    if (SLICES > 1) begin : g_sel
      assign slice_sel = row[ROW_W-1:SLICE_ROW_W];
    end else begin : g_one
      assign slice_sel = 1'b0;
    end
  endgenerate

  // Stack slices in depth
  genvar s;
  generate
    for (s = 0; s < SLICES; s = s + 1) begin : g_slice
      mw_ram_sp #(
          .WIDTH(WIDTH),
          .DEPTH(SLICE_ROWS)
      ) u_ram (
          .clk  (clk),
          .en   (en && (slice_sel == s)),
          .we   (we),
          .addr (row[SLICE_ROW_W-1:0]),
          .wdata(wdata),
          .rdata(slice_rdata[s*WIDTH+:WIDTH]),
          .sleep(sleep[s])
      );
    end
  endgenerate

  // Track the slice being read
  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_reg <= 1'b0;
    end else begin
      read_valid_reg <= en && !we;
    end
  end

  always @(posedge clk) begin
    if (en && !we) begin
      read_slice_reg <= slice_sel;
    end
  end

  // Register read data
  always @(posedge clk) begin
    if (read_valid_reg) begin
      rdata_reg <= slice_rdata[read_slice_reg*WIDTH+:WIDTH];
    end
  end

  assign rdata = rdata_reg;

endmodule
