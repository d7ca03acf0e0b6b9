// Mweru-SpMV job sequencer

`include "mw_defs.vh"

module mw_seq #(
    parameter LANES        = 16,
    // Taken for a uniform build interface
    /* verilator lint_off UNUSEDPARAM */
    parameter RD_PORTS     = 8,
    /* verilator lint_on UNUSEDPARAM */
    parameter TILE_ENTRIES = 16384
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      s_job_valid,
    output wire                      s_job_ready,
    input  wire [  `MW_JOB_ID_W-1:0] s_job_id,
    input  wire [              31:0] s_job_tag,
    input  wire                      s_job_prec,
    input  wire                      s_job_fmt,
    input  wire [     `MW_DIM_W-1:0] s_job_m,
    input  wire [     `MW_DIM_W-1:0] s_job_n,
    input  wire [     `MW_DIM_W-1:0] s_job_h,
    input  wire [     `MW_DIM_W-1:0] s_job_w,
    input  wire [      `MW_FP_W-1:0] s_job_alpha,
    input  wire [      `MW_FP_W-1:0] s_job_beta,
    input  wire [`MW_AXI_ADDR_W-1:0] s_job_xaddr,
    input  wire [`MW_AXI_ADDR_W-1:0] s_job_yaddr,
    input  wire [`MW_AXI_ADDR_W-1:0] s_job_ltaddr,
    input  wire [`MW_AXI_ADDR_W-1:0] s_job_ttaddr,
    output wire                      m_end_valid,
    input  wire                      m_end_ready,
    output wire [  `MW_JOB_ID_W-1:0] m_end_id,
    output wire [  `MW_STATUS_W-1:0] m_end_status,
    output wire [               7:0] m_end_unit,
    output wire [  `MW_DETAIL_W-1:0] m_end_detail,
    output wire [              63:0] m_end_nnz,
    input  wire                      s_abort_req,
    input  wire [  `MW_STATUS_W-1:0] s_abort_status,
    output wire                      m_fatal,
    input  wire [              31:0] timeout,
    output wire                      m_tbl_req_valid,
    input  wire                      m_tbl_req_ready,
    output wire [`MW_AXI_ADDR_W-1:0] m_tbl_req_addr,
    output wire [               3:0] m_tbl_req_beats,
    input  wire                      s_tbl_rsp_valid,
    output wire                      s_tbl_rsp_ready,
    input  wire [`MW_AXI_DATA_W-1:0] s_tbl_rsp_data,
    input  wire                      s_tbl_rsp_err,
    input  wire                      s_tbl_rsp_last,
    output wire                      m_lane_valid,
    input  wire                      m_lane_ready,
    output wire [               3:0] m_lane_index,
    output wire [`MW_AXI_ADDR_W-1:0] m_lane_val_addr,
    output wire [`MW_AXI_ADDR_W-1:0] m_lane_idx_addr,
    output wire [`MW_AXI_ADDR_W-1:0] m_lane_str_addr,
    output wire                      m_credit_valid,
    input  wire                      m_credit_ready,
    output wire [      LANES*32-1:0] m_credit_nnz,
    output wire [      LANES*32-1:0] m_credit_str,
    output wire                      m_credit_last,
    output wire                      m_xload_valid,
    input  wire                      m_xload_ready,
    output wire [`MW_AXI_ADDR_W-1:0] m_xload_addr,
    output wire [   `MW_XADDR_W-1:0] m_xload_count,
    output wire [   `MW_XADDR_W-1:0] m_xload_base,
    input  wire                      s_xload_done,
    output wire [   `MW_XADDR_W-1:0] m_xext_lo,
    output wire [   `MW_XADDR_W-1:0] m_xext_hi,
    output wire                      m_dtile_valid,
    input  wire                      m_dtile_ready,
    output wire [      LANES*32-1:0] m_dtile_nnz,
    output wire [      LANES*32-1:0] m_dtile_str,
    output wire [     `MW_ROW_W-1:0] m_dtile_rows,
    output wire [   `MW_XADDR_W-1:0] m_dtile_width,
    output wire [   `MW_XADDR_W-1:0] m_dtile_xbase,
    output wire                      m_dtile_first_col,
    output wire                      m_dtile_last_col,
    output wire                      m_ytile_valid,
    input  wire                      m_ytile_ready,
    output wire [     `MW_ROW_W-1:0] m_ytile_rows,
    output wire [`MW_AXI_ADDR_W-1:0] m_ytile_addr,
    output wire [              31:0] m_ytile_cols,
    output wire                      m_ytile_last_job,
    input  wire                      s_ytile_issued,
    input  wire [         LANES-1:0] s_lane_tile_checked,
    input  wire [         LANES-1:0] s_lane_tile_done,
    input  wire [         LANES-1:0] s_lane_fire,
    output wire [         LANES-1:0] m_lane_busy,
    input  wire                      s_rd_err_valid,
    input  wire [               3:0] s_rd_err_port,
    input  wire [`MW_AXI_ADDR_W-1:0] s_rd_err_addr,
    input  wire                      s_dec_err_valid,
    input  wire [               3:0] s_dec_err_lane,
    input  wire [         LANES-1:0] s_lane_err,
    input  wire                      s_xecc_err_valid,
    input  wire [   `MW_XADDR_W-1:0] s_xecc_err_entry,
    input  wire                      s_yecc_err_valid,
    input  wire [   `MW_XADDR_W-1:0] s_yecc_err_entry,
    input  wire                      s_rd_beat,
    input  wire                      s_wr_beat,
    output wire                      job_prec,
    output wire                      job_fmt,
    output wire [      `MW_FP_W-1:0] job_alpha,
    output wire [      `MW_FP_W-1:0] job_beta,
    output wire [  `MW_JOB_ID_W-1:0] job_id,
    /* verilator lint_off SYMRSVDWORD */
    output wire                      abort,
    /* verilator lint_on SYMRSVDWORD */
    input  wire                      s_fetch_idle,
    input  wire                      s_decode_idle,
    input  wire [         LANES-1:0] s_lane_idle,
    input  wire [         LANES-1:0] s_racc_idle,
    input  wire                      s_xbuf_idle,
    input  wire                      s_ybuf_idle,
    input  wire                      s_wr_idle
);

  localparam AW = `MW_AXI_ADDR_W;
  localparam SW = `MW_STATUS_W;
  localparam DTW = `MW_DETAIL_W;
  localparam TW = `MW_TILE_NUM_W;
  localparam DIMW = `MW_DIM_W;
  localparam XW = `MW_XADDR_W;
  localparam FIRE_W = $clog2(LANES + 1);

  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_RUN = 3'd1;
  localparam [2:0] S_ABORT = 3'd2;
  localparam [2:0] S_END = 3'd3;
  localparam [2:0] S_FATAL = 3'd4;

  // Job settings
  reg  [             2:0] state_reg;
  reg  [`MW_JOB_ID_W-1:0] id_reg;
  reg                     prec_reg;
  reg                     fmt_reg;
  reg  [    `MW_FP_W-1:0] alpha_reg;
  reg  [    `MW_FP_W-1:0] beta_reg;
  reg  [        DIMW-1:0] m_reg;
  reg  [        DIMW-1:0] n_reg;
  reg  [        DIMW-1:0] h_reg;
  reg  [        DIMW-1:0] w_reg;
  reg  [          AW-1:0] xaddr_reg;
  reg  [          AW-1:0] yaddr_reg;
  reg  [          AW-1:0] ltaddr_reg;
  reg  [          AW-1:0] ttaddr_reg;

  // Error and end state
  reg  [          SW-1:0] err_status_reg;
  reg  [             7:0] err_unit_reg;
  reg  [         DTW-1:0] err_detail_reg;
  reg  [            31:0] timer_reg;
  reg  [             1:0] abort_age_reg;
  reg  [      FIRE_W-1:0] fire_count_reg;
  reg  [            63:0] nnz_reg;

  wire                    job_fire = s_job_valid && s_job_ready;
  wire                    end_fire = m_end_valid && m_end_ready;
  reg                     start_reg;
  wire                    start = start_reg;
  reg                     drop_reg;
  wire                    drop = drop_reg;

  // Walk wires
  wire                    tile_valid;
  wire                    tile_ready;
  wire [    LANES*64-1:0] tile_data;
  wire                    tbl_beat;
  wire                    lane_bad;
  wire                    lanes_done;
  wire                    tbl_error;
  wire [          AW-1:0] tbl_error_addr;
  wire                    job_done;
  wire                    walk_over;
  wire                    tile_step;
  wire [          TW-1:0] dtile_count;
  wire [    LANES*TW-1:0] lane_tile_count;

  // Take the job mode
  // Reset the id, precision and format because every unit decodes them in its
  // control logic, even while idle.
  always @(posedge clk) begin
    if (!rst_n) begin
      id_reg   <= {`MW_JOB_ID_W{1'b0}};
      prec_reg <= `MW_PREC_B64;
      fmt_reg  <= `MW_FMT_ROW;
    end else if (job_fire) begin
      id_reg   <= s_job_id;
      prec_reg <= s_job_prec;
      fmt_reg  <= s_job_fmt;
    end
  end

  // Take the job geometry and beta
  // Reset them, because the walk compares the geometry with its counters and
  // the write-back tests beta for zero in every cycle, not only while a job
  // runs.
  always @(posedge clk) begin
    if (!rst_n) begin
      beta_reg <= {`MW_FP_W{1'b0}};
      m_reg    <= {DIMW{1'b0}};
      n_reg    <= {DIMW{1'b0}};
      h_reg    <= {DIMW{1'b0}};
      w_reg    <= {DIMW{1'b0}};
    end else if (job_fire) begin
      beta_reg <= s_job_beta;
      m_reg    <= s_job_m;
      n_reg    <= s_job_n;
      h_reg    <= s_job_h;
      w_reg    <= s_job_w;
    end
  end

  // Take the job operands
  always @(posedge clk) begin
    if (job_fire) begin
      alpha_reg  <= s_job_alpha;
      xaddr_reg  <= s_job_xaddr;
      yaddr_reg  <= s_job_yaddr;
      ltaddr_reg <= s_job_ltaddr;
      ttaddr_reg <= s_job_ttaddr;
    end
  end

  // Start the walk a cycle after the hand-off, from the registered job
  // The walk still shows the previous job in that cycle, so its done flag is
  // ignored there.
  always @(posedge clk) begin
    if (!rst_n) start_reg <= 1'b0;
    else start_reg <= job_fire;
  end

  // Count tile ends at each lane's column check
  // A column fault is named by this count and not by the walk's count of
  // issued tile ends, which lags by the tile ends still waiting for x.
  reg [LANES*TW-1:0] lane_check_count_reg;

  genvar check_lane;
  generate
    for (check_lane = 0; check_lane < LANES; check_lane = check_lane + 1) begin : g_lane_check
      always @(posedge clk) begin
        if (!rst_n || start) begin
          lane_check_count_reg[check_lane*TW+:TW] <= {TW{1'b0}};
        end else if (s_lane_tile_checked[check_lane]) begin
          lane_check_count_reg[check_lane*TW+:TW] <= lane_check_count_reg[check_lane*TW+:TW] + 1'b1;
        end
      end
    end
  endgenerate

  // Find the lowest erring lane
  reg     [   3:0] lane_err_index;
  reg     [TW-1:0] lane_err_tile;
  integer          lane;

  always @(*) begin
    lane_err_index = 4'd0;
    lane_err_tile  = {TW{1'b0}};
    for (lane = LANES - 1; lane >= 0; lane = lane - 1) begin
      if (s_lane_err[lane]) begin
        lane_err_index = lane[3:0];
        lane_err_tile  = lane_check_count_reg[lane*TW+:TW];
      end
    end
  end

  // Pick the first error
  wire           timed_out = (timeout != 32'd0) && (timer_reg >= timeout);
  reg            err_now;
  reg  [ SW-1:0] err_now_status;
  reg  [    7:0] err_now_unit;
  reg  [DTW-1:0] err_now_detail;

  always @(*) begin
    err_now        = 1'b1;
    err_now_status = `MW_ST_OK;
    err_now_unit   = 8'd0;
    err_now_detail = {DTW{1'b0}};
    if (s_abort_req) begin
      err_now_status = s_abort_status;
    end else if (s_rd_err_valid) begin
      err_now_status = `MW_ST_READ_ERROR;
      err_now_unit   = {4'd0, s_rd_err_port};
      err_now_detail = {{(DTW - AW) {1'b0}}, s_rd_err_addr};
    end else if (tbl_error) begin
      err_now_status = `MW_ST_READ_ERROR;
      err_now_detail = {{(DTW - AW) {1'b0}}, tbl_error_addr};
    end else if (lane_bad) begin
      err_now_status                    = `MW_ST_DESC_INVALID;
      err_now_detail[`MW_DI_LANE_TABLE] = 1'b1;
    end else if (s_dec_err_valid) begin
      err_now_status = `MW_ST_LENGTH_MISMATCH;
      err_now_unit   = {4'd0, s_dec_err_lane};
      err_now_detail = {{(DTW - TW) {1'b0}}, dtile_count - 1'b1};
    end else if (|s_lane_err) begin
      err_now_status = `MW_ST_COLUMN_RANGE;
      err_now_unit   = {4'd0, lane_err_index};
      err_now_detail = {{(DTW - TW) {1'b0}}, lane_err_tile};
    end else if (s_xecc_err_valid) begin
      err_now_status = `MW_ST_ECC_ERROR;
      err_now_detail = {{(DTW - XW) {1'b0}}, s_xecc_err_entry};
    end else if (s_yecc_err_valid) begin
      err_now_status                   = `MW_ST_ECC_ERROR;
      err_now_detail                   = {{(DTW - XW) {1'b0}}, s_yecc_err_entry};
      err_now_detail[`MW_ECC_DETAIL_Y] = 1'b1;
    end else if (timed_out) begin
      err_now_status = `MW_ST_TIMEOUT;
    end else begin
      err_now = 1'b0;
    end
  end

  // Sequence the job
  // abort is held for at least two cycles so that every idle input sampled
  // for the drain already reflects the abort.
  wire all_idle = s_fetch_idle && s_decode_idle && (&s_lane_idle) && (&s_racc_idle) &&
      s_xbuf_idle && s_ybuf_idle && s_wr_idle;
  wire progress = s_rd_beat || s_wr_beat || (|s_lane_fire) || tile_step || tbl_beat;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= S_IDLE;
      err_status_reg <= `MW_ST_OK;
      err_unit_reg   <= 8'd0;
      err_detail_reg <= {DTW{1'b0}};
      timer_reg      <= 32'd0;
      abort_age_reg  <= 2'd0;
    end else begin
      case (state_reg)
        S_IDLE: begin
          if (job_fire) begin
            state_reg      <= S_RUN;
            err_status_reg <= `MW_ST_OK;
            err_unit_reg   <= 8'd0;
            err_detail_reg <= {DTW{1'b0}};
            timer_reg      <= 32'd0;
          end
        end
        S_RUN: begin
          timer_reg <= progress ? 32'd0 : timer_reg + 1'b1;
          if (err_now) begin
            state_reg      <= S_ABORT;
            err_status_reg <= err_now_status;
            err_unit_reg   <= err_now_unit;
            err_detail_reg <= err_now_detail;
            timer_reg      <= 32'd0;
            abort_age_reg  <= 2'd0;
          end else if (job_done && !start_reg) begin
            state_reg <= S_END;
          end
        end
        S_ABORT: begin
          timer_reg <= timer_reg + 1'b1;
          if (abort_age_reg != 2'd2) abort_age_reg <= abort_age_reg + 1'b1;
          if (all_idle && abort_age_reg == 2'd2) state_reg <= S_END;
          else if (timed_out) state_reg <= S_FATAL;
        end
        S_END: begin
          if (end_fire) state_reg <= S_IDLE;
        end
        default: state_reg <= S_FATAL;
      endcase
    end
  end

  // Register the abort broadcast
  // drop_reg is high exactly while state_reg is S_ABORT or S_FATAL. It is
  // loaded from the next state so that the broadcast to every unit starts at
  // a flop rather than at the state decode.
  always @(posedge clk) begin
    if (!rst_n) begin
      drop_reg <= 1'b0;
    end else begin
      case (state_reg)
        S_IDLE, S_END: drop_reg <= 1'b0;
        S_RUN: drop_reg <= err_now;
        S_ABORT: drop_reg <= !(all_idle && abort_age_reg == 2'd2);
        default: drop_reg <= 1'b1;
      endcase
    end
  end

  // Count retired products
  reg [FIRE_W-1:0] fire_sum;

  always @(*) begin
    fire_sum = {FIRE_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      fire_sum = fire_sum + {{(FIRE_W - 1) {1'b0}}, s_lane_fire[lane]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fire_count_reg <= {FIRE_W{1'b0}};
      nnz_reg        <= 64'd0;
    end else begin
      fire_count_reg <= fire_sum;
      if (job_fire) nnz_reg <= 64'd0;
      else nnz_reg <= nnz_reg + {{(64 - FIRE_W) {1'b0}}, fire_count_reg};
    end
  end

  // Mark each lane busy until its last tile end issues
  // The window runs two cycles late, in step with the lane's cycle class after
  // its register in the lane and its register in the counters.
  reg             start_late_reg;
  reg [LANES-1:0] lane_busy_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      start_late_reg <= 1'b0;
    end else begin
      start_late_reg <= start_reg;
    end
  end

  genvar busy_lane;
  generate
    for (busy_lane = 0; busy_lane < LANES; busy_lane = busy_lane + 1) begin : g_lane_busy
      wire caught_up = (lane_tile_count[busy_lane*TW+:TW] == dtile_count);

      always @(posedge clk) begin
        if (!rst_n || drop) begin
          lane_busy_reg[busy_lane] <= 1'b0;
        end else if (start_late_reg) begin
          lane_busy_reg[busy_lane] <= 1'b1;
        end else if (walk_over && caught_up) begin
          lane_busy_reg[busy_lane] <= 1'b0;
        end
      end
    end
  endgenerate

  mw_seq_tbl #(
      .LANES(LANES)
  ) u_tbl (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (start),
      .drop           (drop),
      .job_m          (m_reg),
      .job_n          (n_reg),
      .job_h          (h_reg),
      .job_w          (w_reg),
      .job_ltaddr     (ltaddr_reg),
      .job_ttaddr     (ttaddr_reg),
      .m_tbl_req_valid(m_tbl_req_valid),
      .m_tbl_req_ready(m_tbl_req_ready),
      .m_tbl_req_addr (m_tbl_req_addr),
      .m_tbl_req_beats(m_tbl_req_beats),
      .s_tbl_rsp_valid(s_tbl_rsp_valid),
      .s_tbl_rsp_ready(s_tbl_rsp_ready),
      .s_tbl_rsp_data (s_tbl_rsp_data),
      .s_tbl_rsp_err  (s_tbl_rsp_err),
      .m_lane_valid   (m_lane_valid),
      .m_lane_ready   (m_lane_ready),
      .m_lane_index   (m_lane_index),
      .m_lane_val_addr(m_lane_val_addr),
      .m_lane_idx_addr(m_lane_idx_addr),
      .m_lane_str_addr(m_lane_str_addr),
      .m_credit_valid (m_credit_valid),
      .m_credit_ready (m_credit_ready),
      .m_credit_nnz   (m_credit_nnz),
      .m_credit_str   (m_credit_str),
      .m_credit_last  (m_credit_last),
      .tile_valid     (tile_valid),
      .tile_ready     (tile_ready),
      .tile_data      (tile_data),
      .beat_seen      (tbl_beat),
      .lane_bad       (lane_bad),
      .lanes_done     (lanes_done),
      .rsp_error      (tbl_error),
      .rsp_error_addr (tbl_error_addr)
  );

  mw_seq_walk #(
      .LANES       (LANES),
      .TILE_ENTRIES(TILE_ENTRIES)
  ) u_walk (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (start),
      .drop             (drop),
      .job_prec         (prec_reg),
      .job_m            (m_reg),
      .job_n            (n_reg),
      .job_h            (h_reg),
      .job_w            (w_reg),
      .job_xaddr        (xaddr_reg),
      .job_yaddr        (yaddr_reg),
      .tile_valid       (tile_valid),
      .tile_ready       (tile_ready),
      .tile_data        (tile_data),
      .lanes_done       (lanes_done),
      .m_xload_valid    (m_xload_valid),
      .m_xload_ready    (m_xload_ready),
      .m_xload_addr     (m_xload_addr),
      .m_xload_count    (m_xload_count),
      .m_xload_base     (m_xload_base),
      .s_xload_done     (s_xload_done),
      .m_xext_lo        (m_xext_lo),
      .m_xext_hi        (m_xext_hi),
      .m_dtile_valid    (m_dtile_valid),
      .m_dtile_ready    (m_dtile_ready),
      .m_dtile_nnz      (m_dtile_nnz),
      .m_dtile_str      (m_dtile_str),
      .m_dtile_rows     (m_dtile_rows),
      .m_dtile_width    (m_dtile_width),
      .m_dtile_xbase    (m_dtile_xbase),
      .m_dtile_first_col(m_dtile_first_col),
      .m_dtile_last_col (m_dtile_last_col),
      .m_ytile_valid    (m_ytile_valid),
      .m_ytile_ready    (m_ytile_ready),
      .m_ytile_rows     (m_ytile_rows),
      .m_ytile_addr     (m_ytile_addr),
      .m_ytile_cols     (m_ytile_cols),
      .m_ytile_last_job (m_ytile_last_job),
      .s_ytile_issued   (s_ytile_issued),
      .s_lane_tile_done (s_lane_tile_done),
      .job_done         (job_done),
      .walk_over        (walk_over),
      .tile_step        (tile_step),
      .dtile_count      (dtile_count),
      .lane_tile_count  (lane_tile_count)
  );

  // Drive outputs
  // A lane can pass its last tile end after the job's writeback is done, when
  // its stream ends early. The next job waits for that, because the walk
  // counts tile ends per job and a late one would free an x half too early.
  assign s_job_ready  = rst_n && (state_reg == S_IDLE) && (lane_busy_reg == {LANES{1'b0}});
  assign m_end_valid  = rst_n && (state_reg == S_END);
  assign m_end_id     = id_reg;
  assign m_end_status = err_status_reg;
  assign m_end_unit   = err_unit_reg;
  assign m_end_detail = err_detail_reg;
  assign m_end_nnz    = nnz_reg;
  assign m_fatal      = (state_reg == S_FATAL);
  assign abort        = drop;
  assign job_prec     = prec_reg;
  assign job_fmt      = fmt_reg;
  assign job_alpha    = alpha_reg;
  assign job_beta     = beta_reg;
  assign job_id       = id_reg;
  assign m_lane_busy  = lane_busy_reg;

  // Tie off unused inputs
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, s_job_tag, s_tbl_rsp_last};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
