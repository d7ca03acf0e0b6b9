// Combiner lane window

`include "mw_defs.vh"

module mw_comb_window #(
    parameter WINDOW = 4,
    parameter CTX_W  = 6,
    parameter CNT_W  = 5
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        flush,
    input  wire                        value_valid,
    input  wire                        value_tile_end,
    input  wire [        `MW_FP_W-1:0] value_data,
    input  wire [       `MW_ROW_W-1:0] value_row,
    input  wire                        ticket_valid,
    input  wire [           CTX_W-1:0] ticket_ctx,
    input  wire [           CNT_W-1:0] ticket_pos,
    output wire                        pair,
    input  wire                        remove,
    input  wire [  $clog2(WINDOW)-1:0] remove_slot,
    output wire [          WINDOW-1:0] entry_valid,
    output wire [    WINDOW*CTX_W-1:0] entry_ctx,
    output wire [    WINDOW*CNT_W-1:0] entry_pos,
    output wire [WINDOW*`MW_ROW_W-1:0] entry_row,
    output wire [ WINDOW*`MW_FP_W-1:0] entry_data
);
  localparam FP_W = `MW_FP_W;
  localparam ROW_W = `MW_ROW_W;
  localparam COUNT_W = $clog2(WINDOW + 1);
  localparam [COUNT_W-1:0] FULL = WINDOW;

  integer e;

  reg [COUNT_W-1:0] count_reg;
  reg [  CTX_W-1:0] ctx_reg  [0:WINDOW-1];
  reg [  CNT_W-1:0] pos_reg  [0:WINDOW-1];
  reg [  ROW_W-1:0] row_reg  [0:WINDOW-1];
  reg [   FP_W-1:0] data_reg [0:WINDOW-1];

  // Pair the next segment sum with its ticket while there is room
  wire [COUNT_W-1:0] kept;

  assign pair = value_valid & ~value_tile_end & ticket_valid & (count_reg != FULL) & ~flush;
  assign kept = count_reg - {{(COUNT_W - 1) {1'b0}}, remove};

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      count_reg <= kept + {{(COUNT_W - 1) {1'b0}}, pair};
    end
  end

  // Close the gap of a removed entry, then append the new one
  always @(posedge clk) begin
    for (e = 0; e < WINDOW; e = e + 1) begin
      if (remove && (e >= remove_slot) && (e < WINDOW - 1)) begin
        ctx_reg[e]  <= ctx_reg[e+1];
        pos_reg[e]  <= pos_reg[e+1];
        row_reg[e]  <= row_reg[e+1];
        data_reg[e] <= data_reg[e+1];
      end
      if (pair && (kept == e[COUNT_W-1:0])) begin
        ctx_reg[e]  <= ticket_ctx;
        pos_reg[e]  <= ticket_pos;
        row_reg[e]  <= value_row;
        data_reg[e] <= value_data;
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < WINDOW; g = g + 1) begin : g_entry
      assign entry_valid[g] = (g < count_reg);
      assign entry_ctx[g*CTX_W+:CTX_W] = ctx_reg[g];
      assign entry_pos[g*CNT_W+:CNT_W] = pos_reg[g];
      assign entry_row[g*ROW_W+:ROW_W] = row_reg[g];
      assign entry_data[g*FP_W+:FP_W] = data_reg[g];
    end
  endgenerate

endmodule
