// Mweru-SpMV read manager checker

module mw_rd_mgr_chk #(
    parameter int CLIENTS = 10
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 arvalid,
    input logic                 arready,
    input logic [         47:0] araddr,
    input logic [          7:0] arlen,
    input logic                 rvalid,
    input logic                 rready,
    input logic [  CLIENTS-1:0] req_valid,
    input logic [  CLIENTS-1:0] req_ready,
    input logic [CLIENTS*4-1:0] req_beats,
    input logic                 ar_load,
    input logic                 track_ready,
    input logic                 track_valid,
    input logic                 r_valid_reg
);

  // AR channel
  ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      araddr
  ) && $stable(
      arlen
  ));

  ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    arvalid |-> araddr[4:0] == 5'd0 && arlen < 8'd8 && ({1'b0, araddr[7:5]} + arlen[3:0]) < 4'd8);

  ar_reset :
  assert property (@(posedge clk) !rst_n |-> !arvalid);

  // R channel
  r_ready_level :
  assert property (@(posedge clk) rready == rst_n);

  r_tracked :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && rready |-> track_valid);

  r_reg_tracked :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid_reg |-> track_valid);

  // Grants and outstanding limit
  grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(req_ready));

  grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (req_ready & ~req_valid) == '0);

  load_has_slot :
  assert property (@(posedge clk) disable iff (!rst_n) ar_load |-> track_ready);

  for (genvar i = 0; i < CLIENTS; i++) begin : g_client
    req_size :
    assert property (@(posedge clk) disable iff (!rst_n)
      req_valid[i] |-> req_beats[i*4+:4] >= 4'd1 && req_beats[i*4+:4] <= 4'd8);
  end

  cover_full :
  cover property (@(posedge clk) disable iff (!rst_n) !track_ready);

endmodule

bind mw_rd_mgr mw_rd_mgr_chk #(
    .CLIENTS(CLIENTS)
) u_mw_rd_mgr_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .arvalid    (m_axi_rd_arvalid),
    .arready    (m_axi_rd_arready),
    .araddr     (m_axi_rd_araddr),
    .arlen      (m_axi_rd_arlen),
    .rvalid     (m_axi_rd_rvalid),
    .rready     (m_axi_rd_rready),
    .req_valid  (s_req_valid),
    .req_ready  (s_req_ready),
    .req_beats  (s_req_beats),
    .ar_load    (ar_load),
    .track_ready(track_ready),
    .track_valid(track_valid),
    .r_valid_reg(r_valid_reg)
);
