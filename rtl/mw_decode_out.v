// Decoder output queues

`include "mw_defs.vh"

module mw_decode_out #(
    parameter LANES = 16
) (
    input  wire                        clk,
    input  wire                        rst_n,
    /* verilator lint_off SYMRSVDWORD */
    input  wire                        abort,
    /* verilator lint_on SYMRSVDWORD */
    input  wire                        advance,
    input  wire                        freeze,
    output wire                        stall,
    output wire                        busy,
    input  wire [           LANES-1:0] item_valid,
    input  wire [LANES*`MW_LJOB_W-1:0] item_data,
    input  wire [           LANES-1:0] item_known,
    input  wire                        mark_valid,
    input  wire [       `MW_ROW_W-1:0] mark_upto,
    input  wire [           LANES-1:0] mark_set,
    input  wire [ LANES*`MW_ROW_W-1:0] mark_row,
    input  wire                        mark_final,
    input  wire                        close_valid,
    input  wire [       `MW_ROW_W-1:0] close_last,
    output wire [           LANES-1:0] m_ljob_valid,
    input  wire [           LANES-1:0] m_ljob_ready,
    output wire [LANES*`MW_LJOB_W-1:0] m_ljob_data,
    output wire                        m_rmark_valid,
    input  wire                        m_rmark_ready,
    output wire [       `MW_ROW_W-1:0] m_rmark_upto,
    output wire [           LANES-1:0] m_rmark_set,
    output wire [ LANES*`MW_ROW_W-1:0] m_rmark_row,
    output wire                        m_rmark_final
);

  localparam JOB_W = `MW_LJOB_W;
  localparam ROW_W = `MW_ROW_W;
  localparam JOB_DEPTH = 4;
  localparam JOB_COUNT_W = $clog2(JOB_DEPTH + 1);
  localparam MARK_DEPTH = 2;
  localparam MARK_COUNT_W = $clog2(MARK_DEPTH + 1);
  localparam MARK_W = ROW_W + LANES + LANES * ROW_W + 1;

  reg  [       LANES-1:0] hold_valid_reg;
  reg  [ LANES*JOB_W-1:0] hold_data_reg;
  reg  [       LANES-1:0] hold_known_reg;

  wire [       LANES-1:0] job_ready;
  wire [       LANES-1:0] job_busy;
  wire [       LANES-1:0] job_blocked;
  wire                    mark_ready;
  wire [MARK_COUNT_W-1:0] mark_count;
  wire                    running = rst_n && !abort && !freeze;

  assign stall = (job_blocked != {LANES{1'b0}}) || (mark_valid && !mark_ready);

  genvar lane;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [JOB_W-1:0] held = hold_data_reg[lane*JOB_W+:JOB_W];
      wire [JOB_W-1:0] next = item_data[lane*JOB_W+:JOB_W];
      wire [ROW_W-1:0] held_row = held[`MW_LJOB_ROW];
      wire take = advance && item_valid[lane];
      wire open = hold_valid_reg[lane] && !hold_known_reg[lane];
      wire ended = close_valid && (held_row < close_last);
      wire settled = item_valid[lane] || ended;
      wire seg_last = !item_valid[lane] || next[`MW_LJOB_TILE_END] || next[`MW_LJOB_SEG_FIRST];
      wire send = running && hold_valid_reg[lane] && job_ready[lane] &&
          (hold_known_reg[lane] || settled);
      wire [JOB_COUNT_W-1:0] count;
      reg [JOB_W-1:0] job;

      assign job_blocked[lane] = item_valid[lane] && hold_valid_reg[lane] && !job_ready[lane];
      assign job_busy[lane] = hold_valid_reg[lane] || (count != {JOB_COUNT_W{1'b0}});

      // A full block job can be continued by the lane's next entry, so it waits here with
      // seg_last open. The segment ends unless the lane's next item continues the same row
      // (seg_first clear), and it ends once the record in the item stage has started a later
      // row. Both are read from the item stage whether or not it advances, so a step that
      // halts on a full queue still closes the rows it ends.
      always @(*) begin
        job = held;
        if (!hold_known_reg[lane]) begin
          job[`MW_LJOB_SEG_LAST] = seg_last;
        end
      end

      always @(posedge clk) begin
        if (!rst_n || abort) begin
          hold_valid_reg[lane] <= 1'b0;
        end else if (take) begin
          hold_valid_reg[lane] <= 1'b1;
        end else if (send) begin
          hold_valid_reg[lane] <= 1'b0;
        end
      end

      // Keep a settled seg_last while the job queue is full
      always @(posedge clk) begin
        if (take) begin
          hold_data_reg[lane*JOB_W+:JOB_W] <= next;
          hold_known_reg[lane] <= item_known[lane];
        end else if (open && settled) begin
          hold_data_reg[lane*JOB_W+`MW_LJOB_SEG_LAST] <= seg_last;
          hold_known_reg[lane] <= 1'b1;
        end
      end

      mw_fifo #(
          .WIDTH(JOB_W),
          .DEPTH(JOB_DEPTH)
      ) u_job_fifo (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(send),
          .s_ready(job_ready[lane]),
          .s_data (job),
          .m_valid(m_ljob_valid[lane]),
          .m_ready(m_ljob_ready[lane]),
          .m_data (m_ljob_data[lane*JOB_W+:JOB_W]),
          .count  (count),
          .flush  (abort)
      );
    end
  endgenerate

  // Row marks
  mw_fifo #(
      .WIDTH(MARK_W),
      .DEPTH(MARK_DEPTH)
  ) u_mark_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(advance && mark_valid),
      .s_ready(mark_ready),
      .s_data ({mark_final, mark_row, mark_set, mark_upto}),
      .m_valid(m_rmark_valid),
      .m_ready(m_rmark_ready),
      .m_data ({m_rmark_final, m_rmark_row, m_rmark_set, m_rmark_upto}),
      .count  (mark_count),
      .flush  (abort)
  );

  assign busy = (job_busy != {LANES{1'b0}}) || (mark_count != {MARK_COUNT_W{1'b0}});

endmodule
