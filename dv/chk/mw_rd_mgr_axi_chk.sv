// Read manager AXI checker

module mw_rd_mgr_axi_chk #(
    parameter int OUTSTANDING = 32
) (
    input logic        clk,
    input logic        rst_n,
    input logic        arvalid,
    input logic        arready,
    input logic [47:0] araddr,
    input logic [ 7:0] arlen,
    input logic [ 2:0] arsize,
    input logic [ 1:0] arburst,
    input logic [ 3:0] arid,
    input logic [ 3:0] arcache,
    input logic [ 2:0] arprot,
    input logic        arlock,
    input logic [ 3:0] arqos,
    input logic        rvalid,
    input logic        rready,
    input logic        rlast,
    input logic [31:0] axi_attr
);

  // Count the bursts between AR and the last R beat
  int unsigned outstanding;

  always_ff @(posedge clk) begin
    if (!rst_n) outstanding <= 0;
    else outstanding <= outstanding + 32'(arvalid && arready) - 32'(rvalid && rready && rlast);
  end

  // Follow the memory's beats against the burst lengths. RREADY falls after a
  // beat with RLAST ahead of its length, for as many cycles as beats were
  // missing, and stays high for every other beat.
  int unsigned lengths[$];
  int unsigned memory_beat;
  int unsigned hold_left;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lengths.delete();
      memory_beat <= 0;
      hold_left   <= 0;
    end else begin
      if (hold_left != 0) hold_left <= hold_left - 1;
      if (rvalid && rready && lengths.size() != 0) begin
        if (rlast && memory_beat < lengths[0]) hold_left <= lengths[0] - memory_beat;
        if (rlast) begin
          void'(lengths.pop_front());
          memory_beat <= 0;
        end else begin
          memory_beat <= memory_beat + 1;
        end
      end
      if (arvalid && arready) lengths.push_back(int'(arlen));
    end
  end

  // Keep axi_attr of the cycle before, and whether an AR was left waiting
  logic [31:0] attr_q;
  logic ar_pend_q;

  always_ff @(posedge clk) begin
    attr_q <= axi_attr;
    if (!rst_n) ar_pend_q <= 1'b0;
    else ar_pend_q <= arvalid && !arready;
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Check that the memory returns data only for bursts it was given
  a_r_expected :
  assert property (rvalid |-> outstanding != 0)
  else $error("mw_rd_mgr_axi_chk %m: read data with no burst outstanding");

  // Check the address handshake and the outstanding limit
  a_ar_held :
  assert property (arvalid && !arready |=> arvalid && $stable(
      {araddr, arlen, arsize, arburst, arid, arcache, arprot, arlock, arqos}
  ))
  else $error("mw_rd_mgr_axi_chk %m: AR dropped or changed before ARREADY");
  a_limit :
  assert property (outstanding <= OUTSTANDING)
  else $error("mw_rd_mgr_axi_chk %m: %0d bursts outstanding", outstanding);
  a_issue_room :
  assert property (arvalid && arready |-> outstanding < OUTSTANDING)
  else $error("mw_rd_mgr_axi_chk %m: burst issued with %0d outstanding", outstanding);

  // Check each new AR against axi_attr of the cycle before it appears, in which the burst was loaded
  a_attr :
  assert property (arvalid && !ar_pend_q |->
      arcache == attr_q[3:0] && arprot == attr_q[10:8] && arqos == attr_q[19:16])
  else
    $error(
        "mw_rd_mgr_axi_chk %m: AR attributes %h %h %h differ from axi_attr %h of the cycle before",
        arcache,
        arprot,
        arqos,
        attr_q
    );

  // Check that RREADY falls only to make the beats of a burst ended early
  a_r_ready :
  assert property (rready == (hold_left == 0))
  else $error("mw_rd_mgr_axi_chk %m: RREADY %0d with %0d beats to make", rready, hold_left);

  c_full :
  cover property (outstanding == OUTSTANDING);
  c_early :
  cover property (hold_left != 0);

endmodule

bind mw_rd_mgr mw_rd_mgr_axi_chk #(
    .OUTSTANDING(OUTSTANDING)
) u_mw_rd_mgr_axi_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .arvalid (m_axi_rd_arvalid),
    .arready (m_axi_rd_arready),
    .araddr  (m_axi_rd_araddr),
    .arlen   (m_axi_rd_arlen),
    .arsize  (m_axi_rd_arsize),
    .arburst (m_axi_rd_arburst),
    .arid    (m_axi_rd_arid),
    .arcache (m_axi_rd_arcache),
    .arprot  (m_axi_rd_arprot),
    .arlock  (m_axi_rd_arlock),
    .arqos   (m_axi_rd_arqos),
    .rvalid  (m_axi_rd_rvalid),
    .rready  (m_axi_rd_rready),
    .rlast   (m_axi_rd_rlast),
    .axi_attr(axi_attr)
);
