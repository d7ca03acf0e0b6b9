// y buffer row progress

`include "mw_defs.vh"

module mw_ybuf_flags #(
    parameter LANES = 16,
    parameter UPD_RATE = 2,
    parameter WB_ROWS = 4,
    parameter Y_BANKS = 8,
    parameter BUSY_N = 24
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        run,
    input  wire                        abort,
    input  wire                        job_fmt,
    // row tile
    input  wire                        tile_fire,
    input  wire                        tile_active,
    input  wire                        last_col,
    input  wire [       `MW_ROW_W-1:0] tile_rows,
    // row marks
    input  wire                        s_rmark_valid,
    output wire                        s_rmark_ready,
    input  wire [       `MW_ROW_W-1:0] s_rmark_upto,
    input  wire [           LANES-1:0] s_rmark_set,
    input  wire [ LANES*`MW_ROW_W-1:0] s_rmark_row,
    input  wire                        s_rmark_final,
    output wire [       `MW_ROW_W-1:0] upto,
    // updates taken per port, and ports that ended the tile
    input  wire [           LANES-1:0] take,
    input  wire [ LANES*`MW_ROW_W-1:0] take_row,
    input  wire [           LANES-1:0] ended,
    // updates held inside the y buffer
    input  wire [          BUSY_N-1:0] busy_valid,
    input  wire [BUSY_N*`MW_ROW_W-1:0] busy_row,
    // frontier group
    input  wire [       `MW_ROW_W-1:0] frontier,
    input  wire [       `MW_ROW_W-1:0] frontier_next,
    input  wire                        group_issue,
    output reg                         frontier_ok,
    output reg  [         WB_ROWS-1:0] frontier_mask,
    output reg  [         Y_BANKS-1:0] frontier_banks
);

  localparam ROW_W = `MW_ROW_W;
  localparam BANK_W = $clog2(Y_BANKS);
  localparam GROUP_W = $clog2(WB_ROWS);
  localparam GROUP_ID_W = ROW_W - GROUP_W;

  integer                   l;
  integer                   j;
  integer                   k;
  integer                   n;

  // Mark stage
  reg                       mark_valid_reg;
  reg     [      LANES-1:0] mark_set_reg;
  reg     [LANES*ROW_W-1:0] mark_row_reg;
  reg     [      ROW_W-1:0] mark_upto_reg;
  reg                       mark_final_reg;
  reg     [      ROW_W-1:0] upto_reg;
  reg                       final_reg;
  wire                      mark_fire;

  // Row marks of the next row tile wait for it to start
  assign s_rmark_ready = run && (abort || (tile_active && !final_reg &&
      !(mark_valid_reg && mark_final_reg)));
  assign mark_fire = s_rmark_valid && s_rmark_ready && !abort;

  always @(posedge clk) begin
    if (!rst_n || abort || tile_fire) begin
      mark_valid_reg <= 1'b0;
    end else begin
      mark_valid_reg <= mark_fire;
    end
  end

  // Reset the lane set and the final flag, which the row mark handshake and
  // the port marks read
  always @(posedge clk) begin
    if (!rst_n) begin
      mark_set_reg   <= {LANES{1'b0}};
      mark_final_reg <= 1'b0;
    end else if (mark_fire) begin
      mark_set_reg   <= s_rmark_set;
      mark_final_reg <= s_rmark_final;
    end
  end

  always @(posedge clk) begin
    if (mark_fire) begin
      mark_row_reg  <= s_rmark_row;
      mark_upto_reg <= s_rmark_upto;
    end
  end

  // Find the highest marked row of the mark
  // A mark of a decoder cycle that serves two units of time can carry a higher row on a lower
  // lane, so the rows are compared in a tree rather than taken from the highest lane.
  localparam TOP_LEVELS = (LANES > 1) ? $clog2(LANES) : 1;

  wire                      mark_any = (mark_set_reg != {LANES{1'b0}});
  reg     [      ROW_W-1:0] mark_top;
  reg     [LANES*ROW_W-1:0] top_row;
  integer                   level;

  always @* begin
    for (l = 0; l < LANES; l = l + 1) begin
      top_row[l*ROW_W+:ROW_W] = mark_set_reg[l] ? mark_row_reg[l*ROW_W+:ROW_W] : {ROW_W{1'b0}};
    end
    for (level = 0; level < TOP_LEVELS; level = level + 1) begin
      for (l = 0; l + (1 << level) < LANES; l = l + (2 << level)) begin
        if (top_row[(l+(1<<level))*ROW_W+:ROW_W] > top_row[l*ROW_W+:ROW_W]) begin
          top_row[l*ROW_W+:ROW_W] = top_row[(l+(1<<level))*ROW_W+:ROW_W];
        end
      end
    end
    mark_top = top_row[ROW_W-1:0];
  end

  // Record per port the last row marked for it and the last row taken from it.
  // In the block format the combined rows of any lane arrive on the first
  // UPD_RATE ports, so those ports wait for every marked row.
  reg [      LANES-1:0] marked_reg;
  reg [LANES*ROW_W-1:0] marked_row_reg;
  reg [      LANES-1:0] taken_reg;
  reg [LANES*ROW_W-1:0] taken_row_reg;
  reg [      LANES-1:0] port_mark;
  reg [LANES*ROW_W-1:0] port_mark_row;

  always @* begin
    for (l = 0; l < LANES; l = l + 1) begin
      if (job_fmt == `MW_FMT_BLOCK) begin
        port_mark[l] = mark_valid_reg && mark_any && (l < UPD_RATE);
        port_mark_row[l*ROW_W+:ROW_W] = mark_top;
      end else begin
        port_mark[l] = mark_valid_reg && mark_set_reg[l];
        port_mark_row[l*ROW_W+:ROW_W] = mark_row_reg[l*ROW_W+:ROW_W];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || abort || tile_fire) begin
      marked_reg <= {LANES{1'b0}};
      taken_reg  <= {LANES{1'b0}};
      upto_reg   <= {ROW_W{1'b0}};
      final_reg  <= 1'b0;
    end else begin
      marked_reg <= marked_reg | port_mark;
      taken_reg  <= taken_reg | (take & {LANES{last_col}});
      if (mark_valid_reg) begin
        upto_reg  <= mark_upto_reg;
        final_reg <= mark_final_reg;
      end
    end
  end

  // Reset the port rows, which the frontier judgement compares
  always @(posedge clk) begin
    if (!rst_n) begin
      marked_row_reg <= {(LANES * ROW_W) {1'b0}};
      taken_row_reg  <= {(LANES * ROW_W) {1'b0}};
    end else begin
      for (l = 0; l < LANES; l = l + 1) begin
        if (port_mark[l]) begin
          marked_row_reg[l*ROW_W+:ROW_W] <= port_mark_row[l*ROW_W+:ROW_W];
        end
        if (take[l] && last_col) begin
          taken_row_reg[l*ROW_W+:ROW_W] <= take_row[l*ROW_W+:ROW_W];
        end
      end
    end
  end

  assign upto = upto_reg;

  // Hold rows above the last taken row of a port that still owes a marked row
  reg [LANES-1:0] owes;

  always @* begin
    for (l = 0; l < LANES; l = l + 1) begin
      owes[l] = marked_reg[l] && !ended[l] && (!taken_reg[l] ||
          (marked_row_reg[l*ROW_W+:ROW_W] > taken_row_reg[l*ROW_W+:ROW_W]));
    end
  end

  // Judge the frontier group and the next one a cycle ahead
  reg [  ROW_W-1:0] probe_start;
  reg [  ROW_W-1:0] probe_last;
  reg [  ROW_W-1:0] probe_row;
  reg [        1:0] probe_ok;
  reg [        1:0] probe_owed;
  reg [        1:0] probe_busy;
  reg [WB_ROWS-1:0] probe_mask  [0:1];
  reg [Y_BANKS-1:0] probe_banks [0:1];

  always @* begin
    for (k = 0; k < 2; k = k + 1) begin
      probe_start = (k == 1) ? frontier_next : frontier;
      probe_last = {probe_start[ROW_W-1:GROUP_W], {GROUP_W{1'b1}}};
      probe_ok[k] = tile_active && last_col && (probe_start < tile_rows);
      probe_banks[k] = {Y_BANKS{1'b0}};
      for (j = 0; j < WB_ROWS; j = j + 1) begin
        probe_row = {probe_start[ROW_W-1:GROUP_W], j[GROUP_W-1:0]};
        probe_mask[k][j] = (probe_row < tile_rows);
        if (probe_mask[k][j]) begin
          probe_banks[k][probe_row[BANK_W-1:0]] = 1'b1;
          if (probe_row >= upto_reg) begin
            probe_ok[k] = 1'b0;
          end
        end
      end
      probe_owed[k] = 1'b0;
      for (l = 0; l < LANES; l = l + 1) begin
        if (owes[l] && (!taken_reg[l] || taken_row_reg[l*ROW_W+:ROW_W] < probe_last)) begin
          probe_owed[k] = 1'b1;
        end
      end
      probe_busy[k] = 1'b0;
      for (n = 0; n < BUSY_N; n = n + 1) begin
        if (busy_valid[n] &&
            busy_row[n*ROW_W+GROUP_W+:GROUP_ID_W] == probe_start[ROW_W-1:GROUP_W]) begin
          probe_busy[k] = 1'b1;
        end
      end
      if (probe_owed[k] || probe_busy[k]) begin
        probe_ok[k] = 1'b0;
      end
    end
  end

  // A row that has passed stays passed, so the early judgement is safe
  always @(posedge clk) begin
    if (!rst_n || abort || tile_fire) begin
      frontier_ok <= 1'b0;
    end else begin
      frontier_ok <= probe_ok[group_issue];
    end
  end

  // Reset the group rows and banks, which the group issue and the bank
  // selection read
  always @(posedge clk) begin
    if (!rst_n) begin
      frontier_mask  <= {WB_ROWS{1'b0}};
      frontier_banks <= {Y_BANKS{1'b0}};
    end else if (tile_active) begin
      frontier_mask  <= probe_mask[group_issue];
      frontier_banks <= probe_banks[group_issue];
    end
  end

endmodule
