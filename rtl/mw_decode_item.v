// Decoder row placement and lane items

`include "mw_defs.vh"

module mw_decode_item #(
    parameter LANES = 16,
    parameter SUM_W = `MW_ROW_W + 6
) (
    input wire clk,
    input wire rst_n,
    /* verilator lint_off SYMRSVDWORD */
    input wire abort,
    /* verilator lint_on SYMRSVDWORD */
    input wire advance,
    input wire fmt,

    // Tile
    input wire [  `MW_ROW_W-1:0] rows,
    input wire [  `MW_LEN_W-1:0] width,
    input wire [`MW_XADDR_W-1:0] xbase,
    input wire                   last_col,

    // Placed record
    input wire                       place_valid,
    input wire [    LANES*SUM_W-1:0] place_first,
    input wire [    LANES*SUM_W-1:0] place_end,
    input wire [          SUM_W-1:0] place_total,
    input wire [LANES*`MW_LEN_W-1:0] place_len,
    input wire [          LANES-1:0] place_nonzero,
    input wire [          LANES-1:0] place_cont,
    input wire [          LANES-1:0] place_leave,
    input wire [          LANES-1:0] place_error,
    input wire [          LANES-1:0] place_phase,
    input wire                       place_tile_end,

    // Checks and the record taken
    output wire       error_any,
    output wire [3:0] error_lane,
    output wire       take,

    // Combiner order
    output wire [          LANES-1:0] order_mask,
    output wire [          LANES-1:0] row_start,
    output wire [LANES*`MW_ROW_W-1:0] order_row,
    output wire [          LANES-1:0] order_phase,

    // Lane items, row marks and row close
    output wire [           LANES-1:0] item_valid,
    output wire [LANES*`MW_LJOB_W-1:0] item_data,
    output wire [           LANES-1:0] item_known,
    output wire                        mark_valid,
    output wire [       `MW_ROW_W-1:0] mark_upto,
    output wire [           LANES-1:0] mark_set,
    output wire [ LANES*`MW_ROW_W-1:0] mark_row,
    output wire                        mark_final,
    output wire                        close_valid,
    output wire [       `MW_ROW_W-1:0] close_last
);

  localparam LEN_W = `MW_LEN_W;
  localparam ROW_W = `MW_ROW_W;
  localparam JOB_W = `MW_LJOB_W;
  localparam LANE_W = 4;

  reg [SUM_W-1:0] row_base_reg;
  reg [LANES*ROW_W-1:0] last_row_reg;
  reg [LANES-1:0] last_row_valid_reg;
  reg [LANES-1:0] item_valid_reg;
  reg [LANES*JOB_W-1:0] item_data_reg;
  reg [LANES-1:0] item_known_reg;
  reg mark_valid_reg;
  reg [ROW_W-1:0] mark_upto_reg;
  reg [LANES-1:0] mark_set_reg;
  reg [LANES*ROW_W-1:0] mark_row_reg;
  reg mark_final_reg;
  reg close_valid_reg;
  reg [ROW_W-1:0] close_last_reg;
  integer index;
  integer item;

  genvar lane;

  wire [SUM_W-1:0] rows_wide = {{(SUM_W - ROW_W) {1'b0}}, rows};
  wire [SUM_W-1:0] rows_after = row_base_reg + place_total;
  wire [LANES*SUM_W-1:0] entry_row;
  wire [LANES-1:0] lane_error;
  wire [LANES-1:0] seg_first;
  wire [LANES-1:0] item_next;
  wire [LANES*JOB_W-1:0] item_data_next;
  wire [LANES-1:0] item_known_next;
  wire rows_short = place_tile_end && (rows_after != rows_wide);
  wire mark_next = last_col && (place_tile_end || (rows_after != row_base_reg));
  wire close_next = (rows_after != {SUM_W{1'b0}});
  reg [LANE_W-1:0] lowest_lane;

  // Take the record unless a check fails
  assign error_any = place_valid && ((lane_error != {LANES{1'b0}}) || rows_short);
  assign take = advance && place_valid && !error_any;
  assign row_start = place_nonzero & ~place_cont;
  assign order_mask = place_nonzero & seg_first;
  assign order_phase = order_mask & place_phase;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_item
      wire [SUM_W-1:0] row = row_base_reg + place_first[lane*SUM_W+:SUM_W];
      wire [SUM_W-1:0] lane_end = row_base_reg + place_end[lane*SUM_W+:SUM_W];
      wire [LEN_W-1:0] length = place_len[lane*LEN_W+:LEN_W];
      wire             nonzero = place_nonzero[lane];
      wire             full = (length == `MW_BLOCK_LEN);
      reg  [JOB_W-1:0] job;

      assign entry_row[lane*SUM_W+:SUM_W] = row;
      assign order_row[lane*ROW_W+:ROW_W] = row[ROW_W-1:0];
      assign lane_error[lane] = place_error[lane] || (lane_end > rows_wide);
      assign seg_first[lane] = !(place_cont[lane] && last_row_valid_reg[lane] &&
          (last_row_reg[lane*ROW_W+:ROW_W] == row[ROW_W-1:0]));
      assign item_next[lane] = nonzero || place_leave[lane];

      // Leave seg_last open on a full block unless a lane above starts a row in this record
      assign item_known_next[lane] = !nonzero || (fmt == `MW_FMT_ROW) || !full ||
          (place_end[lane*SUM_W+:SUM_W] != place_total);

      always @(*) begin
        job = {JOB_W{1'b0}};
        job[`MW_LJOB_TILE_END] = !nonzero;
        if (nonzero) begin
          job[`MW_LJOB_SEG_FIRST] = seg_first[lane];
          job[`MW_LJOB_SEG_LAST] = item_known_next[lane];
          job[`MW_LJOB_ROW] = row[ROW_W-1:0];
          job[`MW_LJOB_LEN] = length;
          job[`MW_LJOB_WIDTH] = width;
          job[`MW_LJOB_XBASE] = xbase;
        end
      end

      assign item_data_next[lane*JOB_W+:JOB_W] = job;

      // Remember the lane's last row in the tile
      always @(posedge clk) begin
        if (!rst_n || abort) begin
          last_row_valid_reg[lane] <= 1'b0;
        end else if (take) begin
          if (place_tile_end) begin
            last_row_valid_reg[lane] <= 1'b0;
          end else if (nonzero) begin
            last_row_valid_reg[lane] <= 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (take && nonzero) begin
          last_row_reg[lane*ROW_W+:ROW_W] <= row[ROW_W-1:0];
        end
      end
    end
  endgenerate

  // Report the first lane in error in global order. A row count that falls short at tile end
  // belongs to no lane and reports lane 0.
  wire [LANES-1:0] early_error = lane_error & ~place_phase;
  wire [LANES-1:0] first_error = (early_error != {LANES{1'b0}}) ? early_error : lane_error;

  always @(*) begin
    lowest_lane = {LANE_W{1'b0}};
    for (index = LANES - 1; index >= 0; index = index - 1) begin
      if (first_error[index]) lowest_lane = index[LANE_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      row_base_reg <= {SUM_W{1'b0}};
    end else if (take) begin
      row_base_reg <= place_tile_end ? {SUM_W{1'b0}} : rows_after;
    end
  end

  // Load the output items
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      item_valid_reg  <= {LANES{1'b0}};
      mark_valid_reg  <= 1'b0;
      close_valid_reg <= 1'b0;
    end else if (advance) begin
      item_valid_reg  <= take ? item_next : {LANES{1'b0}};
      mark_valid_reg  <= take && mark_next;
      close_valid_reg <= take && close_next;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      for (item = 0; item < LANES; item = item + 1) begin
        if (item_next[item]) begin
          item_data_reg[item*JOB_W+:JOB_W] <= item_data_next[item*JOB_W+:JOB_W];
          item_known_reg[item] <= item_known_next[item];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (take && mark_next) begin
      mark_upto_reg  <= place_tile_end ? rows : rows_after[ROW_W-1:0];
      mark_set_reg   <= row_start;
      mark_final_reg <= place_tile_end;
      for (item = 0; item < LANES; item = item + 1) begin
        mark_row_reg[item*ROW_W+:ROW_W] <= entry_row[item*SUM_W+:ROW_W];
      end
    end
  end

  // Track the last row started, which ends the open segments of earlier rows
  always @(posedge clk) begin
    if (take && close_next) begin
      close_last_reg <= rows_after[ROW_W-1:0] - 1'b1;
    end
  end

  assign error_lane  = lowest_lane;
  assign item_valid  = item_valid_reg;
  assign item_data   = item_data_reg;
  assign item_known  = item_known_reg;
  assign mark_valid  = mark_valid_reg;
  assign mark_upto   = mark_upto_reg;
  assign mark_set    = mark_set_reg;
  assign mark_row    = mark_row_reg;
  assign mark_final  = mark_final_reg;
  assign close_valid = close_valid_reg;
  assign close_last  = close_last_reg;

endmodule
