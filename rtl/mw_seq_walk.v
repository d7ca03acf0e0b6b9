// Mweru-SpMV tile walk

`include "mw_defs.vh"

module mw_seq_walk #(
    parameter LANES        = 16,
    parameter TILE_ENTRIES = 16384
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            start,
    input  wire                            drop,
    input  wire                            job_prec,
    input  wire [           `MW_DIM_W-1:0] job_m,
    input  wire [           `MW_DIM_W-1:0] job_n,
    input  wire [           `MW_DIM_W-1:0] job_h,
    input  wire [           `MW_DIM_W-1:0] job_w,
    input  wire [      `MW_AXI_ADDR_W-1:0] job_xaddr,
    input  wire [      `MW_AXI_ADDR_W-1:0] job_yaddr,
    input  wire                            tile_valid,
    output wire                            tile_ready,
    input  wire [            LANES*64-1:0] tile_data,
    input  wire                            lanes_done,
    output wire                            m_xload_valid,
    input  wire                            m_xload_ready,
    output wire [      `MW_AXI_ADDR_W-1:0] m_xload_addr,
    output wire [         `MW_XADDR_W-1:0] m_xload_count,
    output wire [         `MW_XADDR_W-1:0] m_xload_base,
    input  wire                            s_xload_done,
    output wire [         `MW_XADDR_W-1:0] m_xext_lo,
    output wire [         `MW_XADDR_W-1:0] m_xext_hi,
    output wire                            m_dtile_valid,
    input  wire                            m_dtile_ready,
    output wire [            LANES*32-1:0] m_dtile_nnz,
    output wire [            LANES*32-1:0] m_dtile_str,
    output wire [           `MW_ROW_W-1:0] m_dtile_rows,
    output wire [         `MW_XADDR_W-1:0] m_dtile_width,
    output wire [         `MW_XADDR_W-1:0] m_dtile_xbase,
    output wire                            m_dtile_first_col,
    output wire                            m_dtile_last_col,
    output wire                            m_ytile_valid,
    input  wire                            m_ytile_ready,
    output wire [           `MW_ROW_W-1:0] m_ytile_rows,
    output wire [      `MW_AXI_ADDR_W-1:0] m_ytile_addr,
    output wire [                    31:0] m_ytile_cols,
    output wire                            m_ytile_last_job,
    input  wire                            s_ytile_issued,
    input  wire [               LANES-1:0] s_lane_tile_done,
    output wire                            job_done,
    output wire                            walk_over,
    output wire                            tile_step,
    output wire [      `MW_TILE_NUM_W-1:0] dtile_count,
    output wire [LANES*`MW_TILE_NUM_W-1:0] lane_tile_count
);

  localparam AW = `MW_AXI_ADDR_W;
  localparam DIMW = `MW_DIM_W;
  localparam XW = `MW_XADDR_W;
  localparam RW = `MW_ROW_W;
  localparam TW = `MW_TILE_NUM_W;
  localparam CW = LANES * 32;
  localparam YPEND_W = 4;

  // Count column tiles
  // ceil(N / W) comes from a restoring divider that runs once per job while
  // the lane table is read, so no divide sits on a timing path.
  reg  [DIMW-1:0] div_num_reg;
  reg  [DIMW-1:0] div_rem_reg;
  reg  [DIMW-1:0] div_quot_reg;
  reg  [     5:0] div_steps_reg;
  reg             cols_valid_reg;
  reg  [DIMW-1:0] cols_reg;
  wire [  DIMW:0] div_shift = {div_rem_reg, div_num_reg[DIMW-1]};
  wire [DIMW-1:0] div_less = div_shift[DIMW-1:0] - job_w;
  wire            div_fits = (div_shift >= {1'b0, job_w});

  always @(posedge clk) begin
    if (!rst_n) begin
      div_quot_reg   <= {DIMW{1'b0}};
      div_steps_reg  <= 6'd0;
      cols_valid_reg <= 1'b0;
    end else if (start) begin
      div_num_reg    <= job_n - 1'b1;
      div_rem_reg    <= {DIMW{1'b0}};
      div_quot_reg   <= {DIMW{1'b0}};
      div_steps_reg  <= 6'd32;
      cols_valid_reg <= 1'b0;
    end else if (div_steps_reg != 6'd0) begin
      div_num_reg   <= {div_num_reg[DIMW-2:0], 1'b0};
      div_rem_reg   <= div_fits ? div_less : div_shift[DIMW-1:0];
      div_quot_reg  <= {div_quot_reg[DIMW-2:0], div_fits};
      div_steps_reg <= div_steps_reg - 1'b1;
    end else if (!cols_valid_reg) begin
      cols_reg       <= div_quot_reg + 1'b1;
      cols_valid_reg <= 1'b1;
    end
  end

  // Walk position of the next entry
  reg [DIMW-1:0] walk_row_rem_reg;
  reg [DIMW-1:0] walk_col_rem_reg;
  reg [AW-1:0] walk_yaddr_reg;
  reg walk_first_col_reg;

  wire [AW-1:0] w_bytes = job_prec ? {{(AW - DIMW - 2) {1'b0}}, job_w, 2'b00} :
      {{(AW - DIMW - 3) {1'b0}}, job_w, 3'b000};
  wire [AW-1:0] h_bytes = job_prec ? {{(AW - DIMW - 2) {1'b0}}, job_h, 2'b00} :
      {{(AW - DIMW - 3) {1'b0}}, job_h, 3'b000};
  wire walk_last_col = (walk_col_rem_reg <= job_w);
  wire walk_last_row = (walk_row_rem_reg <= job_h);

  // Geometry stage
  reg a_valid_reg;
  reg [CW-1:0] a_nnz_reg;
  reg [CW-1:0] a_str_reg;
  reg [RW-1:0] a_rows_reg;
  reg [XW-1:0] a_width_reg;
  reg [AW-1:0] a_yaddr_reg;
  reg a_first_col_reg;
  reg a_last_col_reg;
  reg a_last_row_reg;

  // Dispatch stage
  reg b_valid_reg;
  reg b_dtile_sent_reg;
  reg b_ytile_sent_reg;
  reg [CW-1:0] b_nnz_reg;
  reg [CW-1:0] b_str_reg;
  reg [RW-1:0] b_rows_reg;
  reg [XW-1:0] b_width_reg;
  reg [AW-1:0] b_yaddr_reg;
  reg b_first_col_reg;
  reg b_last_col_reg;
  reg b_last_row_reg;

  // Handshakes
  wire dtile_fire = m_dtile_valid && m_dtile_ready;
  wire ytile_fire = m_ytile_valid && m_ytile_ready;
  wire b_done = b_valid_reg && (b_dtile_sent_reg || dtile_fire) &&
      (!b_first_col_reg || b_ytile_sent_reg || ytile_fire);
  wire b_free = !b_valid_reg || b_done;
  wire a_move = a_valid_reg && b_free;
  wire a_free = !a_valid_reg || a_move;
  wire tile_pop = tile_valid && tile_ready;

  // Split the entry per lane
  reg [CW-1:0] entry_nnz;
  reg [CW-1:0] entry_str;
  integer lane;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      entry_nnz[lane*32+:32] = tile_data[lane*64+:32];
      entry_str[lane*32+:32] = tile_data[lane*64+32+:32];
    end
  end

  // Advance the geometry stage and the walk
  // Reset the walk counters and the column flags, because the walk compares
  // the counters and the dispatch stage reads the flags in its handshakes.
  always @(posedge clk) begin
    if (!rst_n) begin
      a_valid_reg        <= 1'b0;
      a_first_col_reg    <= 1'b0;
      a_last_col_reg     <= 1'b0;
      a_last_row_reg     <= 1'b0;
      walk_row_rem_reg   <= {DIMW{1'b0}};
      walk_col_rem_reg   <= {DIMW{1'b0}};
      walk_first_col_reg <= 1'b0;
    end else if (start) begin
      a_valid_reg        <= 1'b0;
      walk_row_rem_reg   <= job_m;
      walk_col_rem_reg   <= job_n;
      walk_first_col_reg <= 1'b1;
    end else if (drop) begin
      a_valid_reg <= 1'b0;
    end else begin
      if (a_move) a_valid_reg <= 1'b0;
      if (tile_pop) begin
        a_valid_reg     <= 1'b1;
        a_first_col_reg <= walk_first_col_reg;
        a_last_col_reg  <= walk_last_col;
        a_last_row_reg  <= walk_last_row;
        if (walk_last_col) begin
          walk_col_rem_reg   <= job_n;
          walk_row_rem_reg   <= walk_row_rem_reg - job_h;
          walk_first_col_reg <= 1'b1;
        end else begin
          walk_col_rem_reg   <= walk_col_rem_reg - job_w;
          walk_first_col_reg <= 1'b0;
        end
      end
    end
  end

  // Step the walk's y address
  // It is reset although start loads it, because the mapped load mux also
  // reads the old value, and an unknown one would reach the y tile address.
  always @(posedge clk) begin
    if (!rst_n) begin
      walk_yaddr_reg <= {AW{1'b0}};
    end else if (start) begin
      walk_yaddr_reg <= job_yaddr;
    end else if (tile_pop && walk_last_col) begin
      walk_yaddr_reg <= walk_yaddr_reg + h_bytes;
    end
  end

  // Capture the entry, its size and its y address
  always @(posedge clk) begin
    if (!start && tile_pop) begin
      a_nnz_reg   <= entry_nnz;
      a_str_reg   <= entry_str;
      a_rows_reg  <= walk_last_row ? walk_row_rem_reg[RW-1:0] : job_h[RW-1:0];
      a_width_reg <= walk_last_col ? walk_col_rem_reg[XW-1:0] : job_w[XW-1:0];
      a_yaddr_reg <= walk_yaddr_reg;
    end
  end

  // Count tiles per lane
  reg [TW-1:0] dtile_count_reg;
  reg [TW-1:0] lane_count_reg  [0:LANES-1];

  always @(posedge clk) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (!rst_n || start) lane_count_reg[lane] <= {TW{1'b0}};
      else if (s_lane_tile_done[lane]) lane_count_reg[lane] <= lane_count_reg[lane] + 1'b1;
    end
  end

  // Advance the dispatch stage
  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg      <= 1'b0;
      b_dtile_sent_reg <= 1'b0;
      b_ytile_sent_reg <= 1'b0;
      b_first_col_reg  <= 1'b0;
      b_last_col_reg   <= 1'b0;
      b_last_row_reg   <= 1'b0;
      dtile_count_reg  <= {TW{1'b0}};
    end else if (start) begin
      b_valid_reg     <= 1'b0;
      dtile_count_reg <= {TW{1'b0}};
    end else if (drop) begin
      b_valid_reg <= 1'b0;
    end else begin
      if (dtile_fire) begin
        b_dtile_sent_reg <= 1'b1;
        dtile_count_reg  <= dtile_count_reg + 1'b1;
      end
      if (ytile_fire) b_ytile_sent_reg <= 1'b1;
      if (b_done) b_valid_reg <= 1'b0;
      if (a_move) begin
        b_valid_reg      <= 1'b1;
        b_dtile_sent_reg <= 1'b0;
        b_ytile_sent_reg <= 1'b0;
        b_first_col_reg  <= a_first_col_reg;
        b_last_col_reg   <= a_last_col_reg;
        b_last_row_reg   <= a_last_row_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (a_move) begin
      b_nnz_reg   <= a_nnz_reg;
      b_str_reg   <= a_str_reg;
      b_rows_reg  <= a_rows_reg;
      b_width_reg <= a_width_reg;
      b_yaddr_reg <= a_yaddr_reg;
    end
  end

  // Note the last decoder tile of the job
  reg walk_over_reg;

  always @(posedge clk) begin
    if (!rst_n || start) begin
      walk_over_reg <= 1'b0;
    end else if (dtile_fire && b_last_col_reg && b_last_row_reg) begin
      walk_over_reg <= 1'b1;
    end
  end

  // Track row tiles in mw_ybuf
  reg [YPEND_W-1:0] y_pend_reg;
  reg               y_last_sent_reg;

  always @(posedge clk) begin
    if (!rst_n || start) begin
      y_pend_reg      <= {YPEND_W{1'b0}};
      y_last_sent_reg <= 1'b0;
    end else begin
      if (ytile_fire && !s_ytile_issued) y_pend_reg <= y_pend_reg + 1'b1;
      else if (s_ytile_issued && !ytile_fire) y_pend_reg <= y_pend_reg - 1'b1;
      if (ytile_fire && b_last_row_reg) y_last_sent_reg <= 1'b1;
    end
  end

  // Load x ahead of the decoder
  wire          x_ready;
  wire [XW-1:0] dtile_xbase;

  mw_seq_xload #(
      .LANES       (LANES),
      .TILE_ENTRIES(TILE_ENTRIES)
  ) u_xload (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (start),
      .drop           (drop),
      .job_n          (job_n),
      .job_w          (job_w),
      .job_xaddr      (job_xaddr),
      .job_w_bytes    (w_bytes),
      .tile_taken     (tile_pop),
      .lanes_done     (lanes_done),
      .m_xload_valid  (m_xload_valid),
      .m_xload_ready  (m_xload_ready),
      .m_xload_addr   (m_xload_addr),
      .m_xload_count  (m_xload_count),
      .m_xload_base   (m_xload_base),
      .s_xload_done   (s_xload_done),
      .dtile_fire     (dtile_fire),
      .dtile_last     (b_last_col_reg && b_last_row_reg),
      .dtile_count    (dtile_count_reg),
      .lane_tile_count(lane_tile_count),
      .x_ready        (x_ready),
      .dtile_xbase    (dtile_xbase),
      .m_xext_lo      (m_xext_lo),
      .m_xext_hi      (m_xext_hi)
  );

  // Drive outputs
  assign tile_ready = a_free && !drop && !start;
  assign m_dtile_valid = rst_n && b_valid_reg && x_ready && !b_dtile_sent_reg && !drop;
  assign m_dtile_nnz = b_nnz_reg;
  assign m_dtile_str = b_str_reg;
  assign m_dtile_rows = b_rows_reg;
  assign m_dtile_width = b_width_reg;
  assign m_dtile_xbase = dtile_xbase;
  assign m_dtile_first_col = b_first_col_reg;
  assign m_dtile_last_col = b_last_col_reg;
  assign m_ytile_valid     = rst_n && b_valid_reg && b_first_col_reg && !b_ytile_sent_reg &&
      cols_valid_reg && !drop;
  assign m_ytile_rows = b_rows_reg;
  assign m_ytile_addr = b_yaddr_reg;
  assign m_ytile_cols = cols_reg;
  assign m_ytile_last_job = b_last_row_reg;
  assign job_done = y_last_sent_reg && (y_pend_reg == {YPEND_W{1'b0}});
  assign walk_over = walk_over_reg;
  assign tile_step         = dtile_fire || ytile_fire || s_ytile_issued ||
      s_xload_done || (|s_lane_tile_done);
  assign dtile_count = dtile_count_reg;

  genvar g;
  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_lane_count
      assign lane_tile_count[g*TW+:TW] = lane_count_reg[g];
    end
  endgenerate

endmodule
