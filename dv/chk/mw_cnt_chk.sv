// Counter cross-check at the top level

`include "mw_defs.vh"

module mw_spmv_cnt_chk #(
    parameter LANES    = 16,
    parameter RD_PORTS = 8
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         abort,
    input logic                         dp_active,
    input logic                         end_fire,
    input logic [     `MW_STATUS_W-1:0] end_status,
    input logic                         clear,
    input logic                         fatal,
    input logic [         RD_PORTS-1:0] rd_beats,
    input logic                         wr_beat,
    input logic [    `MW_ECC_CNT_W-1:0] xecc_corr,
    input logic [    `MW_ECC_CNT_W-1:0] yecc_corr,
    input logic [    `MW_ECC_CNT_W-1:0] xecc_uncorr,
    input logic [    `MW_ECC_CNT_W-1:0] yecc_uncorr,
    input logic [                 63:0] rd_bytes,
    input logic [                 63:0] wr_bytes,
    input logic [        `MW_CNT_W-1:0] corr_count,
    input logic [        `MW_CNT_W-1:0] uncorr_count,
    input logic [            LANES-1:0] lane_busy,
    input logic [ LANES*`MW_LCYC_W-1:0] lane_class,
    input logic [            LANES-1:0] lane_tile_done,
    input logic [            LANES-1:0] nonzero_taken,
    input logic [LANES*`MW_CNT_W-1:0]   lane_nnz
);

  localparam CW = `MW_CNT_W;
  localparam CLASS_W = `MW_LCYC_W;

  default clocking cb @(posedge clk);
  endclocking

  // Count the events again from the ports, restarting on a clear
  // The counters lag their events by two cycles and a clear drops the events
  // of the cycle before it, so the sums are compared only after a cycle
  // without events.
  logic [58:0] rd_seen;
  logic [58:0] wr_seen;
  logic [CW-1:0] corr_seen;
  logic [CW-1:0] uncorr_seen;
  wire [58:0] rd_now = 59'($countones(rd_beats));
  wire [58:0] wr_now = 59'(wr_beat);
  wire [CW-1:0] corr_now = CW'(xecc_corr) + CW'(yecc_corr);
  wire [CW-1:0] uncorr_now = CW'(xecc_uncorr) + CW'(yecc_uncorr);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_seen     <= '0;
      wr_seen     <= '0;
      corr_seen   <= '0;
      uncorr_seen <= '0;
    end else if (clear) begin
      rd_seen     <= rd_now;
      wr_seen     <= wr_now;
      corr_seen   <= corr_now;
      uncorr_seen <= uncorr_now;
    end else begin
      rd_seen     <= rd_seen + rd_now;
      wr_seen     <= wr_seen + wr_now;
      corr_seen   <= corr_seen + corr_now;
      uncorr_seen <= uncorr_seen + uncorr_now;
    end
  end

  // Compare each count only after a cycle without its events
  logic [3:0] quiet_before;

  always_ff @(posedge clk) begin
    quiet_before <= rst_n ? {uncorr_now == '0, corr_now == '0, wr_now == '0, rd_now == '0} : '0;
  end

  default disable iff (!rst_n);

  // After a fatal stop the counts hold, and late beats count for nothing
  logic fatal_before;
  logic clear_before;
  logic [63:0] rd_held;
  logic [63:0] wr_held;
  logic [CW-1:0] corr_held;
  logic [CW-1:0] uncorr_held;

  always_ff @(posedge clk) begin
    fatal_before <= rst_n && fatal;
    clear_before <= clear;
    rd_held      <= rd_bytes;
    wr_held      <= wr_bytes;
    corr_held    <= corr_count;
    uncorr_held  <= uncorr_count;
  end

  a_fatal_held :
  assert property (fatal_before && !clear_before |-> rd_bytes == rd_held && wr_bytes == wr_held &&
      corr_count == corr_held && uncorr_count == uncorr_held)
  else $error("mw_spmv_cnt_chk %m: byte or SECDED counter moved after the fatal stop");

  // The counts of the beats seen end one or two cycles before the stop
  a_rd_bytes :
  assert property (disable iff (!rst_n || fatal) quiet_before[0] |-> rd_bytes == {rd_seen, 5'd0})
  else $error("mw_spmv_cnt_chk %m: CNT_RD_BYTES %0d, R beats seen %0d", rd_bytes, rd_seen);
  a_wr_bytes :
  assert property (disable iff (!rst_n || fatal) quiet_before[1] |-> wr_bytes == {wr_seen, 5'd0})
  else $error("mw_spmv_cnt_chk %m: CNT_WR_BYTES %0d, W beats seen %0d", wr_bytes, wr_seen);
  a_ecc_corr :
  assert property (disable iff (!rst_n || fatal) quiet_before[2] |-> corr_count == corr_seen)
  else $error("mw_spmv_cnt_chk %m: CNT_ECC_CORR %0d, corrected words seen %0d", corr_count,
              corr_seen);
  a_ecc_uncorr :
  assert property (disable iff (!rst_n || fatal) quiet_before[3] |-> uncorr_count == uncorr_seen)
  else $error("mw_spmv_cnt_chk %m: CNT_ECC_UNCORR %0d, uncorrectable words seen %0d",
              uncorr_count, uncorr_seen);

  // Check every job that ends without an error
  logic clear_in_job;
  logic dp_active_before;
  logic [LANES-1:0] busy_before;
  wire job_start = dp_active && !dp_active_before;

  always_ff @(posedge clk) begin
    dp_active_before <= rst_n && dp_active;
    busy_before      <= rst_n ? lane_busy : '0;
    if (!rst_n || job_start) clear_in_job <= 1'b0;
    else if (clear) clear_in_job <= 1'b1;
  end

  wire job_ok = end_fire && (end_status == `MW_ST_OK);

  // A lane can take its last tile end after the job end is reported, but not
  // after the next job has entered the datapath.
  a_busy_closed :
  assert property (job_start |-> lane_busy == '0)
  else $error("mw_spmv_cnt_chk %m: lane busy window of the last job open at the next job");

  // Check each lane's busy window against its own events
  // The class is a cycle late and the busy window two.
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      logic [CW-1:0] taken_seen;
      logic [1:0] tile_done_before;
      logic nnz_class_before;
      logic [CW-1:0] taken_start;
      logic [CW-1:0] nnz_start;
      logic closed;
      wire [CW-1:0] nnz_now = lane_nnz[lane*CW+:CW];

      always_ff @(posedge clk) begin
        tile_done_before <= {tile_done_before[0], lane_tile_done[lane]};
        nnz_class_before <= rst_n && (lane_class[lane*CLASS_W+:CLASS_W] == `MW_LCYC_NNZ);
        if (!rst_n) taken_seen <= '0;
        else taken_seen <= taken_seen + CW'(nonzero_taken[lane]);
        if (job_start) begin
          taken_start <= taken_seen;
          nnz_start   <= nnz_now;
        end
        if (!rst_n || job_start) closed <= 1'b0;
        else if (busy_before[lane] && !lane_busy[lane] && !abort) closed <= 1'b1;
      end

      wire busy_falls = busy_before[lane] && !lane_busy[lane];
      logic job_started_before;
      logic job_started_twice;

      always_ff @(posedge clk) begin
        job_started_before <= rst_n && job_start;
        job_started_twice  <= rst_n && job_started_before;
      end

      a_multiply_in_window :
      assert property (disable iff (!rst_n || abort) nnz_class_before |-> lane_busy[lane])
      else $error("mw_spmv_cnt_chk %m: lane %0d multiplies outside its busy window", lane);

      a_window_opens :
      assert property (disable iff (!rst_n || abort) job_started_twice |-> lane_busy[lane])
      else $error("mw_spmv_cnt_chk %m: lane %0d busy window late", lane);

      a_window_closes :
      assert property (disable iff (!rst_n || abort) busy_falls |-> tile_done_before[1])
      else $error("mw_spmv_cnt_chk %m: lane %0d busy window closed off a tile end", lane);

      a_no_tile_after :
      assert property (closed |-> !lane_tile_done[lane])
      else $error("mw_spmv_cnt_chk %m: lane %0d finished a tile after its window closed", lane);

      a_nnz_per_job :
      assert property (job_ok && !clear_in_job |->
          (nnz_now - nnz_start) == (taken_seen - taken_start))
      else $error("mw_spmv_cnt_chk %m: lane %0d counted %0d nonzeros, took %0d", lane,
                  nnz_now - nnz_start, taken_seen - taken_start);
    end
  endgenerate

endmodule

bind mw_spmv_top mw_spmv_cnt_chk #(
    .LANES   (LANES),
    .RD_PORTS(RD_PORTS)
) u_mw_spmv_cnt_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .abort         (abort),
    .dp_active     (u_cmd.dp_active_reg),
    .end_fire      (end_valid && end_ready),
    .end_status    (end_status),
    .clear         (u_cmd.u_regs.u_cnt.clear),
    .fatal         (u_cmd.fatal_reg),
    .rd_beats      (m_axi_rd_rvalid & m_axi_rd_rready),
    .wr_beat       (m_axi_wr_wvalid && m_axi_wr_wready),
    .xecc_corr     (xbuf_ecc_corr),
    .yecc_corr     (yecc_corr),
    .xecc_uncorr   (xbuf_ecc_uncorr),
    .yecc_uncorr   (yecc_uncorr),
    .rd_bytes      (u_cmd.u_regs.u_cnt.rd_bytes),
    .wr_bytes      (u_cmd.u_regs.u_cnt.wr_bytes),
    .corr_count    (u_cmd.u_regs.u_cnt.corr_count_reg),
    .uncorr_count  (u_cmd.u_regs.u_cnt.uncorr_count_reg),
    .lane_busy     (lane_busy),
    .lane_class    (lane_cycle_class),
    .lane_tile_done(lane_tile_done),
    .nonzero_taken (val_valid & val_ready),
    .lane_nnz      (u_cmd.u_regs.u_cnt.lane_nnz)
);
