// y buffer

`include "mw_defs.vh"

module mw_ybuf #(
    parameter LANES = `MW_LARGE_LANES,
    parameter TILE_ENTRIES = `MW_LARGE_TILE
) (
    input  wire                       clk,
    input  wire                       rst_n,
    // row tiles
    input  wire                       s_ytile_valid,
    output wire                       s_ytile_ready,
    input  wire [      `MW_ROW_W-1:0] s_ytile_rows,
    input  wire [ `MW_AXI_ADDR_W-1:0] s_ytile_addr,
    input  wire [      `MW_DIM_W-1:0] s_ytile_cols,
    input  wire                       s_ytile_last_job,
    output wire                       m_ytile_issued,
    // bank sleep
    input  wire                       sleep_en,
    input  wire                       job_start,
    // updates
    input  wire [          LANES-1:0] s_upd_valid,
    output wire [          LANES-1:0] s_upd_ready,
    input  wire [ LANES*`MW_FP_W-1:0] s_upd_data,
    input  wire [LANES*`MW_ROW_W-1:0] s_upd_row,
    input  wire [          LANES-1:0] s_upd_tile_end,
    // row marks
    input  wire                       s_rmark_valid,
    output wire                       s_rmark_ready,
    input  wire [      `MW_ROW_W-1:0] s_rmark_upto,
    input  wire [          LANES-1:0] s_rmark_set,
    input  wire [LANES*`MW_ROW_W-1:0] s_rmark_row,
    input  wire                       s_rmark_final,
    // y_old
    output wire                       m_yold_req_valid,
    input  wire                       m_yold_req_ready,
    output wire [ `MW_AXI_ADDR_W-1:0] m_yold_req_addr,
    output wire [                3:0] m_yold_req_beats,
    input  wire                       s_yold_rsp_valid,
    output wire                       s_yold_rsp_ready,
    input  wire [ `MW_AXI_DATA_W-1:0] s_yold_rsp_data,
    input  wire                       s_yold_rsp_err,
    // write bursts
    output wire                       m_wb_valid,
    input  wire                       m_wb_ready,
    output wire [ `MW_AXI_ADDR_W-1:0] m_wb_addr,
    output wire [                2:0] m_wb_len,
    output wire                       m_wb_last_of_job,
    output wire                       m_wbd_valid,
    input  wire                       m_wbd_ready,
    output wire [ `MW_AXI_DATA_W-1:0] m_wbd_data,
    output wire [ `MW_AXI_STRB_W-1:0] m_wbd_strb,
    output wire                       m_wbd_last,
    // SECDED
    input  wire [                1:0] ecc_inject,
    input  wire [  `MW_ECC_BIT_W-1:0] ecc_inject_bit0,
    input  wire [  `MW_ECC_BIT_W-1:0] ecc_inject_bit1,
    input  wire [      `MW_ROW_W-1:0] ecc_inject_entry,
    output wire                       m_inject_done,
    output wire [  `MW_ECC_CNT_W-1:0] m_ecc_corr,
    output wire [  `MW_ECC_CNT_W-1:0] m_ecc_uncorr,
    output wire                       m_ecc_err_valid,
    output wire [      `MW_ROW_W-1:0] m_ecc_err_entry,
    input  wire                       job_prec,
    input  wire                       job_fmt,
    input  wire [       `MW_FP_W-1:0] job_alpha,
    input  wire [       `MW_FP_W-1:0] job_beta,
    // The job id is not used inside the y buffer
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   `MW_JOB_ID_W-1:0] job_id,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                       abort,
    output wire                       idle
);

  localparam LARGE = (LANES > `MW_SMALL_LANES) ? 1 : 0;
  localparam Y_BANKS = LARGE ? 8 : 4;
  localparam UPD_RATE = LARGE ? 2 : 1;
  localparam WB_ROWS = LARGE ? 4 : 2;
  localparam YOLD_BEATS = LARGE ? 256 : 128;
  localparam FP_W = `MW_FP_W;
  localparam ROW_W = `MW_ROW_W;
  localparam BANK_W = $clog2(Y_BANKS);
  localparam SUM_AGE = 3;
  localparam LAST_AGE = SUM_AGE + `MW_FP_ADD_LAT;
  localparam [ROW_W-1:0] GROUP_ROWS = WB_ROWS;
  localparam GROUP_W = $clog2(WB_ROWS);

  integer j;
  integer a;

  // Accept nothing in reset or in the cycle after it
  reg run_reg;
  wire run;

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg <= 1'b0;
    end else begin
      run_reg <= 1'b1;
    end
  end

  assign run = run_reg && rst_n;

  // Row tile state
  reg                       tile_active_reg;
  reg  [         ROW_W-1:0] tile_rows_reg;
  reg  [`MW_AXI_ADDR_W-1:0] tile_addr_reg;
  reg  [     `MW_DIM_W-1:0] tile_cols_reg;
  reg                       tile_last_job_reg;
  reg  [     `MW_DIM_W-1:0] col_reg;
  reg  [         LANES-1:0] ended_reg;
  reg                       upd_done_reg;
  reg  [         ROW_W-1:0] frontier_reg;
  reg  [         ROW_W-1:0] frontier_next_reg;

  wire                      tile_fire;
  wire                      store_ready;
  wire                      last_col;
  wire                      barrier;
  wire                      pipe_empty;
  wire                      group_can;
  wire                      group_issue;
  wire                      frontier_done;

  assign s_ytile_ready = run && (abort || (!tile_active_reg && store_ready));
  assign tile_fire = s_ytile_valid && s_ytile_ready && !abort;
  assign last_col = (col_reg == tile_cols_reg - 1'b1);
  assign frontier_done = (frontier_reg >= tile_rows_reg);

  // Column tiles end when every lane has ended and the pipeline is empty
  assign barrier = tile_active_reg && !upd_done_reg && (&ended_reg) && pipe_empty;

  // Update path
  localparam BUSY_N = (3 + LAST_AGE) * UPD_RATE;

  wire [         LANES-1:0] upd_take;
  wire [   LANES*ROW_W-1:0] upd_take_row;
  wire [         LANES-1:0] token;
  wire [        BUSY_N-1:0] busy_valid;
  wire [  BUSY_N*ROW_W-1:0] busy_row;
  wire                      pipe_busy;
  wire [       Y_BANKS-1:0] write_banks;
  wire [      UPD_RATE-1:0] read_valid;
  wire [UPD_RATE*ROW_W-1:0] read_row;
  wire [      UPD_RATE-1:0] write_valid;
  wire [UPD_RATE*ROW_W-1:0] write_row;
  wire [ UPD_RATE*FP_W-1:0] write_data;
  wire [  Y_BANKS*FP_W-1:0] bank_data;
  wire [       Y_BANKS-1:0] bank_used;

  // Row marks, row progress and the frontier judgement
  // The dealt row count is watched by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [         ROW_W-1:0] upto;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                      frontier_ok_reg;
  wire [       WB_ROWS-1:0] frontier_mask_reg;
  wire [       Y_BANKS-1:0] frontier_banks_reg;

  mw_ybuf_flags #(
      .LANES   (LANES),
      .UPD_RATE(UPD_RATE),
      .WB_ROWS (WB_ROWS),
      .Y_BANKS (Y_BANKS),
      .BUSY_N  (BUSY_N)
  ) u_flags (
      .clk           (clk),
      .rst_n         (rst_n),
      .run           (run),
      .abort         (abort),
      .job_fmt       (job_fmt),
      .tile_fire     (tile_fire),
      .tile_active   (tile_active_reg),
      .last_col      (last_col),
      .tile_rows     (tile_rows_reg),
      .s_rmark_valid (s_rmark_valid),
      .s_rmark_ready (s_rmark_ready),
      .s_rmark_upto  (s_rmark_upto),
      .s_rmark_set   (s_rmark_set),
      .s_rmark_row   (s_rmark_row),
      .s_rmark_final (s_rmark_final),
      .upto          (upto),
      .take          (upd_take),
      .take_row      (upd_take_row),
      .ended         (ended_reg),
      .busy_valid    (busy_valid),
      .busy_row      (busy_row),
      .frontier      (frontier_reg),
      .frontier_next (frontier_next_reg),
      .group_issue   (group_issue),
      .frontier_ok   (frontier_ok_reg),
      .frontier_mask (frontier_mask_reg),
      .frontier_banks(frontier_banks_reg)
  );

  assign group_issue = frontier_ok_reg && group_can && !abort &&
      ((frontier_banks_reg & write_banks) == 0);

  mw_ybuf_upd #(
      .LANES   (LANES),
      .UPD_RATE(UPD_RATE),
      .Y_BANKS (Y_BANKS),
      .SUM_AGE (SUM_AGE),
      .LAST_AGE(LAST_AGE),
      .BUSY_N  (BUSY_N)
  ) u_upd (
      .clk           (clk),
      .rst_n         (rst_n),
      .run           (run),
      .abort         (abort),
      .job_prec      (job_prec),
      .open          (run && tile_active_reg && !upd_done_reg),
      .rmw           (col_reg != 0),
      .col_end       (barrier),
      .s_upd_valid   (s_upd_valid),
      .s_upd_ready   (s_upd_ready),
      .s_upd_data    (s_upd_data),
      .s_upd_row     (s_upd_row),
      .s_upd_tile_end(s_upd_tile_end),
      .take          (upd_take),
      .take_row      (upd_take_row),
      .token         (token),
      .busy_valid    (busy_valid),
      .busy_row      (busy_row),
      .empty         (pipe_empty),
      .pipe_busy     (pipe_busy),
      .group_issue   (group_issue),
      .group_banks   (frontier_banks_reg),
      .write_banks   (write_banks),
      .read_valid    (read_valid),
      .read_row      (read_row),
      .bank_data     (bank_data),
      .bank_used     (bank_used),
      .write_valid   (write_valid),
      .write_row     (write_row),
      .write_data    (write_data)
  );

  // Tile and column state
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      tile_active_reg   <= 1'b0;
      ended_reg         <= {LANES{1'b0}};
      upd_done_reg      <= 1'b0;
      col_reg           <= {`MW_DIM_W{1'b0}};
      frontier_reg      <= {ROW_W{1'b0}};
      frontier_next_reg <= GROUP_ROWS;
    end else begin
      if (tile_fire) begin
        tile_active_reg   <= 1'b1;
        col_reg           <= {`MW_DIM_W{1'b0}};
        ended_reg         <= {LANES{1'b0}};
        upd_done_reg      <= 1'b0;
        frontier_reg      <= {ROW_W{1'b0}};
        frontier_next_reg <= GROUP_ROWS;
      end else begin
        if (tile_active_reg && upd_done_reg && frontier_done) begin
          tile_active_reg <= 1'b0;
        end
        if (barrier) begin
          ended_reg <= {LANES{1'b0}};
          if (last_col) begin
            upd_done_reg <= 1'b1;
            ended_reg    <= {LANES{1'b1}};
          end else begin
            col_reg <= col_reg + 1'b1;
          end
        end else begin
          ended_reg <= ended_reg | token;
        end
        if (group_issue) begin
          frontier_reg      <= frontier_next_reg;
          frontier_next_reg <= frontier_next_reg + GROUP_ROWS;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tile_rows_reg     <= {ROW_W{1'b0}};
      tile_cols_reg     <= {`MW_DIM_W{1'b0}};
      tile_last_job_reg <= 1'b0;
    end else if (tile_fire) begin
      tile_rows_reg     <= s_ytile_rows;
      tile_cols_reg     <= s_ytile_cols;
      tile_last_job_reg <= s_ytile_last_job;
    end
  end

  always @(posedge clk) begin
    if (tile_fire) begin
      tile_addr_reg <= s_ytile_addr;
    end
  end

  // Banks
  wire [Y_BANKS-1:0] write_busy;
  // The sweep is watched by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire               sweep;
  /* verilator lint_on UNUSEDSIGNAL */
  wire               ecc_hold;

  mw_ybuf_store #(
      .TILE_ENTRIES(TILE_ENTRIES),
      .Y_BANKS     (Y_BANKS),
      .UPD_RATE    (UPD_RATE),
      .WB_ROWS     (WB_ROWS)
  ) u_store (
      .clk             (clk),
      .rst_n           (rst_n),
      .run             (run),
      .abort           (abort),
      .tile_fire       (tile_fire),
      .tile_active     (tile_active_reg),
      .pipe_busy       (pipe_busy),
      .store_ready     (store_ready),
      .sweep           (sweep),
      .tile_rows_next  (s_ytile_rows),
      .sleep_en        (sleep_en),
      .job_start       (job_start),
      .write_valid     (write_valid),
      .write_row       (write_row),
      .write_data      (write_data),
      .group_issue     (group_issue),
      .group_row       (frontier_reg),
      .group_mask      (frontier_mask_reg),
      .read_valid      (read_valid),
      .read_row        (read_row),
      .bank_data       (bank_data),
      .bank_used       (bank_used),
      .write_busy      (write_busy),
      .ecc_inject      (ecc_inject),
      .ecc_inject_bit0 (ecc_inject_bit0),
      .ecc_inject_bit1 (ecc_inject_bit1),
      .ecc_inject_entry(ecc_inject_entry),
      .m_inject_done   (m_inject_done),
      .m_ecc_corr      (m_ecc_corr),
      .m_ecc_uncorr    (m_ecc_uncorr),
      .m_ecc_err_valid (m_ecc_err_valid),
      .m_ecc_err_entry (m_ecc_err_entry),
      .ecc_hold        (ecc_hold)
  );

  // Hand row sums of the frontier group to the writeback
  reg [WB_ROWS-1:0] group_read_reg[1:SUM_AGE];
  reg [ROW_W-1:0] group_row_reg[1:SUM_AGE];
  reg [SUM_AGE:1] group_valid_reg;
  reg [WB_ROWS*FP_W-1:0] sum_data;
  reg [BANK_W-1:0] sum_bank;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      group_valid_reg <= {SUM_AGE{1'b0}};
    end else begin
      group_valid_reg <= {group_valid_reg[SUM_AGE-1:1], group_issue};
    end
  end

  always @(posedge clk) begin
    if (group_issue) begin
      group_read_reg[1] <= frontier_mask_reg;
      group_row_reg[1]  <= frontier_reg;
    end
    for (a = 2; a <= SUM_AGE; a = a + 1) begin
      if (group_valid_reg[a-1]) begin
        group_read_reg[a] <= group_read_reg[a-1];
        group_row_reg[a]  <= group_row_reg[a-1];
      end
    end
  end

  // A row with no written update sums to +0
  always @* begin
    for (j = 0; j < WB_ROWS; j = j + 1) begin
      sum_bank = {group_row_reg[SUM_AGE][BANK_W-1:GROUP_W], j[GROUP_W-1:0]};
      sum_data[j*FP_W+:FP_W] = (group_read_reg[SUM_AGE][j] && bank_used[sum_bank]) ?
          bank_data[sum_bank*FP_W+:FP_W] : {FP_W{1'b0}};
    end
  end

  wire wb_idle;

  // Offer no y_old request in reset, including its first cycle
  wire yold_req_valid;
  assign m_yold_req_valid = yold_req_valid && rst_n;

  // Size y_old staging for 256 cycles at the writeback rate
  mw_ybuf_wb #(
      .WB_ROWS   (WB_ROWS),
      .YOLD_DEPTH(YOLD_BEATS)
  ) u_wb (
      .clk             (clk),
      .rst_n           (rst_n),
      .run             (run),
      .abort           (abort),
      .job_prec        (job_prec),
      .job_alpha       (job_alpha),
      .job_beta        (job_beta),
      .tile_start      (tile_fire),
      .tile_addr       (tile_addr_reg),
      .tile_rows       (tile_rows_reg),
      .tile_last_job   (tile_last_job_reg),
      .hold            (ecc_hold),
      .group_can       (group_can),
      .group_issue     (group_issue),
      .group_row       (frontier_reg),
      .group_mask      (frontier_mask_reg),
      .sum_data        (sum_data),
      .m_yold_req_valid(yold_req_valid),
      .m_yold_req_ready(m_yold_req_ready),
      .m_yold_req_addr (m_yold_req_addr),
      .m_yold_req_beats(m_yold_req_beats),
      .s_yold_rsp_valid(s_yold_rsp_valid),
      .s_yold_rsp_ready(s_yold_rsp_ready),
      .s_yold_rsp_data (s_yold_rsp_data),
      .s_yold_rsp_err  (s_yold_rsp_err),
      .m_wb_valid      (m_wb_valid),
      .m_wb_ready      (m_wb_ready),
      .m_wb_addr       (m_wb_addr),
      .m_wb_len        (m_wb_len),
      .m_wb_last_of_job(m_wb_last_of_job),
      .m_wbd_valid     (m_wbd_valid),
      .m_wbd_ready     (m_wbd_ready),
      .m_wbd_data      (m_wbd_data),
      .m_wbd_strb      (m_wbd_strb),
      .m_wbd_last      (m_wbd_last),
      .m_ytile_issued  (m_ytile_issued),
      .idle            (wb_idle)
  );

  assign idle = !tile_active_reg && pipe_empty && (write_busy == 0) && (group_valid_reg == 0) &&
      wb_idle;

endmodule
