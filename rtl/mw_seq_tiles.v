// Mweru-SpMV tile table reader

`include "mw_defs.vh"

module mw_seq_tiles #(
    parameter LANES = 16,
    parameter DEPTH = 4
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      start,
    input  wire                      drop,
    input  wire                      enable,
    input  wire [     `MW_DIM_W-1:0] job_m,
    input  wire [     `MW_DIM_W-1:0] job_n,
    input  wire [     `MW_DIM_W-1:0] job_h,
    input  wire [     `MW_DIM_W-1:0] job_w,
    input  wire [`MW_AXI_ADDR_W-1:0] job_ttaddr,
    output wire                      want,
    output wire [`MW_AXI_ADDR_W-1:0] want_addr,
    output wire [               3:0] want_beats,
    input  wire                      grant,
    input  wire                      beat_valid,
    output wire                      entry_complete,
    output wire                      entry_last,
    input  wire                      entry_pop
);

  localparam AW = `MW_AXI_ADDR_W;
  localparam DIMW = `MW_DIM_W;
  localparam TILE_BEATS = LANES / 4;
  localparam CNT_W = $clog2(DEPTH + 1);
  localparam [31:0] DEPTH_32 = DEPTH;
  localparam [CNT_W-1:0] DEPTH_C = DEPTH_32[CNT_W-1:0];
  localparam [31:0] TILE_BEATS_32 = TILE_BEATS;
  localparam [3:0] TILE_BEATS_4 = TILE_BEATS_32[3:0];

  reg  [   AW-1:0] ptr_reg;
  reg  [      3:0] tile_left_reg;
  reg  [CNT_W-1:0] reserved_reg;
  reg  [CNT_W-1:0] assembling_reg;
  reg  [ DIMW-1:0] walk_row_rem_reg;
  reg  [ DIMW-1:0] walk_col_rem_reg;
  reg              walk_done_reg;
  reg  [      3:0] beat_index_reg;

  wire             tile_open = (tile_left_reg != 4'd0);
  wire             can_open = enable && !walk_done_reg && (reserved_reg != DEPTH_C);
  wire [      3:0] avail = tile_open ? tile_left_reg : (can_open ? TILE_BEATS_4 : 4'd0);
  wire             open_now = grant && !tile_open;
  wire             walk_last_col = (walk_col_rem_reg <= job_w);
  wire             walk_last_row = (walk_row_rem_reg <= job_h);

  // Size the next burst
  // A burst stays inside its 256-byte block and inside one entry.
  wire [      3:0] block_room = 4'd8 - {1'b0, ptr_reg[7:5]};
  wire [      3:0] burst = (avail < block_room) ? avail : block_room;

  // Open entries and walk the table
  always @(posedge clk) begin
    if (!rst_n) begin
      ptr_reg          <= {AW{1'b0}};
      tile_left_reg    <= 4'd0;
      reserved_reg     <= {CNT_W{1'b0}};
      walk_row_rem_reg <= {DIMW{1'b0}};
      walk_col_rem_reg <= {DIMW{1'b0}};
      walk_done_reg    <= 1'b1;
    end else if (start) begin
      ptr_reg          <= job_ttaddr;
      tile_left_reg    <= 4'd0;
      reserved_reg     <= {CNT_W{1'b0}};
      walk_row_rem_reg <= job_m;
      walk_col_rem_reg <= job_n;
      walk_done_reg    <= 1'b0;
    end else if (drop) begin
      tile_left_reg <= 4'd0;
      reserved_reg  <= {CNT_W{1'b0}};
      walk_done_reg <= 1'b1;
    end else begin
      if (grant) begin
        ptr_reg       <= ptr_reg + {{(AW - 9) {1'b0}}, burst, 5'd0};
        tile_left_reg <= avail - burst;
      end
      if (open_now) begin
        if (walk_last_col) begin
          walk_col_rem_reg <= job_n;
          walk_row_rem_reg <= walk_row_rem_reg - job_h;
        end else begin
          walk_col_rem_reg <= walk_col_rem_reg - job_w;
        end
        if (walk_last_col && walk_last_row) walk_done_reg <= 1'b1;
      end
      if (open_now && !entry_pop) reserved_reg <= reserved_reg + 1'b1;
      else if (entry_pop && !open_now) reserved_reg <= reserved_reg - 1'b1;
    end
  end

  // Count the beats of each entry
  assign entry_complete = beat_valid && (beat_index_reg == TILE_BEATS_4 - 1'b1);

  always @(posedge clk) begin
    if (!rst_n || start || drop) beat_index_reg <= 4'd0;
    else if (beat_valid) beat_index_reg <= entry_complete ? 4'd0 : beat_index_reg + 1'b1;
  end

  // Mark the last entry of the job
  // Entries complete in the order they were opened, so the last one is the
  // only one left to assemble once the walk is done.
  always @(posedge clk) begin
    if (!rst_n || start || drop) assembling_reg <= {CNT_W{1'b0}};
    else if (open_now && !entry_complete) assembling_reg <= assembling_reg + 1'b1;
    else if (entry_complete && !open_now) assembling_reg <= assembling_reg - 1'b1;
  end

  assign entry_last = walk_done_reg && (assembling_reg == {{(CNT_W - 1) {1'b0}}, 1'b1});

  // Drive outputs
  assign want       = (avail != 4'd0) && !drop;
  assign want_addr  = ptr_reg;
  assign want_beats = burst;

endmodule
