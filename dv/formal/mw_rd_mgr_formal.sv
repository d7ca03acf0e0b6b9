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
    input logic [                      31:0] axi_attr,
    input logic                              watch_pick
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

  // Count the bursts taken by the tracker that the clients have not ended
  localparam int CW = $clog2(CLIENTS);
  localparam int TRACK_W = CW + `MW_AXI_ADDR_W - 5 + 3;
  localparam int PW = $clog2(OUTSTANDING);

  logic          load;
  logic          r_take;
  logic          rsp_end;
  logic [   7:0] client_pending;
  logic [CW-1:0] grant_client;

  assign load    = |s_req_ready;
  assign r_take  = m_axi_rd_rvalid && rready;
  assign rsp_end = rsp_valid && rsp_last;

  always_comb begin
    grant_client = '0;
    for (int c = 0; c < CLIENTS; c++) if (s_req_ready[c]) grant_client = CW'(c);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) client_pending <= '0;
    else client_pending <= client_pending + 8'(load) - 8'(rsp_end);
  end

  // Follow one burst, picked freely as the tracker takes it, with the bursts
  // ahead of it at the memory and at the clients
  logic          watch_reg;
  logic [   2:0] watch_len;
  logic [CW-1:0] watch_client;
  logic [PW-1:0] watch_slot;
  logic [   7:0] memory_ahead;
  logic [   7:0] client_ahead;
  logic [   3:0] memory_beats;
  logic [   7:0] memory_err;
  logic [   7:0] memory_last;
  logic          memory_ended;
  logic [   3:0] client_beats;
  logic          client_ended;
  logic          memory_on;
  logic          client_on;

  assign memory_on = watch_reg && memory_ahead == '0 && !memory_ended;
  assign client_on = watch_reg && client_ahead == '0 && !client_ended;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_reg    <= 1'b0;
      memory_beats <= '0;
      memory_ended <= 1'b0;
      client_beats <= '0;
      client_ended <= 1'b0;
    end else begin
      if (!watch_reg && load && watch_pick) begin
        watch_reg    <= 1'b1;
        watch_len    <= 3'(s_req_beats[grant_client*4+:4] - 4'd1);
        watch_client <= grant_client;
        watch_slot   <= u_rd_mgr.u_track.g_reg.wr_ptr;
        memory_ahead <= outstanding + 8'(arvalid) - 8'(r_done);
        client_ahead <= client_pending - 8'(rsp_end);
      end else if (watch_reg) begin
        if (r_done && memory_ahead != '0) memory_ahead <= memory_ahead - 8'd1;
        if (rsp_end && client_ahead != '0) client_ahead <= client_ahead - 8'd1;
      end
      if (memory_on && r_take) begin
        if (memory_beats != 4'd15) memory_beats <= memory_beats + 4'd1;
        if (memory_beats < 4'd8) begin
          memory_err[memory_beats[2:0]]  <= m_axi_rd_rresp[1];
          memory_last[memory_beats[2:0]] <= m_axi_rd_rlast;
        end
        if (m_axi_rd_rlast) memory_ended <= 1'b1;
      end
      if (client_on && rsp_valid) begin
        client_beats <= client_beats + 4'd1;
        if (rsp_last) client_ended <= 1'b1;
      end
    end
  end

  // Expected flags of the followed burst's beat at the client
  logic [2:0] beat_index;
  logic       made_beat;
  logic       expect_err;
  logic       expect_last;

  assign beat_index = client_beats[2:0];
  assign made_beat = memory_ended && memory_beats <= 4'(beat_index);
  assign expect_last = beat_index == watch_len;
  assign expect_err = made_beat || memory_err[beat_index] || (memory_last[beat_index] != expect_last);

  // Registered beat states of the read manager
  logic beat_last;
  logic fill;
  logic drop;

  assign beat_last = u_rd_mgr.r_valid_reg && u_rd_mgr.r_last_reg && !u_rd_mgr.drop_reg;
  assign fill = u_rd_mgr.fill_reg;
  assign drop = u_rd_mgr.drop_reg && !(u_rd_mgr.r_valid_reg && u_rd_mgr.r_last_reg);

  // Check the AXI rules and the outstanding limit
  always_comb begin
    if (!rst_n) begin
      a_reset_quiet : assert (!arvalid && !rready);
    end
    if (rst_n) begin
      a_ar_held : assert (!stalled || (arvalid && ar_payload == stalled_payload));
      a_limit : assert (32'(outstanding) <= OUTSTANDING);
      a_issue_room : assert (!ar_fire || 32'(outstanding) < OUTSTANDING);
      a_grant :
      assert ((s_req_ready & (s_req_ready - 1'b1)) == '0 && (s_req_ready & ~s_req_valid) == '0);

      // RREADY falls only while the beats of a burst that RLAST ended are made
      a_r_ready : assert (rready || (rsp_valid && rsp_err && !rsp_last));
      a_client_owned : assert (!rsp_valid || client_pending != '0);

`ifdef FRAME
      // Frame the followed burst by its length, flag its beats and keep its client
      if (client_on && rsp_valid) begin
        a_watch_client : assert (rsp_client == watch_client);
        a_watch_last : assert (rsp_last == expect_last);
        a_watch_beat : assert (made_beat || memory_beats > 4'(beat_index));
        a_watch_err : assert (rsp_err == expect_err);
        a_watch_zero : assert (!made_beat || rsp_data == '0);
      end
      a_watch_ready :
      assert (rready || !client_on || (memory_ended && memory_beats <= 4'(watch_len)));

      // The clients end the bursts in the memory's order, at most one apart
      if (watch_reg && !memory_ended && !client_ended) begin
        a_watch_order : assert (client_ahead + 8'(drop) == memory_ahead + 8'(beat_last) + 8'(fill));
      end
      if (memory_ended && !client_ended) begin
        a_watch_ended : assert (client_ahead == '0 && !drop && (beat_last || fill));
      end
      if (client_ended && !memory_ended) begin
        a_watch_dropped : assert (memory_ahead == '0 && drop);
      end

`endif

      // State the tracking count and the followed burst's entry as invariants,
      // so the solver need not find them
      a_tracked :
      assert (32'(u_rd_mgr.u_track.cnt) == 32'(client_pending) &&
          32'(client_pending) + 32'(drop) ==
          32'(outstanding) + 32'(u_rd_mgr.ar_valid_reg) + 32'(beat_last) + 32'(fill));
      a_fill_state : assert (!fill || (!u_rd_mgr.r_valid_reg && !u_rd_mgr.drop_reg && rsp_data == '0));
`ifdef FRAME
      if (watch_reg && !client_ended) begin
        a_watch_entry :
        assert (u_rd_mgr.u_track.g_reg.mem[watch_slot][2:0] == watch_len &&
            u_rd_mgr.u_track.g_reg.mem[watch_slot][TRACK_W-1-:CW] == watch_client);
        a_watch_slot :
        assert (PW'(watch_slot - u_rd_mgr.u_track.g_reg.rd_ptr) == PW'(client_ahead) &&
            client_ahead < client_pending);
      end
      if (client_on) begin
        a_watch_count : assert (u_rd_mgr.count_reg == client_beats[2:0] && client_beats < 4'd8);
      end
      if (client_on && memory_on) begin
        a_watch_memory :
        assert (memory_beats == client_beats + 4'(u_rd_mgr.r_valid_reg && !u_rd_mgr.drop_reg) &&
            (!u_rd_mgr.r_valid_reg || u_rd_mgr.drop_reg ||
            (u_rd_mgr.r_err_reg == memory_err[beat_index] && !u_rd_mgr.r_last_reg)));
      end
      if (client_on && memory_ended) begin
        a_watch_tail :
        assert (fill ? (memory_beats <= client_beats && memory_beats != '0) :
            (memory_beats == client_beats + 4'd1 && u_rd_mgr.r_valid_reg && !u_rd_mgr.drop_reg &&
            u_rd_mgr.r_err_reg == memory_err[beat_index] && u_rd_mgr.r_last_reg));
      end
      if (watch_reg && !memory_ended && memory_ahead == '0 && client_ahead != '0) begin
        a_watch_first : assert (memory_beats == '0);
      end
      if (client_on && memory_ahead != '0) begin
        a_watch_wait : assert (client_beats == '0 && drop && !fill);
      end
`endif
    end
  end

endmodule
