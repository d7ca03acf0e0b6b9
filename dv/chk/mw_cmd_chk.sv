// Mweru-SpMV command processor checker

`include "mw_defs.vh"

module mw_cmd_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         s_apb_psel,
    input logic         s_apb_penable,
    input logic         s_apb_pwrite,
    input logic [ 11:0] s_apb_paddr,
    input logic [ 31:0] s_apb_prdata,
    input logic         s_apb_pready,
    input logic         qaccept_n,
    input logic         m_dsc_req_valid,
    input logic         m_dsc_req_ready,
    input logic [ 47:0] m_dsc_req_addr,
    input logic         s_dsc_rsp_ready,
    input logic         m_job_valid,
    input logic         m_job_ready,
    input logic [ 31:0] m_job_tag,
    input logic [  1:0] m_job_id,
    input logic         s_end_valid,
    input logic         s_end_ready,
    input logic [  1:0] s_end_id,
    input logic [  1:0] job_id_reg,
    input logic         m_rec_valid,
    input logic         m_rec_ready,
    input logic [ 47:0] m_rec_addr,
    input logic [255:0] m_rec_data,
    input logic         rec_wait_reg,
    input logic         s_rec_bvalid,
    input logic         dp_active_reg,
    input logic [  1:0] jobs_open_reg,
    input logic [  2:0] rq_count_reg,
    input logic         hold_fence,
    input logic         fetch_allowed,
    input logic         cring_room_reg,
    input logic         halted_reg,
    input logic         fatal_reg,
    input logic         head_ready,
    input logic         ctrl_enable,
    input logic [ 15:0] dring_prod,
    input logic [ 15:0] dring_cons,
    input logic [  1:0] slot_open_reg,
    input logic [  1:0] slot_ended_reg,
    input logic         wr_inject,
    input logic         s_xinject_done,
    input logic         s_yinject_done,
    input logic [  1:0] m_xecc_inject,
    input logic [  1:0] m_yecc_inject,
    input logic [ 31:0] timeout,
    input logic [  1:0] watch_expired,
    input logic         m_stop,
    input logic [ 15:0] cring_wr,
    input logic [ 31:0] fatal_tag_reg,
    input logic [  9:0] fatal_status_reg
);

  default clocking cb @(posedge clk);
  endclocking

  // Check that nothing is accepted or offered in reset
  a_reset_quiet :
  assert property (!rst_n |-> !s_apb_pready && !m_dsc_req_valid && !s_dsc_rsp_ready &&
      !m_job_valid && !s_end_ready && !m_rec_valid)
  else $error("mw_cmd_chk %m: port active in reset");

  default disable iff (!rst_n);

  // Check that a done injection is dropped unless software rewrites it
  a_xinject_clear :
  assert property (s_xinject_done && !wr_inject && !fatal_reg |=> m_xecc_inject == 2'b00)
  else $error("mw_cmd_chk %m: x injection kept after done");
  a_yinject_clear :
  assert property (s_yinject_done && !wr_inject && !fatal_reg |=> m_yecc_inject == 2'b00)
  else $error("mw_cmd_chk %m: y injection kept after done");

  // Check handshakes
  a_dsc_req_stable :
  assert property (m_dsc_req_valid && !m_dsc_req_ready |=> m_dsc_req_valid && $stable(
      m_dsc_req_addr
  ))
  else $error("mw_cmd_chk %m: descriptor request changed before ready");
  a_job_stable :
  assert property (m_job_valid && !m_job_ready |=> m_job_valid && $stable(
      m_job_tag
  ) && $stable(
      m_job_id
  ))
  else $error("mw_cmd_chk %m: job changed before ready");
  a_rec_stable :
  assert property (m_rec_valid && !m_rec_ready |=> m_rec_valid && $stable(
      m_rec_addr
  ) && $stable(
      m_rec_data
  ))
  else $error("mw_cmd_chk %m: record changed before ready");

  // Check Q-channel rules
  a_pready_low_accepted :
  assert property (!qaccept_n |-> !s_apb_pready)
  else $error("mw_cmd_chk %m: APB completes while accepted");
  a_no_request_accepted :
  assert property (!qaccept_n |-> !m_dsc_req_valid && !m_job_valid && !m_rec_valid)
  else $error("mw_cmd_chk %m: request issued while accepted");

  // Check that STATUS reads zero outside its fields
  a_status_unused_zero :
  assert property (s_apb_psel && s_apb_penable && s_apb_pready && !s_apb_pwrite &&
      s_apb_paddr[11:2] == `MW_REG_STATUS >> 2 |-> s_apb_prdata[31:16] == 16'h0 && s_apb_prdata[7:3] == 5'h0)
  else $error("mw_cmd_chk %m: STATUS bits outside its fields set");

  // Check job bookkeeping
  a_end_with_job :
  assert property (s_end_valid |-> dp_active_reg)
  else $error("mw_cmd_chk %m: job end without a job in the datapath");
  a_end_id :
  assert property (s_end_valid |-> s_end_id == job_id_reg - 2'd1)
  else $error("mw_cmd_chk %m: job end for job %0d, expected the last one started", s_end_id);
  a_jobs_open_bound :
  assert property (jobs_open_reg <= 2'd2)
  else $error("mw_cmd_chk %m: more than two jobs without a record");
  a_queue_bound :
  assert property (rq_count_reg <= 3'd4)
  else $error("mw_cmd_chk %m: record queue overflow");
  a_fence :
  assert property (m_job_valid && m_job_ready && hold_fence |-> rq_count_reg == 3'd0)
  else $error("mw_cmd_chk %m: FENCE job started with records pending");
  a_one_in_datapath :
  assert property (m_job_valid |-> !dp_active_reg)
  else $error("mw_cmd_chk %m: job offered while one is in the datapath");

  // Check ring rules
  a_fetch_rules :
  assert property (fetch_allowed |-> cring_room_reg && !halted_reg && !fatal_reg && ctrl_enable &&
      dring_prod != dring_cons)
  else $error("mw_cmd_chk %m: fetch started against the ring rules");
  a_no_record_fatal :
  assert property (fatal_reg |-> !head_ready)
  else $error("mw_cmd_chk %m: record issued after a fatal stop");
  a_one_record_write :
  assert property (m_rec_valid |-> !rec_wait_reg)
  else $error("mw_cmd_chk %m: second record write before the response");
  a_b_expected :
  assert property (s_rec_bvalid |-> rec_wait_reg)
  else $error("mw_cmd_chk %m: record response without a record write");

  // Check the transfer watches and the fatal stop
  a_watch_enabled :
  assert property (|watch_expired |-> timeout != 32'd0)
  else $error("mw_cmd_chk %m: watch expired with TIMEOUT at 0");
  a_watch_stops :
  assert property (|watch_expired |=> fatal_reg)
  else $error("mw_cmd_chk %m: expired watch left the engine running");
  a_fatal_kept :
  assert property (fatal_reg |=> fatal_reg)
  else $error("mw_cmd_chk %m: fatal stop cleared without reset");
  a_stop_is_fatal :
  assert property (m_stop == fatal_reg)
  else $error("mw_cmd_chk %m: stop differs from the fatal stop");
  a_fatal_frozen :
  assert property (fatal_reg |=> $stable(halted_reg) && $stable(fatal_tag_reg) && $stable(fatal_status_reg))
  else $error("mw_cmd_chk %m: register changed after a fatal stop");

  // Allow a ring size write to restart that ring's indices after the stop
  wire apb_write = s_apb_psel && s_apb_penable && s_apb_pwrite && s_apb_pready;
  wire dring_size_write = apb_write && s_apb_paddr[11:2] == `MW_REG_DRING_SIZE >> 2;
  wire cring_size_write = apb_write && s_apb_paddr[11:2] == `MW_REG_CRING_SIZE >> 2;
  a_fatal_dring_frozen :
  assert property (fatal_reg && !dring_size_write |=> $stable(dring_cons))
  else $error("mw_cmd_chk %m: DRING_CONS changed after a fatal stop without a DRING_SIZE write");
  a_fatal_cring_frozen :
  assert property (fatal_reg && !cring_size_write |=> $stable(cring_wr))
  else $error("mw_cmd_chk %m: CRING_WR changed after a fatal stop without a CRING_SIZE write");
  a_fatal_no_job :
  assert property (fatal_reg |-> !m_job_valid && !m_rec_valid && !fetch_allowed)
  else $error("mw_cmd_chk %m: work offered after a fatal stop");

  c_desc_expired :
  cover property (watch_expired[0]);
  c_write_expired :
  cover property (watch_expired[1]);
  c_fence_job :
  cover property (m_job_valid && m_job_ready && hold_fence);
  c_halt :
  cover property ($rose(halted_reg));
  c_two_open :
  cover property (jobs_open_reg == 2'd2);

  // A write slot can only have ended while it is open
  a_slot_ended_open :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_ended_reg & ~slot_open_reg) == 2'b00)
  else $error("mw_cmd_chk %m: slot ended while not open");

endmodule

bind mw_cmd mw_cmd_chk u_mw_cmd_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_apb_psel     (s_apb_psel),
    .s_apb_penable  (s_apb_penable),
    .s_apb_pwrite   (s_apb_pwrite),
    .s_apb_paddr    (s_apb_paddr),
    .s_apb_prdata   (s_apb_prdata),
    .s_apb_pready   (s_apb_pready),
    .qaccept_n      (qaccept_n),
    .m_dsc_req_valid(m_dsc_req_valid),
    .m_dsc_req_ready(m_dsc_req_ready),
    .m_dsc_req_addr (m_dsc_req_addr),
    .s_dsc_rsp_ready(s_dsc_rsp_ready),
    .m_job_valid    (m_job_valid),
    .m_job_ready    (m_job_ready),
    .m_job_tag      (m_job_tag),
    .m_job_id       (m_job_id),
    .s_end_valid    (s_end_valid),
    .s_end_ready    (s_end_ready),
    .s_end_id       (s_end_id),
    .job_id_reg     (job_id_reg),
    .m_rec_valid    (m_rec_valid),
    .m_rec_ready    (m_rec_ready),
    .m_rec_addr     (m_rec_addr),
    .m_rec_data     (m_rec_data),
    .rec_wait_reg   (rec_wait_reg),
    .s_rec_bvalid   (s_rec_bvalid),
    .dp_active_reg  (dp_active_reg),
    .jobs_open_reg  (jobs_open_reg),
    .rq_count_reg   (rq_count_reg),
    .hold_fence     (hold_fence),
    .fetch_allowed  (fetch_allowed),
    .cring_room_reg (cring_room_reg),
    .halted_reg     (halted_reg),
    .fatal_reg      (fatal_reg),
    .head_ready     (head_ready),
    .ctrl_enable    (ctrl_enable),
    .dring_prod     (dring_prod),
    .dring_cons     (dring_cons),
    .slot_open_reg  (slot_open_reg),
    .slot_ended_reg (slot_ended_reg),
    .wr_inject      (u_regs.wr_inject),
    .s_xinject_done (s_xinject_done),
    .s_yinject_done (s_yinject_done),
    .m_xecc_inject  (m_xecc_inject),
    .m_yecc_inject  (m_yecc_inject),
    .timeout        (timeout),
    .watch_expired  (watch_expired),
    .m_stop         (m_stop),
    .cring_wr       (cring_wr),
    .fatal_tag_reg  (u_regs.fatal_tag_reg),
    .fatal_status_reg(u_regs.fatal_status_reg)
);

// Counter checker

module mw_cmd_cnt_chk #(
    parameter LANES    = 16,
    parameter RD_PORTS = 8
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      read_en,
    input logic [              11:0] offset,
    input logic                      clear,
    input logic                      hold,
    input logic                      lane_sel_ok,
    input logic [         LANES-1:0] lane_busy,
    input logic [    LANES*`MW_CNT_W-1:0] lane_nnz,
    input logic [    LANES*`MW_CNT_W-1:0] lane_x,
    input logic [    LANES*`MW_CNT_W-1:0] lane_stream,
    input logic [    LANES*`MW_CNT_W-1:0] lane_y,
    input logic [              31:0] jobs_reg,
    input logic [              63:0] nnz_reg,
    input logic [              63:0] busy_reg,
    input logic [              63:0] rd_bytes,
    input logic [              63:0] wr_bytes,
    input logic [    `MW_CNT_W-1:0] corr_count_reg,
    input logic [    `MW_CNT_W-1:0] uncorr_count_reg,
    input logic [              31:0] nnz_high_reg,
    input logic [              31:0] busy_high_reg,
    input logic [              31:0] rd_high_reg,
    input logic [              31:0] wr_high_reg,
    input logic [    `MW_CNT_W-1:0] view_nnz_reg,
    input logic [    `MW_CNT_W-1:0] view_x_reg,
    input logic [    `MW_CNT_W-1:0] view_stream_reg,
    input logic [    `MW_CNT_W-1:0] view_y_reg,
    input logic [    `MW_CNT_W-1:0] view_busy_reg
);

  localparam CW = `MW_CNT_W;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Check that a clear empties every counter and latch
  a_clear_all :
  assert property (clear |=> jobs_reg == '0 && nnz_reg == '0 && busy_reg == '0 &&
      rd_bytes == '0 && wr_bytes == '0 && corr_count_reg == '0 && uncorr_count_reg == '0 &&
      nnz_high_reg == '0 && busy_high_reg == '0 && rd_high_reg == '0 && wr_high_reg == '0 &&
      lane_nnz == '0 && lane_x == '0 && lane_stream == '0 && lane_y == '0)
  else $error("mw_cmd_cnt_chk %m: counter left after a clear");

  // Keep last cycle's values
  logic [63:0] nnz_before;
  logic [63:0] busy_before;
  logic [63:0] rd_before;
  logic [63:0] wr_before;
  logic [11:0] read_before;
  logic counted_before;

  always_ff @(posedge clk) begin
    nnz_before     <= nnz_reg;
    busy_before    <= busy_reg;
    rd_before      <= rd_bytes;
    wr_before      <= wr_bytes;
    read_before    <= read_en ? offset : 12'hFFF;
    counted_before <= rst_n && !clear && !hold;
  end

  // Check that a hold keeps every count
  a_hold_all :
  assert property (hold && !clear |=> $stable(jobs_reg) && $stable(nnz_reg) && $stable(busy_reg) &&
      $stable(rd_bytes) && $stable(wr_bytes) && $stable(corr_count_reg) &&
      $stable(uncorr_count_reg) && $stable(lane_nnz) && $stable(lane_x) && $stable(lane_stream) &&
      $stable(lane_y))
  else $error("mw_cmd_cnt_chk %m: counter moved during a hold");

  // Check that a low-half read latches the high half of the same cycle
  a_latch_nnz :
  assert property (counted_before && read_before == `MW_REG_CNT_NNZ_LO |->
      nnz_high_reg == nnz_before[63:32])
  else $error("mw_cmd_cnt_chk %m: CNT_NNZ high half not latched");
  a_latch_busy :
  assert property (counted_before && read_before == `MW_REG_CNT_BUSY_LO |->
      busy_high_reg == busy_before[63:32])
  else $error("mw_cmd_cnt_chk %m: CNT_BUSY high half not latched");
  a_latch_rd :
  assert property (counted_before && read_before == `MW_REG_CNT_RD_BYTES_LO |->
      rd_high_reg == rd_before[63:32])
  else $error("mw_cmd_cnt_chk %m: CNT_RD_BYTES high half not latched");
  a_latch_wr :
  assert property (counted_before && read_before == `MW_REG_CNT_WR_BYTES_LO |->
      wr_high_reg == wr_before[63:32])
  else $error("mw_cmd_cnt_chk %m: CNT_WR_BYTES high half not latched");

  // Check that a byte count only moves in whole beats
  a_rd_step :
  assert property (counted_before |-> (rd_bytes - rd_before) <= 64'(32 * RD_PORTS) &&
      rd_bytes[4:0] == 5'd0)
  else $error("mw_cmd_cnt_chk %m: CNT_RD_BYTES moved by more than one beat per port");
  a_wr_step :
  assert property (counted_before |-> (wr_bytes - wr_before) <= 64'd32 && wr_bytes[4:0] == 5'd0)
  else $error("mw_cmd_cnt_chk %m: CNT_WR_BYTES moved by more than one beat");

  // Check that a lane number at or above LANES reads zero
  a_sel_range :
  assert property (!lane_sel_ok |=> view_nnz_reg == '0 && view_x_reg == '0 &&
      view_stream_reg == '0 && view_y_reg == '0 && view_busy_reg == '0)
  else $error("mw_cmd_cnt_chk %m: lane counters of a missing lane read nonzero");

  // Check that every busy cycle of a lane adds one to exactly one class
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [CW-1:0] total = lane_nnz[lane*CW+:CW] + lane_x[lane*CW+:CW] +
          lane_stream[lane*CW+:CW] + lane_y[lane*CW+:CW];
      logic [CW-1:0] total_before;
      logic lane_busy_before;

      always_ff @(posedge clk) begin
        total_before     <= total;
        lane_busy_before <= lane_busy[lane];
      end

      a_one_class :
      assert property (counted_before |-> total == total_before + CW'(lane_busy_before))
      else
        $error(
            "mw_cmd_cnt_chk %m: lane %0d total %0d after %0d with busy %0d", lane, total, total_before,
            lane_busy_before
        );
    end
  endgenerate

  c_clear :
  cover property (clear);
  c_latch :
  cover property (read_en && offset == `MW_REG_CNT_RD_BYTES_LO);

endmodule

bind mw_cmd_cnt mw_cmd_cnt_chk #(
    .LANES   (LANES),
    .RD_PORTS(RD_PORTS)
) u_mw_cmd_cnt_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .read_en         (read_en),
    .offset          (offset),
    .clear           (clear),
    .hold            (hold),
    .lane_sel_ok     (lane_sel_ok),
    .lane_busy       (lane_busy),
    .lane_nnz        (lane_nnz),
    .lane_x          (lane_x),
    .lane_stream     (lane_stream),
    .lane_y          (lane_y),
    .jobs_reg        (jobs_reg),
    .nnz_reg         (nnz_reg),
    .busy_reg        (busy_reg),
    .rd_bytes        (rd_bytes),
    .wr_bytes        (wr_bytes),
    .corr_count_reg  (corr_count_reg),
    .uncorr_count_reg(uncorr_count_reg),
    .nnz_high_reg    (nnz_high_reg),
    .busy_high_reg   (busy_high_reg),
    .rd_high_reg     (rd_high_reg),
    .wr_high_reg     (wr_high_reg),
    .view_nnz_reg    (view_nnz_reg),
    .view_x_reg      (view_x_reg),
    .view_stream_reg (view_stream_reg),
    .view_y_reg      (view_y_reg),
    .view_busy_reg   (view_busy_reg)
);

// Descriptor fetch checker

module mw_cmd_dsc_chk (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      m_dsc_req_valid,
    input logic                      m_dsc_req_ready,
    input logic [`MW_AXI_ADDR_W-1:0] m_dsc_req_addr,
    input logic                      s_dsc_rsp_valid,
    input logic                      s_dsc_rsp_ready,
    input logic                      s_dsc_rsp_last,
    input logic                      hold_valid,
    input logic [  `MW_STATUS_W-1:0] hold_status,
    input logic [  `MW_DETAIL_W-1:0] hold_detail
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Count the beats of the read in flight
  logic [               2:0] beats;
  logic                      ended_short;
  logic [`MW_AXI_ADDR_W-1:0] read_addr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats       <= 3'd0;
      ended_short <= 1'b0;
    end else if (m_dsc_req_valid && m_dsc_req_ready) begin
      beats       <= 3'd0;
      ended_short <= 1'b0;
      read_addr   <= m_dsc_req_addr;
    end else if (s_dsc_rsp_valid && s_dsc_rsp_ready) begin
      beats <= beats + 3'd1;
      if (s_dsc_rsp_last && beats != 3'd3) ended_short <= 1'b1;
    end
  end

  // Check that a read ended before its fourth beat holds a read error
  a_short_read_error :
  assert property (hold_valid && ended_short |-> hold_status == `MW_ST_READ_ERROR &&
      hold_detail == {{(`MW_DETAIL_W - `MW_AXI_ADDR_W) {1'b0}}, read_addr})
  else $error("mw_cmd_dsc_chk %m: descriptor read ended after %0d beats without a read error",
                beats);

  c_short_read :
  cover property (hold_valid && ended_short);

endmodule

bind mw_cmd_dsc mw_cmd_dsc_chk u_mw_cmd_dsc_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .m_dsc_req_valid(m_dsc_req_valid),
    .m_dsc_req_ready(m_dsc_req_ready),
    .m_dsc_req_addr (m_dsc_req_addr),
    .s_dsc_rsp_valid(s_dsc_rsp_valid),
    .s_dsc_rsp_ready(s_dsc_rsp_ready),
    .s_dsc_rsp_last (s_dsc_rsp_last),
    .hold_valid     (hold_valid),
    .hold_status    (hold_status),
    .hold_detail    (hold_detail)
);

// Fatal stop checker at the ports

module mw_stop_chk #(
    parameter RD_PORTS = 8
) (
    input logic                clk,
    input logic                rst_n,
    input logic                stop,
    input logic [RD_PORTS-1:0] m_axi_rd_arvalid,
    input logic                m_axi_wr_awvalid,
    input logic                m_axi_wr_bready
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Check that no address rises after the stop
  a_no_read_after_stop :
  assert property (stop |=> (m_axi_rd_arvalid & ~$past(m_axi_rd_arvalid)) == '0)
  else $error("mw_stop_chk %m: read address issued after a fatal stop");
  a_no_write_after_stop :
  assert property (stop |=> !$rose(m_axi_wr_awvalid))
  else $error("mw_stop_chk %m: write address issued after a fatal stop");

  // Check that responses are still taken
  a_bready_after_stop :
  assert property (stop |-> m_axi_wr_bready)
  else $error("mw_stop_chk %m: bready low after a fatal stop");

endmodule

bind mw_spmv_top mw_stop_chk #(
    .RD_PORTS(RD_PORTS)
) u_mw_stop_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .stop            (stop),
    .m_axi_rd_arvalid(m_axi_rd_arvalid),
    .m_axi_wr_awvalid(m_axi_wr_awvalid),
    .m_axi_wr_bready (m_axi_wr_bready)
);
