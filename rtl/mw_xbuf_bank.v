// x buffer bank

`include "mw_defs.vh"

module mw_xbuf_bank #(
    parameter WIDTH = 72,
    parameter ROWS = 1024,
    parameter SLICE_ROWS = 256,
    parameter ROW_W = $clog2(ROWS),
    parameter SLICES = ROWS / SLICE_ROWS,
    parameter HALVES = (SLICES > 1) ? 2 : 1
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    read_en,
    input  wire [       ROW_W-1:0] read_row,
    // one write per half, half 1 in the upper bits
    input  wire [      HALVES-1:0] write_en,
    input  wire [HALVES*ROW_W-1:0] write_row,
    input  wire [HALVES*WIDTH-1:0] wdata,
    input  wire [      SLICES-1:0] sleep,
    output wire [       WIDTH-1:0] rdata,
    output wire [       ROW_W-1:0] rrow
);

  localparam SLICE_ROW_W = $clog2(SLICE_ROWS);
  localparam SLICE_W = (SLICES > 1) ? $clog2(SLICES) : 1;
  localparam HALF_SLICES = SLICES / HALVES;

  wire [  SLICES*WIDTH-1:0] slice_rdata;
  wire [       SLICE_W-1:0] read_slice;
  wire [HALVES*SLICE_W-1:0] write_slice;
  wire [       SLICE_W-1:0] last_slice;
  reg                       read_valid_reg;
  reg  [         ROW_W-1:0] read_row_reg;
  reg  [         WIDTH-1:0] rdata_reg;
  reg  [         ROW_W-1:0] rrow_reg;

  genvar h;
  generate
    if (SLICES > 1) begin : g_sel
      assign read_slice = read_row[ROW_W-1:SLICE_ROW_W];
      assign last_slice = read_row_reg[ROW_W-1:SLICE_ROW_W];
      for (h = 0; h < HALVES; h = h + 1) begin : g_half
        assign write_slice[h*SLICE_W+:SLICE_W] = write_row[h*ROW_W+SLICE_ROW_W+:SLICE_W];
      end
    end else begin : g_one
      assign read_slice  = 1'b0;
      assign write_slice = {HALVES{1'b0}};
      assign last_slice  = 1'b0;
    end
  endgenerate

  // Give each slice the write of its half or the read that addresses it
  // The replica never issues both for one slice in a cycle, so a slice can
  // be written while another slice of the bank is read.
  genvar s;
  generate
    for (s = 0; s < SLICES; s = s + 1) begin : g_slice
      localparam H = s / HALF_SLICES;
      wire write_here = write_en[H] && (write_slice[H*SLICE_W+:SLICE_W] == s);
      wire read_here = read_en && (read_slice == s);
      wire [SLICE_ROW_W-1:0] slice_write_row = write_row[H*ROW_W+:SLICE_ROW_W];

      mw_ram_sp #(
          .WIDTH(WIDTH),
          .DEPTH(SLICE_ROWS)
      ) u_ram (
          .clk  (clk),
          .en   (write_here || read_here),
          .we   (write_here),
          .addr (write_here ? slice_write_row : read_row[SLICE_ROW_W-1:0]),
          .wdata(wdata[H*WIDTH+:WIDTH]),
          .rdata(slice_rdata[s*WIDTH+:WIDTH]),
          .sleep(sleep[s])
      );
    end
  endgenerate

  // Track the read to the macro output
  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_reg <= 1'b0;
    end else begin
      read_valid_reg <= read_en;
    end
  end

  always @(posedge clk) begin
    if (read_en) begin
      read_row_reg <= read_row;
    end
  end

  // Register the read word and its row
  always @(posedge clk) begin
    if (read_valid_reg) begin
      rdata_reg <= slice_rdata[last_slice*WIDTH+:WIDTH];
      rrow_reg  <= read_row_reg;
    end
  end

  assign rdata = rdata_reg;
  assign rrow  = rrow_reg;

endmodule
