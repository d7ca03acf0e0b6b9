// y buffer row flags

`include "mw_defs.vh"

module mw_ybuf_flags #(
    parameter LANES = 16,
    parameter TILE_ENTRIES = 16384,
    parameter UPD_RATE = 2,
    parameter WB_ROWS = 4,
    parameter Y_BANKS = 8
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          run,
    input  wire                          abort,
    // row tile
    input  wire                          tile_fire,
    input  wire                          tile_active,
    input  wire                          last_col,
    input  wire [         `MW_ROW_W-1:0] tile_rows,
    // row marks
    input  wire                          s_rmark_valid,
    output wire                          s_rmark_ready,
    input  wire [         `MW_ROW_W-1:0] s_rmark_upto,
    input  wire [             LANES-1:0] s_rmark_set,
    input  wire [   LANES*`MW_ROW_W-1:0] s_rmark_row,
    input  wire                          s_rmark_final,
    output wire [         `MW_ROW_W-1:0] upto,
    // updates
    input  wire [          UPD_RATE-1:0] issue,
    input  wire [UPD_RATE*`MW_ROW_W-1:0] issue_row,
    input  wire [UPD_RATE*`MW_ROW_W-1:0] lookup_row,
    output reg  [          UPD_RATE-1:0] lookup_written,
    input  wire [          UPD_RATE-1:0] write_valid,
    input  wire [UPD_RATE*`MW_ROW_W-1:0] write_row,
    // frontier group
    input  wire [         `MW_ROW_W-1:0] frontier,
    input  wire [         `MW_ROW_W-1:0] frontier_next,
    input  wire                          group_issue,
    output reg                           frontier_ok,
    output reg  [           WB_ROWS-1:0] frontier_mask,
    output reg  [           WB_ROWS-1:0] frontier_read,
    output reg  [           Y_BANKS-1:0] frontier_banks
);

  localparam ROW_W = `MW_ROW_W;
  localparam ENTRY_W = $clog2(TILE_ENTRIES);
  localparam BANK_W = $clog2(Y_BANKS);
  localparam LANE_W = $clog2(LANES);
  localparam GROUP_W = $clog2(WB_ROWS);
  localparam MARK_ROWS = (LANES < 4) ? LANES : 4;
  localparam [31:0] MARK_ROWS_32 = MARK_ROWS;
  localparam [LANE_W:0] MARK_LIMIT = MARK_ROWS_32[LANE_W:0];

  integer                       l;
  integer                       u;
  integer                       j;
  integer                       k;

  reg     [          ROW_W-1:0] upto_reg;
  reg                           final_reg;
  reg     [   TILE_ENTRIES-1:0] written_reg;
  reg     [   TILE_ENTRIES-1:0] pending_reg;
  reg     [   TILE_ENTRIES-1:0] pending_flip;
  wire                          mark_fire;

  // Mark holding and apply stages
  reg                           mark_valid_reg;
  reg     [          LANES-1:0] mark_set_reg;
  reg     [    LANES*ROW_W-1:0] mark_row_reg;
  reg     [          ROW_W-1:0] mark_upto_reg;
  reg                           mark_final_reg;
  reg     [          LANES-1:0] mark_left;
  reg     [          LANES-1:0] mark_take;
  reg     [      MARK_ROWS-1:0] apply_valid;
  reg     [MARK_ROWS*ROW_W-1:0] apply_row;
  reg     [      MARK_ROWS-1:0] apply_valid_reg;
  reg     [MARK_ROWS*ROW_W-1:0] apply_row_reg;
  reg                           apply_upto_valid_reg;
  reg     [          ROW_W-1:0] apply_upto_reg;
  reg                           apply_final_reg;
  reg     [           LANE_W:0] mark_count;
  wire                          mark_done;
  wire                          mark_fits;


  // Judge the frontier group a cycle ahead
  reg     [          ROW_W-1:0] probe_start;
  reg     [          ROW_W-1:0] probe_row;
  reg     [        ENTRY_W-1:0] probe_base;
  reg     [        WB_ROWS-1:0] probe_written;
  reg     [        WB_ROWS-1:0] probe_pending;
  reg     [                1:0] probe_ok;
  reg     [        WB_ROWS-1:0] probe_mask           [0:1];
  reg     [        WB_ROWS-1:0] probe_read           [0:1];
  reg     [        Y_BANKS-1:0] probe_banks          [0:1];

  always @* begin
    for (k = 0; k < 2; k = k + 1) begin
      probe_start = (k == 1) ? frontier_next : frontier;
      probe_ok[k] = tile_active && last_col && (probe_start < tile_rows);
      probe_banks[k] = {Y_BANKS{1'b0}};

      // Read the group's flags as one aligned word
      probe_base = {probe_start[ENTRY_W-1:GROUP_W], {GROUP_W{1'b0}}};
      probe_written = written_reg[probe_base+:WB_ROWS];
      probe_pending = pending_reg[probe_base+:WB_ROWS];
      for (j = 0; j < WB_ROWS; j = j + 1) begin
        probe_row = {probe_start[ROW_W-1:GROUP_W], j[GROUP_W-1:0]};
        probe_mask[k][j] = (probe_row < tile_rows);
        probe_read[k][j] = probe_mask[k][j] && probe_written[j];
        if (probe_mask[k][j] && (probe_row >= upto_reg || probe_pending[j])) begin
          probe_ok[k] = 1'b0;
        end
        if (probe_read[k][j]) begin
          probe_banks[k][probe_row[BANK_W-1:0]] = 1'b1;
        end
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

  always @(posedge clk) begin
    if (tile_active) begin
      frontier_mask  <= probe_mask[group_issue];
      frontier_read  <= probe_read[group_issue];
      frontier_banks <= probe_banks[group_issue];
    end
  end


  // Hold a mark and apply up to MARK_ROWS of its rows per cycle
  always @* begin
    mark_left = mark_set_reg;
    apply_row = {MARK_ROWS * ROW_W{1'b0}};
    for (k = 0; k < MARK_ROWS; k = k + 1) begin
      mark_take = mark_left & (~mark_left + 1'b1);
      apply_valid[k] = mark_valid_reg && (mark_left != 0);
      for (l = 0; l < LANES; l = l + 1) begin
        if (mark_take[l]) begin
          apply_row[k*ROW_W+:ROW_W] = mark_row_reg[l*ROW_W+:ROW_W];
        end
      end
      mark_left = mark_left & ~mark_take;
    end
  end

  // Count the held rows apart from the picks to keep ready short
  always @* begin
    mark_count = {(LANE_W + 1) {1'b0}};
    for (l = 0; l < LANES; l = l + 1) begin
      mark_count = mark_count + {{LANE_W{1'b0}}, mark_set_reg[l]};
    end
  end

  assign mark_fits = (mark_count <= MARK_LIMIT);
  assign mark_done = mark_valid_reg && mark_fits;

  // Row marks of the next row tile wait for it to start
  assign s_rmark_ready = run && (abort || (tile_active && !final_reg &&
      !(mark_valid_reg && mark_final_reg) && !(apply_upto_valid_reg && apply_final_reg) &&
      (!mark_valid_reg || mark_fits)));
  assign mark_fire = s_rmark_valid && s_rmark_ready && !abort;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      mark_valid_reg       <= 1'b0;
      mark_set_reg         <= {LANES{1'b0}};
      apply_valid_reg      <= {MARK_ROWS{1'b0}};
      apply_upto_valid_reg <= 1'b0;
    end else begin
      apply_valid_reg      <= apply_valid;
      apply_upto_valid_reg <= mark_done;
      if (mark_fire) begin
        mark_valid_reg <= 1'b1;
        mark_set_reg   <= s_rmark_set;
      end else begin
        if (mark_done) begin
          mark_valid_reg <= 1'b0;
        end
        mark_set_reg <= mark_left;
      end
    end
  end

  always @(posedge clk) begin
    if (mark_fire) begin
      mark_row_reg   <= s_rmark_row;
      mark_upto_reg  <= s_rmark_upto;
      mark_final_reg <= s_rmark_final;
    end
    if (apply_valid != 0) begin
      apply_row_reg <= apply_row;
    end
    if (mark_done) begin
      apply_upto_reg  <= mark_upto_reg;
      apply_final_reg <= mark_final_reg;
    end
  end

  // Written flags are set at issue
  /* verilator lint_off WIDTHCONCAT */
  always @(posedge clk) begin
    if (!rst_n || tile_fire) begin
      written_reg <= {TILE_ENTRIES{1'b0}};
    end else begin
      for (u = 0; u < UPD_RATE; u = u + 1) begin
        if (issue[u]) begin
          written_reg[issue_row[u*ROW_W+:ENTRY_W]] <= 1'b1;
        end
      end
    end
  end

  // Pending toggles on a row mark and on the last column tile write
  always @* begin
    pending_flip = {TILE_ENTRIES{1'b0}};
    for (k = 0; k < MARK_ROWS; k = k + 1) begin
      if (apply_valid_reg[k]) begin
        pending_flip[apply_row_reg[k*ROW_W+:ENTRY_W]] = !pending_flip[apply_row_reg[k*ROW_W+:ENTRY_W]];
      end
    end
    if (last_col) begin
      for (u = 0; u < UPD_RATE; u = u + 1) begin
        if (write_valid[u]) begin
          pending_flip[write_row[u*ROW_W+:ENTRY_W]] = !pending_flip[write_row[u*ROW_W+:ENTRY_W]];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || tile_fire) begin
      pending_reg <= {TILE_ENTRIES{1'b0}};
    end else begin
      pending_reg <= pending_reg ^ pending_flip;
    end
  end
  /* verilator lint_on WIDTHCONCAT */


  // Update marks and dealt rows
  always @(posedge clk) begin
    if (!rst_n || abort || tile_fire) begin
      upto_reg  <= {ROW_W{1'b0}};
      final_reg <= 1'b0;
    end else if (apply_upto_valid_reg) begin
      upto_reg  <= apply_upto_reg;
      final_reg <= apply_final_reg;
    end
  end

  assign upto = upto_reg;

  // Look up the written flag of each slot queue head
  always @* begin
    for (u = 0; u < UPD_RATE; u = u + 1) begin
      lookup_written[u] = written_reg[lookup_row[u*ROW_W+:ENTRY_W]];
    end
  end

endmodule
