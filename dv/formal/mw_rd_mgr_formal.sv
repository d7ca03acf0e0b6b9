// AXI read channel proof of the read manager

`include "mw_defs.vh"

module mw_rd_mgr_formal #(
    parameter int CLIENTS     = 3,
    parameter int OUTSTANDING = 32
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic [               CLIENTS-1:0] s_req_valid,
    input logic [CLIENTS*`MW_AXI_ADDR_W-1:0] s_req_addr,
    input logic [             CLIENTS*4-1:0] s_req_beats,
    input logic [               CLIENTS-1:0] s_req_first,
    input logic                              m_axi_rd_arready,
    input logic                              m_axi_rd_rvalid,
    input logic [        `MW_AXI_DATA_W-1:0] m_axi_rd_rdata,
    input logic [                       1:0] m_axi_rd_rresp,
    input logic                              m_axi_rd_rlast,
    input logic [                      31:0] axi_attr
);

  localparam int AR_W = `MW_AXI_ADDR_W + `MW_AXI_LEN_W + 3 + 2 + `MW_AXI_ID_W + 4 + 3 + 1 + 4;

  logic [        CLIENTS-1:0] s_req_ready;
  logic                       arvalid;
  logic [ `MW_AXI_ADDR_W-1:0] araddr;
  logic [  `MW_AXI_LEN_W-1:0] arlen;
  logic [                2:0] arsize;
  logic [                1:0] arburst;
  logic [   `MW_AXI_ID_W-1:0] arid;
  logic [                3:0] arcache;
  logic [                2:0] arprot;
  logic                       arlock;
  logic [                3:0] arqos;
  logic                       rready;
  logic                       rsp_valid;
  logic [$clog2(CLIENTS)-1:0] rsp_client;
  logic [ `MW_AXI_ADDR_W-1:0] rsp_addr;
  logic [ `MW_AXI_DATA_W-1:0] rsp_data;
  logic                       rsp_err;
  logic                       rsp_last;
  logic                       idle;

  mw_rd_mgr #(
      .CLIENTS    (CLIENTS),
      .PRIO_COUNT (1),
      .OUTSTANDING(OUTSTANDING)
  ) u_rd_mgr (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_req_valid     (s_req_valid),
      .s_req_ready     (s_req_ready),
      .s_req_addr      (s_req_addr),
      .s_req_beats     (s_req_beats),
      .s_req_first     (s_req_first),
      .m_axi_rd_arvalid(arvalid),
      .m_axi_rd_arready(m_axi_rd_arready),
      .m_axi_rd_araddr (araddr),
      .m_axi_rd_arlen  (arlen),
      .m_axi_rd_arsize (arsize),
      .m_axi_rd_arburst(arburst),
      .m_axi_rd_arid   (arid),
      .m_axi_rd_arcache(arcache),
      .m_axi_rd_arprot (arprot),
      .m_axi_rd_arlock (arlock),
      .m_axi_rd_arqos  (arqos),
      .m_axi_rd_rvalid (m_axi_rd_rvalid),
      .m_axi_rd_rready (rready),
      .m_axi_rd_rdata  (m_axi_rd_rdata),
      .m_axi_rd_rresp  (m_axi_rd_rresp),
      .m_axi_rd_rlast  (m_axi_rd_rlast),
      .m_rsp_valid     (rsp_valid),
      .m_rsp_client    (rsp_client),
      .m_rsp_addr      (rsp_addr),
      .m_rsp_data      (rsp_data),
      .m_rsp_err       (rsp_err),
      .m_rsp_last      (rsp_last),
      .axi_attr        (axi_attr),
      .idle            (idle)
  );

  logic [AR_W-1:0] ar_payload;

  assign ar_payload = {araddr, arlen, arsize, arburst, arid, arcache, arprot, arlock, arqos};

  // Start in reset
  logic initial_cycle = 1'b1;

  always_ff @(posedge clk) initial_cycle <= 1'b0;

  // Count the bursts between AR and the last R beat
  logic [7:0] outstanding;
  logic       ar_fire;
  logic       r_done;

  assign ar_fire = arvalid && m_axi_rd_arready;
  assign r_done  = m_axi_rd_rvalid && rready && m_axi_rd_rlast;

  always_ff @(posedge clk) begin
    if (!rst_n) outstanding <= '0;
    else outstanding <= outstanding + 8'(ar_fire) - 8'(r_done);
  end

  // Send read data only for bursts that are outstanding
  always_comb begin
    if (initial_cycle) assume (!rst_n);
    if (rst_n) assume (!m_axi_rd_rvalid || outstanding != '0);
  end

  // Remember a stalled address
  logic            stalled;
  logic [AR_W-1:0] stalled_payload;

  always_ff @(posedge clk) begin
    if (!rst_n) stalled <= 1'b0;
    else stalled <= arvalid && !m_axi_rd_arready;
    stalled_payload <= ar_payload;
  end

  // Check the AXI rules and the outstanding limit
  always_comb begin
    if (!rst_n) begin
      a_reset_quiet : assert (!arvalid && !rready);
    end
    if (rst_n) begin
      a_ar_held : assert (!stalled || (arvalid && ar_payload == stalled_payload));
      a_r_ready : assert (rready);
      a_limit : assert (32'(outstanding) <= OUTSTANDING);
      a_issue_room : assert (!ar_fire || 32'(outstanding) < OUTSTANDING);
      // State the tracking count as an invariant, so the solver need not find it
      a_tracked :
      assert (32'(u_rd_mgr.u_track.cnt) == 32'(outstanding) + 32'(u_rd_mgr.ar_valid_reg) +
          32'(u_rd_mgr.r_valid_reg && u_rd_mgr.r_last_reg));
      a_grant :
      assert ((s_req_ready & (s_req_ready - 1'b1)) == '0 && (s_req_ready & ~s_req_valid) == '0);
    end
  end

endmodule
