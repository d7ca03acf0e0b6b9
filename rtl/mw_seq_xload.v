// Mweru-SpMV x load control

`include "mw_defs.vh"

module mw_seq_xload #(
    parameter LANES        = 16,
    parameter TILE_ENTRIES = 16384
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            start,
    input  wire                            drop,
    input  wire [           `MW_DIM_W-1:0] job_n,
    input  wire [           `MW_DIM_W-1:0] job_w,
    input  wire [      `MW_AXI_ADDR_W-1:0] job_xaddr,
    input  wire [      `MW_AXI_ADDR_W-1:0] job_w_bytes,
    input  wire                            tile_taken,
    input  wire                            lanes_done,
    output wire                            m_xload_valid,
    input  wire                            m_xload_ready,
    output wire [      `MW_AXI_ADDR_W-1:0] m_xload_addr,
    output wire [         `MW_XADDR_W-1:0] m_xload_count,
    output wire [         `MW_XADDR_W-1:0] m_xload_base,
    input  wire                            s_xload_done,
    input  wire                            dtile_fire,
    input  wire                            dtile_last,
    input  wire [      `MW_TILE_NUM_W-1:0] dtile_count,
    input  wire [LANES*`MW_TILE_NUM_W-1:0] lane_tile_count,
    output wire                            x_ready,
    output wire [         `MW_XADDR_W-1:0] dtile_xbase,
    output wire [         `MW_XADDR_W-1:0] m_xext_lo,
    output wire [         `MW_XADDR_W-1:0] m_xext_hi
);

  localparam AW = `MW_AXI_ADDR_W;
  localparam DIMW = `MW_DIM_W;
  localparam XW = `MW_XADDR_W;
  localparam TW = `MW_TILE_NUM_W;
  localparam HALVES = 2;
  localparam [31:0] HALF_32 = TILE_ENTRIES / 2;
  localparam [XW-1:0] HALF_BASE = HALF_32[XW-1:0];

  integer lane;
  integer half;

  // Job mode
  // With one column tile x stays resident for the whole job. With several,
  // every tile has its own load, and narrow tiles alternate halves.
  reg multi_col_reg;
  reg halves_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      multi_col_reg <= 1'b0;
      halves_reg    <= 1'b0;
    end else if (start) begin
      multi_col_reg <= (job_n > job_w);
      halves_reg    <= (job_n > job_w) && (job_w <= HALF_32);
    end
  end

  // Load walk state
  reg [DIMW-1:0] col_rem_reg;
  reg [AW-1:0] xaddr_reg;
  reg [XW-1:0] count_reg;
  reg geom_reg;
  reg load_half_reg;
  reg [1:0] ahead_reg;
  reg first_reg;
  reg skip_reg;
  reg [1:0] pending_reg;
  reg dispatched_reg;

  // Per-half state
  reg [HALVES-1:0] busy_reg;
  reg [HALVES-1:0] closed_reg;
  reg [HALVES-1:0] drained_reg;
  reg [TW-1:0] end_reg[0:HALVES-1];
  reg [XW-1:0] ext_reg[0:HALVES-1];

  // Dispatch state
  reg [1:0] ready_count_reg;
  reg loaded_reg;
  reg disp_half_reg;

  wire xload_fire = m_xload_valid && m_xload_ready;
  wire last_col = (col_rem_reg <= job_w);
  wire wanted = lanes_done && (first_reg || (multi_col_reg && (ahead_reg != 2'd0)));
  wire half_free = !busy_reg[load_half_reg];
  wire slot_free = (pending_reg == 2'd0) || (halves_reg && dispatched_reg && (pending_reg == 2'd1));

  // Walk the column tiles of the loads
  // The count is registered one cycle after the walk moves, and geom_reg
  // holds the next load back for that cycle.
  always @(posedge clk) begin
    count_reg <= last_col ? col_rem_reg[XW-1:0] : job_w[XW-1:0];
    if (!rst_n) begin
      geom_reg <= 1'b0;
    end else begin
      geom_reg <= !(start || xload_fire);
    end
  end

  // Reset the column count, because last_col sizes every load
  always @(posedge clk) begin
    if (!rst_n) col_rem_reg <= {DIMW{1'b0}};
    else if (start) col_rem_reg <= job_n;
    else if (xload_fire) col_rem_reg <= last_col ? job_n : col_rem_reg - job_w;
  end

  always @(posedge clk) begin
    if (start) xaddr_reg <= job_xaddr;
    else if (xload_fire) xaddr_reg <= last_col ? job_xaddr : xaddr_reg + job_w_bytes;
  end

  // Pace loads by the tiles read from the table
  // The first load goes out once the lane table has passed its check, before
  // the first table entry, which belongs to it and adds no credit. A job whose
  // lane table fails therefore reads no x.
  wire ahead_up = tile_taken && multi_col_reg && !skip_reg;
  wire ahead_down = xload_fire && !first_reg;

  always @(posedge clk) begin
    if (!rst_n || drop) begin
      first_reg <= 1'b0;
      skip_reg  <= 1'b0;
    end else if (start) begin
      first_reg <= 1'b1;
      skip_reg  <= 1'b1;
    end else begin
      if (xload_fire) first_reg <= 1'b0;
      if (tile_taken) skip_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || start || drop) begin
      load_half_reg <= 1'b0;
      ahead_reg     <= 2'd0;
    end else begin
      if (ahead_up && !ahead_down) ahead_reg <= ahead_reg + 1'b1;
      else if (ahead_down && !ahead_up) ahead_reg <= ahead_reg - 1'b1;
      if (xload_fire) load_half_reg <= halves_reg ? !load_half_reg : 1'b0;
    end
  end

  // Count loads requested and not yet done
  // With halves a second load may wait in the x buffer behind the running
  // one. Done pulses come back in request order. The second load is held
  // until the first tile is with the decoder, because the fetch serves x
  // ahead of the streams while the lanes are idle, and the first tile needs
  // its streams more than the next tile needs its x.
  always @(posedge clk) begin
    if (!rst_n || start || drop) begin
      dispatched_reg <= 1'b0;
    end else if (dtile_fire) begin
      dispatched_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || start || drop) begin
      pending_reg <= 2'd0;
    end else if (xload_fire && !s_xload_done) begin
      pending_reg <= pending_reg + 1'b1;
    end else if (s_xload_done && !xload_fire) begin
      pending_reg <= pending_reg - 1'b1;
    end
  end

  // Count loads that wait for their decoder tile
  wire ready_up = s_xload_done && multi_col_reg;
  wire ready_down = dtile_fire && multi_col_reg;

  always @(posedge clk) begin
    if (!rst_n || start || drop) begin
      ready_count_reg <= 2'd0;
      loaded_reg      <= 1'b0;
      disp_half_reg   <= 1'b0;
    end else begin
      if (s_xload_done) loaded_reg <= 1'b1;
      if (ready_up && !ready_down) ready_count_reg <= ready_count_reg + 1'b1;
      else if (ready_down && !ready_up) ready_count_reg <= ready_count_reg - 1'b1;
      if (dtile_fire && halves_reg) disp_half_reg <= !disp_half_reg;
    end
  end

  // Compare every lane with the last reader of each half
  reg [HALVES-1:0] reached;

  always @(*) begin
    for (half = 0; half < HALVES; half = half + 1) begin
      reached[half] = 1'b1;
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (lane_tile_count[lane*TW+:TW] < end_reg[half]) reached[half] = 1'b0;
      end
    end
  end

  // Track each half from its load until its last reader is done
  // A half is closed when the last tile that reads it goes to the decoder,
  // and freed once every lane has counted past that tile.
  reg [HALVES-1:0] load_into;
  reg [HALVES-1:0] close_into;

  always @(*) begin
    for (half = 0; half < HALVES; half = half + 1) begin
      load_into[half]  = xload_fire && (load_half_reg == half[0]);
      close_into[half] = dtile_fire && (disp_half_reg == half[0]) && (multi_col_reg || dtile_last);
    end
  end

  always @(posedge clk) begin
    for (half = 0; half < HALVES; half = half + 1) begin
      if (!rst_n || start || drop) begin
        busy_reg[half]    <= 1'b0;
        closed_reg[half]  <= 1'b0;
        drained_reg[half] <= 1'b0;
        ext_reg[half]     <= {XW{1'b0}};
      end else begin
        drained_reg[half] <= closed_reg[half] && reached[half] && !load_into[half];
        if (load_into[half]) begin
          busy_reg[half]   <= 1'b1;
          closed_reg[half] <= 1'b0;
          ext_reg[half]    <= count_reg;
        end else if (busy_reg[half] && drained_reg[half]) begin
          busy_reg[half]   <= 1'b0;
          closed_reg[half] <= 1'b0;
          ext_reg[half]    <= {XW{1'b0}};
        end
        if (close_into[half]) closed_reg[half] <= 1'b1;
      end
    end
  end

  // Reset the end counts, because every half compares them with the lane
  // counts in every cycle
  always @(posedge clk) begin
    for (half = 0; half < HALVES; half = half + 1) begin
      if (!rst_n) end_reg[half] <= {TW{1'b0}};
      else if (close_into[half]) end_reg[half] <= dtile_count + 1'b1;
    end
  end

  // Drive outputs
  assign m_xload_valid = rst_n && wanted && geom_reg && slot_free && half_free && !start && !drop;
  assign m_xload_addr = xaddr_reg;
  assign m_xload_count = count_reg;
  assign m_xload_base = load_half_reg ? HALF_BASE : {XW{1'b0}};
  assign x_ready = multi_col_reg ? (ready_count_reg != 2'd0) : loaded_reg;
  assign dtile_xbase = disp_half_reg ? HALF_BASE : {XW{1'b0}};
  assign m_xext_lo = ext_reg[0];
  assign m_xext_hi = ext_reg[1];

endmodule
