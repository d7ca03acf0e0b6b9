// Structure decoder

`include "mw_defs.vh"

module mw_decode #(
    parameter LANES = 16,
    // Bounds the row counts in the bound checker only
    /* verilator lint_off UNUSEDPARAM */
    parameter TILE_ENTRIES = 16384
    /* verilator lint_on UNUSEDPARAM */
) (
    input  wire                                   clk,
    input  wire                                   rst_n,
    input  wire                                   s_dtile_valid,
    output wire                                   s_dtile_ready,
    input  wire [            LANES*`MW_CNT_W-1:0] s_dtile_nnz,
    input  wire [            LANES*`MW_CNT_W-1:0] s_dtile_str,
    input  wire [                  `MW_ROW_W-1:0] s_dtile_rows,
    input  wire [                  `MW_LEN_W-1:0] s_dtile_width,
    input  wire [                `MW_XADDR_W-1:0] s_dtile_xbase,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                                   s_dtile_first_col,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                                   s_dtile_last_col,
    input  wire [        LANES*`MW_STR_WIN_W-1:0] s_str_count,
    input  wire [LANES*`MW_STR_W*`MW_STR_WIN-1:0] s_str_data,
    output wire [        LANES*`MW_STR_WIN_W-1:0] m_str_pop,
    output wire [                      LANES-1:0] m_ljob_valid,
    input  wire [                      LANES-1:0] m_ljob_ready,
    output wire [           LANES*`MW_LJOB_W-1:0] m_ljob_data,
    output wire                                   m_rmark_valid,
    input  wire                                   m_rmark_ready,
    output wire [                  `MW_ROW_W-1:0] m_rmark_upto,
    output wire [                      LANES-1:0] m_rmark_set,
    output wire [            LANES*`MW_ROW_W-1:0] m_rmark_row,
    output wire                                   m_rmark_final,
    output wire                                   m_order_valid,
    input  wire                                   m_order_ready,
    output wire [                      LANES-1:0] m_order_mask,
    output wire [                      LANES-1:0] m_order_start,
    output wire [            LANES*`MW_ROW_W-1:0] m_order_row,
    output wire [                      LANES-1:0] m_order_phase,
    output wire                                   m_order_tile_end,
    output wire                                   m_err_valid,
    output wire [                            3:0] m_err_lane,
    input  wire                                   job_fmt,
    /* verilator lint_off SYMRSVDWORD */
    input  wire                                   abort,
    /* verilator lint_on SYMRSVDWORD */
    output wire                                   idle
);

  localparam WIN_W = `MW_STR_WIN_W;
  localparam WINDOW_W = `MW_STR_W * `MW_STR_WIN;
  localparam LEN_W = `MW_LEN_W;
  localparam ROW_W = `MW_ROW_W;
  localparam CNT_W = `MW_CNT_W;
  localparam XADDR_W = `MW_XADDR_W;
  localparam JOB_W = `MW_LJOB_W;
  localparam LANE_W = 4;
  localparam SUM_W = ROW_W + 6;
  localparam [LEN_W-1:0] STEP_1 = 1;
  localparam [LEN_W-1:0] STEP_2 = 2;
  localparam [LEN_W-1:0] STEP_4 = 4;
  localparam [LEN_W-1:0] STEP_8 = 8;

  // Per-lane scan payload fields
  localparam PL_BEFORE = 0;
  localparam PL_TOTAL = SUM_W;
  localparam PL_LEN = 2 * SUM_W;
  localparam PL_NONZERO = PL_LEN + LEN_W;
  localparam PL_CONT = PL_NONZERO + 1;
  localparam PL_LEAVE = PL_CONT + 1;
  localparam PL_ERROR = PL_LEAVE + 1;
  localparam PL_HAS = PL_ERROR + 1;
  localparam PL_FULL = PL_HAS + 1;
  localparam PL_PHASE = PL_FULL + 1;
  localparam PL_W = PL_PHASE + 1;
  localparam PAYLOAD_W = LANES * PL_W + 2;
  localparam PAYLOAD_STEP_END = PAYLOAD_W - 2;
  localparam PAYLOAD_TILE_END = PAYLOAD_W - 1;

  // Scan positions, phase 0 lanes then phase 1 lanes
  localparam POSITIONS = 2 * LANES;

  // Tile registers
  reg tile_active_reg;
  reg [LANES-1:0] lane_active_reg;
  reg [LANES*LEN_W-1:0] count_reg;
  reg [LANES*CNT_W-1:0] str_left_reg;
  reg [LANES*CNT_W-1:0] nnz_left_reg;
  reg step_open_reg;
  reg [LANES-1:0] ready_reg;
  reg [LANES-1:0] one_reg;
  reg [ROW_W-1:0] rows_reg;
  reg [LEN_W-1:0] width_reg;
  reg [XADDR_W-1:0] xbase_reg;
  reg last_col_reg;
  reg err_reg;
  reg err_valid_reg;
  reg [LANE_W-1:0] err_lane_reg;

  // Replay record
  reg rec_valid_reg;
  reg [LANES*WINDOW_W-1:0] rec_entries_reg;
  reg [LANES*WIN_W-1:0] rec_popped_reg;
  reg [LANES-1:0] rec_nonzero_reg;
  reg [LANES-1:0] rec_leave_reg;
  reg [LANES-1:0] rec_last_reg;
  reg [LANES-1:0] rec_phase_reg;
  reg rec_tile_end_reg;
  reg rec_step_end_reg;

  // Row placement stage
  reg place_valid_reg;
  reg [LANES*SUM_W-1:0] place_first_reg;
  reg [LANES*SUM_W-1:0] place_end_reg;
  reg [SUM_W-1:0] place_total_reg;
  reg [LANES*LEN_W-1:0] place_len_reg;
  reg [LANES-1:0] place_nonzero_reg;
  reg [LANES-1:0] place_cont_reg;
  reg [LANES-1:0] place_leave_reg;
  reg [LANES-1:0] place_error_reg;
  reg [LANES-1:0] place_phase_reg;
  reg place_tile_end_reg;
  reg place_step_end_reg;
  reg carry_full_reg;

  // Output items
  wire [LANES-1:0] item_valid;
  wire [LANES*JOB_W-1:0] item_data;
  wire [LANES-1:0] item_known;
  wire mark_valid;
  wire [ROW_W-1:0] mark_upto;
  wire [LANES-1:0] mark_set;
  wire [LANES*ROW_W-1:0] mark_row;
  wire mark_final;
  wire close_valid;
  wire [ROW_W-1:0] close_last;
  wire error_any;
  wire [LANE_W-1:0] error_lane;
  wire place_take;

  wire out_stall;
  wire order_stall;
  wire order_busy;
  wire stall = out_stall || order_stall;
  wire out_busy;
  wire scan_busy;
  wire advance = rst_n && !abort && !err_reg && !stall;
  wire front_run = advance && tile_active_reg;
  wire tile_take = s_dtile_valid && s_dtile_ready && !abort;

  // Replay front
  wire [LANES-1:0] found;
  wire [LANES-1:0] leave;
  wire [LANES*WIN_W-1:0] pop_done;
  wire [LANES*WIN_W-1:0] pop_zero;
  wire [LANES*LEN_W-1:0] load_len;
  wire [LANES-1:0] load_one;
  wire [LANES-1:0] after_ready;
  wire [LANES-1:0] after_one;
  wire [LANES-1:0] serve;
  wire [LANES-1:0] serve_late;
  wire [LANES-1:0] incomplete;
  wire [LANES-1:0] pair_ready;
  wire [LANES-1:0] late;
  wire [LANES-1:0] go;
  wire [LANES-1:0] done;
  wire [LANES-1:0] last_entry;
  wire [LANES*WIN_W-1:0] pop;
  reg [LANES-1:0] blocked;
  wire step_done = (incomplete == {LANES{1'b0}});
  wire serving = (serve != {LANES{1'b0}});
  wire [LANES-1:0] active_next = lane_active_reg & ~(done & leave);
  wire rec_valid_next = front_run && ((done != {LANES{1'b0}}) || (pop != {(LANES * WIN_W) {1'b0}}));
  wire tile_end_next = front_run && (active_next == {LANES{1'b0}});
  wire [LANES-1:0] reach_2;
  wire [LANES-1:0] reach_4;
  wire [LANES-1:0] reach_8;

  // Serve two units of time in one cycle
  // The lanes due one unit later are served behind the lanes due now when
  // every lane of both groups was already complete in the window of the
  // cycle before. The decision uses only registered bits to keep it off the
  // structure pop path, and it misses a pair whose entries arrive in the
  // cycle itself. A lane due now that loads a LENGTH of 1 would be due again
  // in the same cycle, and a step already split over records holds lanes
  // whose counts stopped one unit short, so both fall back to one unit.
  wire pair = serving && !step_open_reg && (pair_ready == {LANES{1'b1}});

  // Skip time while no lane is served
  // Time jumps by the largest step of 2, 4 or 8 that no active count is
  // below, so the replay runs ahead of the lanes until their job queues are
  // full. A halt on the combiner order then costs the lanes nothing while
  // they work through their queued jobs.
  wire [LEN_W-1:0] time_step = pair ? STEP_2 : serving ? STEP_1 : (&reach_8) ? STEP_8 :
      (&reach_4) ? STEP_4 : (&reach_2) ? STEP_2 : STEP_1;

  genvar lane;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_front
      wire [LEN_W-1:0] count = count_reg[lane*LEN_W+:LEN_W];
      wire [CNT_W-1:0] left = str_left_reg[lane*CNT_W+:CNT_W];
      wire [WIN_W-1:0] done_pop = pop_done[lane*WIN_W+:WIN_W];

      mw_decode_window u_window (
          .window     (s_str_data[lane*WINDOW_W+:WINDOW_W]),
          .visible    (s_str_count[lane*WIN_W+:WIN_W]),
          .left       (left),
          .found      (found[lane]),
          .leave      (leave[lane]),
          .pop_done   (pop_done[lane*WIN_W+:WIN_W]),
          .pop_zero   (pop_zero[lane*WIN_W+:WIN_W]),
          .load_len   (load_len[lane*LEN_W+:LEN_W]),
          .load_one   (load_one[lane]),
          .after_ready(after_ready[lane]),
          .after_one  (after_one[lane])
      );

      assign serve[lane] = lane_active_reg[lane] && (count == {LEN_W{1'b0}});
      assign serve_late[lane] = lane_active_reg[lane] && (count == STEP_1);
      assign reach_2[lane] = !lane_active_reg[lane] || (count[LEN_W-1:1] != 0);
      assign reach_4[lane] = !lane_active_reg[lane] || (count[LEN_W-1:2] != 0);
      assign reach_8[lane] = !lane_active_reg[lane] || (count[LEN_W-1:3] != 0);
      assign incomplete[lane] = serve[lane] && !found[lane] && !leave[lane];
      assign pair_ready[lane] = (!serve[lane] || (ready_reg[lane] && !one_reg[lane])) &&
          (!serve_late[lane] || ready_reg[lane]);
      assign late[lane] = pair && serve_late[lane];
      assign go[lane] = front_run && ((serve[lane] && !blocked[lane]) || late[lane]);
      assign done[lane] = go[lane] && (found[lane] || leave[lane]);
      assign last_entry[lane] = (left == {{(CNT_W - WIN_W) {1'b0}}, done_pop});
      assign pop[lane*WIN_W+:WIN_W] = done[lane] ? done_pop :
          (go[lane] ? pop_zero[lane*WIN_W+:WIN_W] : {WIN_W{1'b0}});
      assign m_str_pop[lane*WIN_W+:WIN_W] = pop[lane*WIN_W+:WIN_W];

      // Step the lane count. A served lane loads LENGTH less the time that passes after it
      // in the cycle: two units in phase 0 of a paired cycle, one unit otherwise, and none
      // when the step halts for a lane above it.
      always @(posedge clk) begin
        if (!rst_n || abort) begin
          count_reg[lane*LEN_W+:LEN_W] <= {LEN_W{1'b0}};
        end else if (tile_take) begin
          count_reg[lane*LEN_W+:LEN_W] <= {LEN_W{1'b0}};
        end else if (front_run) begin
          if (done[lane] && found[lane]) begin
            count_reg[lane*LEN_W+:LEN_W] <= (pair && serve[lane]) ?
                load_len[lane*LEN_W+:LEN_W] - STEP_2 : step_done ?
                load_len[lane*LEN_W+:LEN_W] - STEP_1 : load_len[lane*LEN_W+:LEN_W];
          end else if (lane_active_reg[lane] && !serve[lane] && step_done) begin
            count_reg[lane*LEN_W+:LEN_W] <= count - time_step;
          end
        end
      end

      // Note whether the next window shows the lane's next serve
      // A lane that pops keeps only the entries behind its pop, and a lane
      // that pops without finding an entry has nothing left in view. The
      // bits hold while the replay is halted, so that a halt never changes
      // how steps are paired.
      always @(posedge clk) begin
        if (!rst_n || abort || tile_take) begin
          ready_reg[lane] <= 1'b0;
          one_reg[lane]   <= 1'b0;
        end else if (go[lane]) begin
          ready_reg[lane] <= found[lane] && after_ready[lane];
          one_reg[lane]   <= found[lane] && after_one[lane];
        end else if (front_run) begin
          ready_reg[lane] <= found[lane] || leave[lane];
          one_reg[lane]   <= load_one[lane];
        end
      end

      // Count down the structure entries
      always @(posedge clk) begin
        if (!rst_n) begin
          str_left_reg[lane*CNT_W+:CNT_W] <= {CNT_W{1'b0}};
        end else if (tile_take) begin
          str_left_reg[lane*CNT_W+:CNT_W] <= s_dtile_str[lane*CNT_W+:CNT_W];
        end else if (front_run && go[lane]) begin
          str_left_reg[lane*CNT_W+:CNT_W] <= left -
              {{(CNT_W - WIN_W) {1'b0}}, pop[lane*WIN_W+:WIN_W]};
        end
      end
    end
  endgenerate

  // Hold back every lane above the first one still waiting
  integer index;
  always @(*) begin
    blocked[0] = 1'b0;
    for (index = 1; index < LANES; index = index + 1) begin
      blocked[index] = blocked[index-1] || incomplete[index-1];
    end
  end

  // Tile control
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      tile_active_reg <= 1'b0;
      lane_active_reg <= {LANES{1'b0}};
    end else if (tile_take) begin
      tile_active_reg <= 1'b1;
      lane_active_reg <= {LANES{1'b1}};
    end else if (front_run) begin
      tile_active_reg <= !tile_end_next;
      lane_active_reg <= active_next;
    end
  end

  // Note a step that has dealt lanes and waits on a lane above them
  always @(posedge clk) begin
    if (!rst_n || abort || tile_take) begin
      step_open_reg <= 1'b0;
    end else if (front_run) begin
      step_open_reg <= !step_done && (step_open_reg || (done != {LANES{1'b0}}));
    end
  end

  // Reset the tile bounds, which the entry and row checks compare
  always @(posedge clk) begin
    if (!rst_n) begin
      rows_reg <= {ROW_W{1'b0}};
      width_reg <= {LEN_W{1'b0}};
      last_col_reg <= 1'b0;
    end else if (tile_take) begin
      rows_reg <= s_dtile_rows;
      width_reg <= s_dtile_width;
      last_col_reg <= s_dtile_last_col;
    end
  end

  always @(posedge clk) begin
    if (tile_take) begin
      xbase_reg <= s_dtile_xbase;
    end
  end

  assign s_dtile_ready = rst_n && (abort || (!tile_active_reg && !err_reg && !rec_valid_reg &&
      !scan_busy && !place_valid_reg));

  // Capture the replay record
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      rec_valid_reg <= 1'b0;
    end else if (advance) begin
      rec_valid_reg <= rec_valid_next;
    end
  end

  // Keep only the popped entries of each window
  // The entries past the pop are recorded as zero. An idle lane's window holds stream data
  // that was never written, and although the entry checks ignore it, the mapped row sums
  // pass its unknown bits in gate-level simulation.
  wire [LANES*WINDOW_W-1:0] rec_entries_next;
  genvar slot;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_record
      for (slot = 0; slot < `MW_STR_WIN; slot = slot + 1) begin : g_slot
        localparam [WIN_W-1:0] SLOT = slot;
        localparam BASE = lane * WINDOW_W + slot * `MW_STR_W;

        assign rec_entries_next[BASE+:`MW_STR_W] = (pop[lane*WIN_W+:WIN_W] > SLOT) ?
            s_str_data[BASE+:`MW_STR_W] : {`MW_STR_W{1'b0}};
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rec_valid_next) begin
      rec_entries_reg <= rec_entries_next;
      rec_popped_reg <= pop;
      rec_nonzero_reg <= done & found;
      rec_leave_reg <= done & leave;
      rec_last_reg <= done & found & last_entry;
      rec_phase_reg <= late;
      rec_tile_end_reg <= tile_end_next;
      rec_step_end_reg <= step_done;
    end
  end

  // Entry checks and lane row counts
  wire [    LANES*SUM_W-1:0] rows_before;
  wire [    LANES*SUM_W-1:0] rows_total;
  wire [          LANES-1:0] has_entry;
  wire [          LANES-1:0] last_full;
  wire [    LANES*LEN_W-1:0] entry_len;
  wire [          LANES-1:0] entry_cont;
  wire [          LANES-1:0] entry_error;
  wire [    LANES*CNT_W-1:0] nnz_left_next;
  // The top position feeds no position above it
  /* verilator lint_off UNUSEDSIGNAL */
  wire [POSITIONS*SUM_W-1:0] position_total;
  wire [      POSITIONS-1:0] position_has;
  wire [      POSITIONS-1:0] position_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [POSITIONS*SUM_W-1:0] scan_sum_in;
  wire [      POSITIONS-1:0] scan_has_in;
  wire [      POSITIONS-1:0] scan_full_in;
  wire [      PAYLOAD_W-1:0] scan_payload_in;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_entry
      mw_decode_entry #(
          .SUM_W(SUM_W)
      ) u_entry (
          .entries      (rec_entries_reg[lane*WINDOW_W+:WINDOW_W]),
          .popped       (rec_popped_reg[lane*WIN_W+:WIN_W]),
          .nonzero      (rec_nonzero_reg[lane]),
          .leave        (rec_leave_reg[lane]),
          .last         (rec_last_reg[lane]),
          .fmt          (job_fmt),
          .width        (width_reg),
          .nnz_left     (nnz_left_reg[lane*CNT_W+:CNT_W]),
          .rows_before  (rows_before[lane*SUM_W+:SUM_W]),
          .rows_total   (rows_total[lane*SUM_W+:SUM_W]),
          .has_entry    (has_entry[lane]),
          .last_full    (last_full[lane]),
          .length       (entry_len[lane*LEN_W+:LEN_W]),
          .cont         (entry_cont[lane]),
          .error        (entry_error[lane]),
          .nnz_left_next(nnz_left_next[lane*CNT_W+:CNT_W])
      );

      // Put the lane at the scan position of its phase
      assign position_total[lane*SUM_W+:SUM_W] = rec_phase_reg[lane] ?
          {SUM_W{1'b0}} : rows_total[lane*SUM_W+:SUM_W];
      assign position_total[(LANES+lane)*SUM_W+:SUM_W] = rec_phase_reg[lane] ?
          rows_total[lane*SUM_W+:SUM_W] : {SUM_W{1'b0}};
      assign position_has[lane] = has_entry[lane] && !rec_phase_reg[lane];
      assign position_has[LANES+lane] = has_entry[lane] && rec_phase_reg[lane];
      assign position_full[lane] = last_full[lane] && !rec_phase_reg[lane];
      assign position_full[LANES+lane] = last_full[lane] && rec_phase_reg[lane];

      assign scan_payload_in[lane*PL_W+PL_BEFORE+:SUM_W] = rows_before[lane*SUM_W+:SUM_W];
      assign scan_payload_in[lane*PL_W+PL_TOTAL+:SUM_W] = rows_total[lane*SUM_W+:SUM_W];
      assign scan_payload_in[lane*PL_W+PL_LEN+:LEN_W] = entry_len[lane*LEN_W+:LEN_W];
      assign scan_payload_in[lane*PL_W+PL_NONZERO] = rec_nonzero_reg[lane];
      assign scan_payload_in[lane*PL_W+PL_CONT] = entry_cont[lane];
      assign scan_payload_in[lane*PL_W+PL_LEAVE] = rec_leave_reg[lane];
      assign scan_payload_in[lane*PL_W+PL_ERROR] = entry_error[lane];
      assign scan_payload_in[lane*PL_W+PL_HAS] = has_entry[lane];
      assign scan_payload_in[lane*PL_W+PL_FULL] = last_full[lane];
      assign scan_payload_in[lane*PL_W+PL_PHASE] = rec_phase_reg[lane];

      // Track the lane nonzero count
      always @(posedge clk) begin
        if (!rst_n) begin
          nnz_left_reg[lane*CNT_W+:CNT_W] <= {CNT_W{1'b0}};
        end else if (tile_take) begin
          nnz_left_reg[lane*CNT_W+:CNT_W] <= s_dtile_nnz[lane*CNT_W+:CNT_W];
        end else if (advance && rec_valid_reg) begin
          nnz_left_reg[lane*CNT_W+:CNT_W] <= nnz_left_next[lane*CNT_W+:CNT_W];
        end
      end
    end
  endgenerate

  // Shift by one position so that the scan gives what lies below each position
  genvar position;

  generate
    for (position = 0; position < POSITIONS; position = position + 1) begin : g_shift
      if (position == 0) begin : g_bottom
        assign scan_sum_in[SUM_W-1:0] = {SUM_W{1'b0}};
        assign scan_has_in[0] = 1'b0;
        assign scan_full_in[0] = 1'b0;
      end else begin : g_above
        assign scan_sum_in[position*SUM_W+:SUM_W] = position_total[(position-1)*SUM_W+:SUM_W];
        assign scan_has_in[position] = position_has[position-1];
        assign scan_full_in[position] = position_full[position-1];
      end
    end
  endgenerate

  assign scan_payload_in[PAYLOAD_STEP_END] = rec_step_end_reg;
  assign scan_payload_in[PAYLOAD_TILE_END] = rec_tile_end_reg;

  // Global-order prefix of the rows started
  wire                       scan_valid;
  wire [POSITIONS*SUM_W-1:0] scan_sum;
  wire [      POSITIONS-1:0] scan_has;
  wire [      POSITIONS-1:0] scan_full;
  wire [      PAYLOAD_W-1:0] scan_payload;

  mw_decode_scan #(
      .LANES    (POSITIONS),
      .SUM_W    (SUM_W),
      .PAYLOAD_W(PAYLOAD_W)
  ) u_scan (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (advance),
      .flush    (abort),
      .s_valid  (rec_valid_reg),
      .s_sum    (scan_sum_in),
      .s_has    (scan_has_in),
      .s_full   (scan_full_in),
      .s_payload(scan_payload_in),
      .m_valid  (scan_valid),
      .m_sum    (scan_sum),
      .m_has    (scan_has),
      .m_full   (scan_full),
      .m_payload(scan_payload),
      .busy     (scan_busy)
  );

  // Place each lane's entries relative to the record
  wire [LANES*SUM_W-1:0] first_next;
  wire [LANES*SUM_W-1:0] end_next;
  wire [      LANES-1:0] error_next;
  wire [      LANES-1:0] previous_full;
  wire [      LANES-1:0] lane_has;
  wire [      LANES-1:0] lane_full;
  wire [      LANES-1:0] lane_phase;
  wire                   scan_tile_end = scan_payload[PAYLOAD_TILE_END];

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_place
      wire phase = scan_payload[lane*PL_W+PL_PHASE];
      wire [SUM_W-1:0] below = phase ? scan_sum[(LANES+lane)*SUM_W+:SUM_W] :
          scan_sum[lane*SUM_W+:SUM_W];
      wire below_has = phase ? scan_has[LANES+lane] : scan_has[lane];
      wire below_full = phase ? scan_full[LANES+lane] : scan_full[lane];
      wire [SUM_W-1:0] lead_rows = scan_payload[lane*PL_W+PL_BEFORE+:SUM_W];
      wire [SUM_W-1:0] total = scan_payload[lane*PL_W+PL_TOTAL+:SUM_W];
      wire nonzero = scan_payload[lane*PL_W+PL_NONZERO];
      wire cont = scan_payload[lane*PL_W+PL_CONT];

      assign previous_full[lane] = below_has ? below_full : carry_full_reg;
      assign lane_has[lane] = scan_payload[lane*PL_W+PL_HAS];
      assign lane_full[lane] = scan_payload[lane*PL_W+PL_FULL];
      assign lane_phase[lane] = phase;

      // A continuation belongs to the row started last, one below the count
      assign first_next[lane*SUM_W+:SUM_W] = below + lead_rows -
          {{(SUM_W - 1) {1'b0}}, nonzero && cont};
      assign end_next[lane*SUM_W+:SUM_W] = below + total;
      assign error_next[lane] = scan_payload[lane*PL_W+PL_ERROR] ||
          (nonzero && cont && !previous_full[lane]);
    end
  endgenerate

  // Find the last position in global order
  wire top_has = lane_has[LANES-1] && lane_phase[LANES-1];
  wire top_full = top_has ? lane_full[LANES-1] :
      (scan_has[POSITIONS-1] ? scan_full[POSITIONS-1] : carry_full_reg);
  wire [SUM_W-1:0] top_total = lane_phase[LANES-1] ?
      scan_payload[(LANES-1)*PL_W+PL_TOTAL+:SUM_W] : {SUM_W{1'b0}};
  wire [SUM_W-1:0] total_next = scan_sum[(POSITIONS-1)*SUM_W+:SUM_W] + top_total;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      place_valid_reg <= 1'b0;
      carry_full_reg  <= 1'b0;
    end else if (advance) begin
      place_valid_reg <= scan_valid;
      if (scan_valid) begin
        carry_full_reg <= !scan_tile_end && top_full;
      end
    end
  end

  // Reset the fields of the row and entry checks, because a failed check
  // stops the decoder until the job is aborted
  always @(posedge clk) begin
    if (!rst_n) begin
      place_end_reg <= {(LANES * SUM_W) {1'b0}};
      place_total_reg <= {SUM_W{1'b0}};
      place_error_reg <= {LANES{1'b0}};
      place_tile_end_reg <= 1'b0;
    end else if (advance && scan_valid) begin
      place_end_reg <= end_next;
      place_total_reg <= total_next;
      place_error_reg <= error_next;
      place_tile_end_reg <= scan_tile_end;
    end
  end

  integer field;
  always @(posedge clk) begin
    if (advance && scan_valid) begin
      place_first_reg <= first_next;
      place_phase_reg <= lane_phase;
      place_step_end_reg <= scan_payload[PAYLOAD_STEP_END];
      for (field = 0; field < LANES; field = field + 1) begin
        place_len_reg[field*LEN_W+:LEN_W] <= scan_payload[field*PL_W+PL_LEN+:LEN_W];
        place_nonzero_reg[field] <= scan_payload[field*PL_W+PL_NONZERO];
        place_cont_reg[field] <= scan_payload[field*PL_W+PL_CONT];
        place_leave_reg[field] <= scan_payload[field*PL_W+PL_LEAVE];
      end
    end
  end

  // Rows, checks and lane items
  wire [LANES-1:0] order_mask;
  wire [LANES-1:0] row_start;
  wire [LANES*ROW_W-1:0] order_row;
  wire [LANES-1:0] order_phase;

  mw_decode_item #(
      .LANES(LANES),
      .SUM_W(SUM_W)
  ) u_item (
      .clk           (clk),
      .rst_n         (rst_n),
      .abort         (abort),
      .advance       (advance),
      .fmt           (job_fmt),
      .rows          (rows_reg),
      .width         (width_reg),
      .xbase         (xbase_reg),
      .last_col      (last_col_reg),
      .place_valid   (place_valid_reg),
      .place_first   (place_first_reg),
      .place_end     (place_end_reg),
      .place_total   (place_total_reg),
      .place_len     (place_len_reg),
      .place_nonzero (place_nonzero_reg),
      .place_cont    (place_cont_reg),
      .place_leave   (place_leave_reg),
      .place_error   (place_error_reg),
      .place_phase   (place_phase_reg),
      .place_tile_end(place_tile_end_reg),
      .error_any     (error_any),
      .error_lane    (error_lane),
      .take          (place_take),
      .order_mask    (order_mask),
      .row_start     (row_start),
      .order_row     (order_row),
      .order_phase   (order_phase),
      .item_valid    (item_valid),
      .item_data     (item_data),
      .item_known    (item_known),
      .mark_valid    (mark_valid),
      .mark_upto     (mark_upto),
      .mark_set      (mark_set),
      .mark_row      (mark_row),
      .mark_final    (mark_final),
      .close_valid   (close_valid),
      .close_last    (close_last)
  );

  // Stop on the first error
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      err_reg <= 1'b0;
      err_valid_reg <= 1'b0;
      err_lane_reg <= {LANE_W{1'b0}};
    end else begin
      err_valid_reg <= 1'b0;
      if (advance && error_any) begin
        err_reg <= 1'b1;
        err_valid_reg <= 1'b1;
        err_lane_reg <= error_lane;
      end
    end
  end

  assign m_err_valid = err_valid_reg;
  assign m_err_lane  = err_lane_reg;


  // Combiner order
  mw_decode_order #(
      .LANES(LANES)
  ) u_order (
      .clk             (clk),
      .rst_n           (rst_n),
      .abort           (abort),
      .advance         (advance),
      .take            (place_take),
      .fmt             (job_fmt),
      .step_end        (place_step_end_reg),
      .tile_end        (place_tile_end_reg),
      .mask            (order_mask),
      .start           (row_start),
      .row             (order_row),
      .phase           (order_phase),
      .stall           (order_stall),
      .busy            (order_busy),
      .m_order_valid   (m_order_valid),
      .m_order_ready   (m_order_ready),
      .m_order_mask    (m_order_mask),
      .m_order_start   (m_order_start),
      .m_order_row     (m_order_row),
      .m_order_phase   (m_order_phase),
      .m_order_tile_end(m_order_tile_end)
  );

  // Output queues
  mw_decode_out #(
      .LANES(LANES)
  ) u_out (
      .clk          (clk),
      .rst_n        (rst_n),
      .abort        (abort),
      .advance      (advance),
      .freeze       (err_reg),
      .stall        (out_stall),
      .busy         (out_busy),
      .item_valid   (item_valid),
      .item_data    (item_data),
      .item_known   (item_known),
      .mark_valid   (mark_valid),
      .mark_upto    (mark_upto),
      .mark_set     (mark_set),
      .mark_row     (mark_row),
      .mark_final   (mark_final),
      .close_valid  (close_valid),
      .close_last   (close_last),
      .m_ljob_valid (m_ljob_valid),
      .m_ljob_ready (m_ljob_ready),
      .m_ljob_data  (m_ljob_data),
      .m_rmark_valid(m_rmark_valid),
      .m_rmark_ready(m_rmark_ready),
      .m_rmark_upto (m_rmark_upto),
      .m_rmark_set  (m_rmark_set),
      .m_rmark_row  (m_rmark_row),
      .m_rmark_final(m_rmark_final)
  );

  assign idle = !tile_active_reg && !rec_valid_reg && !scan_busy && !place_valid_reg &&
      (item_valid == {LANES{1'b0}}) && !mark_valid && !order_busy && !out_busy;

endmodule
