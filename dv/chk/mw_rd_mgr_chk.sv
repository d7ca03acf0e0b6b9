// Mweru-SpMV read manager checker

module mw_rd_mgr_chk #(
    parameter int CLIENTS = 10
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       arvalid,
    input logic                       arready,
    input logic [               47:0] araddr,
    input logic [                7:0] arlen,
    input logic                       rvalid,
    input logic                       rready,
    input logic [              255:0] rdata,
    input logic [                1:0] rresp,
    input logic                       rlast,
    input logic [        CLIENTS-1:0] req_valid,
    input logic [        CLIENTS-1:0] req_ready,
    input logic [     CLIENTS*48-1:0] req_addr,
    input logic [      CLIENTS*4-1:0] req_beats,
    input logic                       ar_load,
    input logic                       track_ready,
    input logic                       track_valid,
    input logic                       rsp_valid,
    input logic [$clog2(CLIENTS)-1:0] rsp_client,
    input logic [               47:0] rsp_addr,
    input logic [              255:0] rsp_data,
    input logic                       rsp_err,
    input logic                       rsp_last
);

  localparam int CW = $clog2(CLIENTS);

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
  r_ready_reset :
  assert property (@(posedge clk) !rst_n |-> !rready);

  // RREADY is low only while the manager makes the error beats of a burst ended early
  r_ready_fill :
  assert property (@(posedge clk) disable iff (!rst_n) !rready |-> rsp_valid && rsp_err && !rsp_last);

  rsp_tracked :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> track_valid);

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

  // Model the beats each client must see. A burst is framed by its length:
  // a beat with RLAST before the length is an error and the missing beats
  // follow as zero error beats, and the beat at the length without RLAST is
  // an error and ends the burst, and the memory's beats after it are dropped.
  typedef struct packed {
    logic [CW-1:0] client;
    logic [47:0]   addr;
    logic [2:0]    len;
  } burst_t;

  typedef struct packed {
    logic [CW-1:0]  client;
    logic [47:0]    addr;
    logic           err;
    logic           last;
    logic [255:0]   data;
  } beat_t;

  burst_t bursts[$];
  beat_t expected[$];
  int unsigned memory_beat;
  logic [CW-1:0] grant;

  always_comb begin
    grant = '0;
    for (int c = 0; c < CLIENTS; c++) if (req_ready[c]) grant = CW'(c);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bursts.delete();
      expected.delete();
      memory_beat <= 0;
    end else begin
      // Compare every client beat with the model
      if (rsp_valid) begin
        if (expected.size() == 0) begin
          $error("mw_rd_mgr_chk %m: client beat that no memory beat gave");
        end else begin
          beat_t want;
          want = expected.pop_front();
          if (rsp_client != want.client || rsp_addr != want.addr)
            $error("mw_rd_mgr_chk %m: beat for client %0d at 0x%0h, expected client %0d at 0x%0h",
                   rsp_client, rsp_addr, want.client, want.addr);
          if (rsp_err != want.err || rsp_last != want.last)
            $error("mw_rd_mgr_chk %m: beat with error %0d and last %0d, expected %0d and %0d",
                   rsp_err, rsp_last, want.err, want.last);
          if (rsp_data != want.data) $error("mw_rd_mgr_chk %m: beat data differs from the memory's");
        end
      end

      // Expect the client beats that each memory beat gives
      if (rvalid && rready) begin
        if (bursts.size() == 0) begin
          $error("mw_rd_mgr_chk %m: read beat with no burst taken");
        end else begin
          burst_t head;
          logic fail;
          head = bursts[0];
          fail = rresp[1];
          if (memory_beat < int'(head.len) && rlast) begin
            expected.push_back({head.client, head.addr, 1'b1, 1'b0, fail ? 256'd0 : rdata});
            for (int b = memory_beat + 1; b <= int'(head.len); b++)
            expected.push_back({head.client, head.addr, 1'b1, b == int'(head.len), 256'd0});
          end else if (memory_beat == int'(head.len)) begin
            expected.push_back({head.client, head.addr, fail || !rlast, 1'b1, fail ? 256'd0 : rdata});
          end else if (memory_beat < int'(head.len)) begin
            expected.push_back({head.client, head.addr, fail, 1'b0, fail ? 256'd0 : rdata});
          end
          if (rlast) begin
            void'(bursts.pop_front());
            memory_beat <= 0;
          end else begin
            memory_beat <= memory_beat + 1;
          end
        end
      end


      // Queue every burst the tracker takes, in issue order
      if (ar_load) bursts.push_back({grant, req_addr[grant*48+5+:43], 5'd0, 3'(req_beats[grant*4+:4] - 4'd1)});
    end
  end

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
    .rdata      (m_axi_rd_rdata),
    .rresp      (m_axi_rd_rresp),
    .rlast      (m_axi_rd_rlast),
    .req_valid  (s_req_valid),
    .req_ready  (s_req_ready),
    .req_addr   (s_req_addr),
    .req_beats  (s_req_beats),
    .ar_load    (ar_load),
    .track_ready(track_ready),
    .track_valid(track_valid),
    .rsp_valid  (m_rsp_valid),
    .rsp_client (m_rsp_client),
    .rsp_addr   (m_rsp_addr),
    .rsp_data   (m_rsp_data),
    .rsp_err    (m_rsp_err),
    .rsp_last   (m_rsp_last)
);
