// Decoder combiner order queue

`include "mw_defs.vh"

module mw_decode_order #(
    parameter LANES = 16
) (
    input  wire                       clk,
    input  wire                       rst_n,
    /* verilator lint_off SYMRSVDWORD */
    input  wire                       abort,
    /* verilator lint_on SYMRSVDWORD */
    input  wire                       advance,
    input  wire                       take,
    input  wire                       fmt,
    input  wire                       step_end,
    input  wire                       tile_end,
    input  wire [          LANES-1:0] mask,
    input  wire [          LANES-1:0] start,
    input  wire [LANES*`MW_ROW_W-1:0] row,
    input  wire [          LANES-1:0] phase,
    output wire                       stall,
    output wire                       busy,
    output wire                       m_order_valid,
    input  wire                       m_order_ready,
    output wire [          LANES-1:0] m_order_mask,
    output wire [          LANES-1:0] m_order_start,
    output wire [LANES*`MW_ROW_W-1:0] m_order_row,
    output wire [          LANES-1:0] m_order_phase,
    output wire                       m_order_tile_end
);

  localparam ROW_W = `MW_ROW_W;
  localparam ENTRY_W = 3 * LANES + LANES * ROW_W + 1;
  localparam DEPTH = 4;
  localparam COUNT_W = $clog2(DEPTH + 1);

  reg                    open_reg;
  reg                    valid_reg;
  reg  [      LANES-1:0] mask_reg;
  reg  [      LANES-1:0] start_reg;
  reg  [      LANES-1:0] phase_reg;
  reg  [LANES*ROW_W-1:0] row_reg;
  reg                    tile_end_reg;

  wire                   queue_ready;
  wire [    COUNT_W-1:0] queue_count;
  wire                   block = (fmt == `MW_FMT_BLOCK);
  wire [      LANES-1:0] mask_kept = open_reg ? mask_reg : {LANES{1'b0}};
  wire [      LANES-1:0] start_kept = open_reg ? start_reg : {LANES{1'b0}};
  wire [      LANES-1:0] phase_kept = open_reg ? phase_reg : {LANES{1'b0}};
  wire [      LANES-1:0] mask_next = mask_kept | mask;
  wire                   any_next = (mask_next != {LANES{1'b0}});

  // Merge the records of one step. A step whose structure window runs short is split over
  // several records, and its segments must still leave as one entry.
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      open_reg  <= 1'b0;
      valid_reg <= 1'b0;
    end else if (advance) begin
      valid_reg <= take && block && step_end && (any_next || tile_end);
      if (take) begin
        open_reg <= block && !step_end && any_next;
      end
    end
  end

  integer lane;
  always @(posedge clk) begin
    if (advance && take) begin
      mask_reg <= mask_next;
      start_reg <= start_kept | start;
      phase_reg <= phase_kept | phase;
      tile_end_reg <= tile_end;
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (mask[lane]) begin
          row_reg[lane*ROW_W+:ROW_W] <= row[lane*ROW_W+:ROW_W];
        end
      end
    end
  end

  // Queue whole entries
  mw_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(advance && valid_reg),
      .s_ready(queue_ready),
      .s_data ({tile_end_reg, phase_reg, row_reg, start_reg, mask_reg}),
      .m_valid(m_order_valid),
      .m_ready(m_order_ready),
      .m_data ({m_order_tile_end, m_order_phase, m_order_row, m_order_start, m_order_mask}),
      .count  (queue_count),
      .flush  (abort)
  );

  assign stall = valid_reg && !queue_ready;
  assign busy  = open_reg || valid_reg || (queue_count != {COUNT_W{1'b0}});

endmodule
