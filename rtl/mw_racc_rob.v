// Row accumulator reorder buffer

`include "mw_defs.vh"

module mw_racc_rob #(
    parameter DEPTH = 32,
    parameter ROB_W = 5
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 flush,
    input  wire                 alloc,
    input  wire                 alloc_done,
    input  wire                 alloc_tile_end,
    input  wire                 alloc_row_load,
    input  wire                 alloc_data_load,
    input  wire [`MW_ROW_W-1:0] alloc_row,
    input  wire [ `MW_FP_W-1:0] alloc_data,
    output wire [    ROB_W-1:0] tail,
    output wire [      ROB_W:0] count,
    input  wire                 retire,
    input  wire [    ROB_W-1:0] retire_index,
    input  wire [ `MW_FP_W-1:0] retire_data,
    output wire                 m_upd_valid,
    input  wire                 m_upd_ready,
    output wire [ `MW_FP_W-1:0] m_upd_data,
    output wire [`MW_ROW_W-1:0] m_upd_row,
    output wire                 m_upd_tile_end
);
  localparam FP_W = `MW_FP_W;
  localparam ROW_W = `MW_ROW_W;
  localparam CNT_W = ROB_W + 1;

  reg  [DEPTH-1:0] done_reg;
  reg  [DEPTH-1:0] tile_end_reg;
  reg  [ FP_W-1:0] data_reg     [0:DEPTH-1];
  reg  [ROW_W-1:0] row_reg      [0:DEPTH-1];
  reg  [ROB_W-1:0] head_reg;
  reg  [ROB_W-1:0] tail_reg;
  reg  [CNT_W-1:0] count_reg;
  wire             pop;

  assign tail = tail_reg;
  assign count = count_reg;
  assign m_upd_valid = rst_n & ~flush & (count_reg != {CNT_W{1'b0}}) & done_reg[head_reg];
  assign m_upd_data = data_reg[head_reg];
  assign m_upd_row = row_reg[head_reg];
  assign m_upd_tile_end = tile_end_reg[head_reg];
  assign pop = m_upd_valid & m_upd_ready;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      head_reg <= {ROB_W{1'b0}};
      tail_reg <= {ROB_W{1'b0}};
      count_reg <= {CNT_W{1'b0}};
      done_reg <= {DEPTH{1'b0}};
      tile_end_reg <= {DEPTH{1'b0}};
    end else begin
      if (pop) begin
        done_reg[head_reg] <= 1'b0;
        head_reg <= head_reg + 1'b1;
      end
      if (retire) begin
        done_reg[retire_index] <= 1'b1;
      end
      if (alloc) begin
        done_reg[tail_reg] <= alloc_done;
        tile_end_reg[tail_reg] <= alloc_tile_end;
        tail_reg <= tail_reg + 1'b1;
      end
      count_reg <= count_reg + {{(CNT_W - 1) {1'b0}}, alloc} - {{(CNT_W - 1) {1'b0}}, pop};
    end
  end

  // Rows and values
  always @(posedge clk) begin
    if (alloc_row_load) begin
      row_reg[tail_reg] <= alloc_row;
    end
    if (alloc_data_load) begin
      data_reg[tail_reg] <= alloc_data;
    end
    if (retire) begin
      data_reg[retire_index] <= retire_data;
    end
  end

endmodule
