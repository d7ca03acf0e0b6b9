// AXI write channel proof of the write manager

module mw_wr_mgr_formal #(
    parameter int MAX_OUT = 32
) (
    input logic         clk,
    input logic         rst_n,
    input logic         m_axi_wr_awready,
    input logic         m_axi_wr_wready,
    input logic         m_axi_wr_bvalid,
    input logic [  1:0] m_axi_wr_bresp,
    input logic [  3:0] m_axi_wr_bid,
    input logic         s_wb_valid,
    input logic [ 47:0] s_wb_addr,
    input logic [  2:0] s_wb_len,
    input logic         s_wb_last_of_job,
    input logic         s_wbd_valid,
    input logic [255:0] s_wbd_data,
    input logic [ 31:0] s_wbd_strb,
    input logic         s_wbd_last,
    input logic         s_rec_valid,
    input logic [ 47:0] s_rec_addr,
    input logic [255:0] s_rec_data,
    input logic [  1:0] wr_clear,
    input logic [  1:0] job_id,
    input logic [ 31:0] axi_attr,
    input logic         stop
);

  localparam int AW_W = 48 + 8 + 3 + 2 + 4 + 4 + 3 + 1 + 4;
  localparam int W_W = 256 + 32 + 1;

  logic         awvalid;
  logic [ 47:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic [  3:0] awid;
  logic [  3:0] awcache;
  logic [  2:0] awprot;
  logic         awlock;
  logic [  3:0] awqos;
  logic         wvalid;
  logic [255:0] wdata;
  logic [ 31:0] wstrb;
  logic         wlast;
  logic         bready;
  logic         s_wb_ready;
  logic         s_wbd_ready;
  logic         s_rec_ready;
  logic         rec_bvalid;
  logic         rec_berr;
  logic [  1:0] wr_busy;
  logic [  1:0] wr_error;
  logic [ 95:0] wr_err_addr;
  logic         idle;
  logic         head_record;
  logic         head_slot;

  mw_wr_mgr #(
      .MAX_OUT(MAX_OUT)
  ) u_wr_mgr (
      .clk             (clk),
      .rst_n           (rst_n),
      .m_axi_wr_awvalid(awvalid),
      .m_axi_wr_awready(m_axi_wr_awready),
      .m_axi_wr_awaddr (awaddr),
      .m_axi_wr_awlen  (awlen),
      .m_axi_wr_awsize (awsize),
      .m_axi_wr_awburst(awburst),
      .m_axi_wr_awid   (awid),
      .m_axi_wr_awcache(awcache),
      .m_axi_wr_awprot (awprot),
      .m_axi_wr_awlock (awlock),
      .m_axi_wr_awqos  (awqos),
      .m_axi_wr_wvalid (wvalid),
      .m_axi_wr_wready (m_axi_wr_wready),
      .m_axi_wr_wdata  (wdata),
      .m_axi_wr_wstrb  (wstrb),
      .m_axi_wr_wlast  (wlast),
      .m_axi_wr_bvalid (m_axi_wr_bvalid),
      .m_axi_wr_bready (bready),
      .m_axi_wr_bresp  (m_axi_wr_bresp),
      .m_axi_wr_bid    (m_axi_wr_bid),
      .s_wb_valid      (s_wb_valid),
      .s_wb_ready      (s_wb_ready),
      .s_wb_addr       (s_wb_addr),
      .s_wb_len        (s_wb_len),
      .s_wb_last_of_job(s_wb_last_of_job),
      .s_wbd_valid     (s_wbd_valid),
      .s_wbd_ready     (s_wbd_ready),
      .s_wbd_data      (s_wbd_data),
      .s_wbd_strb      (s_wbd_strb),
      .s_wbd_last      (s_wbd_last),
      .s_rec_valid     (s_rec_valid),
      .s_rec_ready     (s_rec_ready),
      .s_rec_addr      (s_rec_addr),
      .s_rec_data      (s_rec_data),
      .m_rec_bvalid    (rec_bvalid),
      .m_rec_berr      (rec_berr),
      .wr_busy         (wr_busy),
      .wr_error        (wr_error),
      .wr_err_addr     (wr_err_addr),
      .wr_clear        (wr_clear),
      .head_record     (head_record),
      .head_slot       (head_slot),
      .job_id          (job_id),
      .axi_attr        (axi_attr),
      .stop            (stop),
      .idle            (idle)
  );

  logic [AW_W-1:0] aw_payload;
  logic [ W_W-1:0] w_payload;

  assign aw_payload = {awaddr, awlen, awsize, awburst, awid, awcache, awprot, awlock, awqos};
  assign w_payload  = {wdata, wstrb, wlast};

  // Start in reset
  logic initial_cycle = 1'b1;
  logic past_rst_n;

  always_ff @(posedge clk) begin
    initial_cycle <= 1'b0;
    past_rst_n    <= rst_n;
  end

  // Count the writes whose address, and whose last beat, have no response
  logic [7:0] outstanding;
  logic [7:0] beats_done;
  logic       aw_fire;
  logic       wlast_fire;
  logic       b_fire;

  assign aw_fire    = awvalid && m_axi_wr_awready;
  assign wlast_fire = wvalid && m_axi_wr_wready && wlast;
  assign b_fire     = m_axi_wr_bvalid && bready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
      beats_done  <= '0;
    end else begin
      outstanding <= outstanding + 8'(aw_fire) - 8'(b_fire);
      beats_done  <= beats_done + 8'(wlast_fire) - 8'(b_fire);
    end
  end

  // Respond only to a write whose address and last beat were taken
  always_comb begin
    if (initial_cycle) assume (!rst_n);
    if (rst_n) assume (!m_axi_wr_bvalid || (outstanding != '0 && beats_done != '0));
  end

  // Remember stalled channels
  logic            aw_stalled;
  logic            w_stalled;
  logic [AW_W-1:0] aw_stalled_payload;
  logic [ W_W-1:0] w_stalled_payload;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_stalled <= 1'b0;
      w_stalled  <= 1'b0;
    end else begin
      aw_stalled <= awvalid && !m_axi_wr_awready;
      w_stalled  <= wvalid && !m_axi_wr_wready;
    end
    aw_stalled_payload <= aw_payload;
    w_stalled_payload  <= w_payload;
  end

  // Check the AXI rules and the outstanding limit
  always_comb begin
    if (!rst_n) begin
      a_reset_quiet : assert (!awvalid && !wvalid && !bready);
    end
    if (rst_n) begin
      a_aw_held : assert (!aw_stalled || (awvalid && aw_payload == aw_stalled_payload));
      a_w_held : assert (!w_stalled || (wvalid && w_payload == w_stalled_payload));
      a_b_ready : assert (!past_rst_n || bready);
      // State the tracking count as an invariant, so the solver need not find it
      a_tracked : assert (32'(u_wr_mgr.trk_count) == 32'(outstanding) + 32'(u_wr_mgr.aw_valid_q));
      a_limit : assert (32'(outstanding) <= MAX_OUT);
      a_issue_room : assert (!aw_fire || 32'(outstanding) < MAX_OUT);
    end
  end

endmodule
