// Mweru-SpMV AXI4 read manager

`include "mw_defs.vh"

module mw_rd_mgr #(
    parameter integer CLIENTS     = 10,
    parameter integer PRIO_COUNT  = 2,
    parameter integer OUTSTANDING = 32
) (
    input wire clk,
    input wire rst_n,

    // Burst requests, one per client
    input  wire [               CLIENTS-1:0] s_req_valid,
    output wire [               CLIENTS-1:0] s_req_ready,
    input  wire [CLIENTS*`MW_AXI_ADDR_W-1:0] s_req_addr,
    input  wire [             CLIENTS*4-1:0] s_req_beats,
    input  wire [               CLIENTS-1:0] s_req_first,

    // AXI4 read channels
    output wire                      m_axi_rd_arvalid,
    input  wire                      m_axi_rd_arready,
    output wire [`MW_AXI_ADDR_W-1:0] m_axi_rd_araddr,
    output wire [ `MW_AXI_LEN_W-1:0] m_axi_rd_arlen,
    output wire [               2:0] m_axi_rd_arsize,
    output wire [               1:0] m_axi_rd_arburst,
    output wire [  `MW_AXI_ID_W-1:0] m_axi_rd_arid,
    output wire [               3:0] m_axi_rd_arcache,
    output wire [               2:0] m_axi_rd_arprot,
    output wire                      m_axi_rd_arlock,
    output wire [               3:0] m_axi_rd_arqos,
    input  wire                      m_axi_rd_rvalid,
    output wire                      m_axi_rd_rready,
    input  wire [`MW_AXI_DATA_W-1:0] m_axi_rd_rdata,
    input  wire [               1:0] m_axi_rd_rresp,
    input  wire                      m_axi_rd_rlast,

    // Returned beats, tagged with the client and burst address
    output wire                       m_rsp_valid,
    output wire [$clog2(CLIENTS)-1:0] m_rsp_client,
    output wire [ `MW_AXI_ADDR_W-1:0] m_rsp_addr,
    output wire [ `MW_AXI_DATA_W-1:0] m_rsp_data,
    output wire                       m_rsp_err,
    output wire                       m_rsp_last,

    input wire [31:0] axi_attr,
    output wire idle
);

  localparam integer CLIENT_W = $clog2(CLIENTS);
  localparam integer BEAT_ADDR_W = `MW_AXI_ADDR_W - 5;
  localparam integer TRACK_W = CLIENT_W + BEAT_ADDR_W + 3;
  localparam [2:0] SIZE_32B = 3'd5;
  localparam [1:0] BURST_INCR = 2'b01;
  localparam [CLIENTS-1:0] PRIO_MASK = (1 << PRIO_COUNT) - 1;

  // AR register
  reg ar_valid_reg;
  reg [BEAT_ADDR_W-1:0] ar_addr_reg;
  reg [2:0] ar_len_reg;
  reg [3:0] ar_cache_reg;
  reg [2:0] ar_prot_reg;
  reg [3:0] ar_qos_reg;
  reg [CLIENT_W-1:0] last_grant_reg;

  // R register
  reg r_valid_reg;
  reg [`MW_AXI_DATA_W-1:0] r_data_reg;
  reg r_err_reg;
  reg r_last_reg;

  // Burst framing by count
  reg [2:0] count_reg;
  reg fill_reg;
  reg drop_reg;

  // Round robin with priority clients
  wire [CLIENTS-1:0] req_prio = s_req_valid & (PRIO_MASK | s_req_first);
  wire [CLIENTS-1:0] req_norm = s_req_valid & ~PRIO_MASK;
  wire [CLIENTS-1:0] above_last = ~(({{(CLIENTS - 1) {1'b0}}, 1'b1} << last_grant_reg << 1) - 1'b1);
  wire [CLIENTS-1:0] req_above = req_norm & above_last;
  wire [CLIENTS-1:0] pick_from = (|req_prio) ? req_prio : ((|req_above) ? req_above : req_norm);
  wire [CLIENTS-1:0] grant_onehot = pick_from & (~pick_from + 1'b1);
  reg [CLIENT_W-1:0] grant_index;
  integer i;

  always @(*) begin
    grant_index = {CLIENT_W{1'b0}};
    for (i = 0; i < CLIENTS; i = i + 1) begin
      if (grant_onehot[i]) grant_index = grant_index | i[CLIENT_W-1:0];
    end
  end

  // Tracking FIFO room bounds the bursts outstanding. A burst past its count
  // is still outstanding at the memory after it leaves the tracker, so no
  // burst is taken while its beats are dropped.
  wire track_ready;
  wire ar_free = !ar_valid_reg || m_axi_rd_arready;
  wire ar_load = rst_n && ar_free && track_ready && !drop_reg && (|s_req_valid);
  wire [`MW_AXI_ADDR_W-1:0] grant_addr = s_req_addr[grant_index*`MW_AXI_ADDR_W+:`MW_AXI_ADDR_W];
  wire [3:0] grant_beats = s_req_beats[grant_index*4+:4];

  assign s_req_ready = ar_load ? grant_onehot : {CLIENTS{1'b0}};

  // Tracking of outstanding bursts in issue order
  wire track_valid;
  wire [TRACK_W-1:0] track_data;
  wire [2:0] track_len = track_data[2:0];
  wire count_last = (count_reg == track_len);

  // Frame every burst by its length. A beat with RLAST before the count ends
  // the burst with error beats made here, and the beats past a count without
  // RLAST are taken and dropped.
  wire beat = r_valid_reg && !drop_reg;
  wire out_valid = beat || fill_reg;
  wire burst_done = out_valid && count_last;
  wire fill_next = (fill_reg || (beat && r_last_reg)) && !count_last;
  wire drop_next = (beat && !r_last_reg && count_last) || (drop_reg && !(r_valid_reg && r_last_reg));

  // Keep the client and length known while no burst is tracked, because the
  // fetch compares the client and the length feeds RREADY before a valid masks
  // them
  /* verilator lint_off PINCONNECTEMPTY */
  mw_fifo #(
      .WIDTH      (TRACK_W),
      .DEPTH      (OUTSTANDING),
      .KNOWN_EMPTY(1)
  ) u_track (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(ar_load),
      .s_ready(track_ready),
      .s_data ({grant_index, grant_addr[`MW_AXI_ADDR_W-1:5], grant_beats[2:0] - 1'b1}),
      .m_valid(track_valid),
      .m_ready(burst_done),
      .m_data (track_data),
      .count  (),
      .flush  (1'b0)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Issue one burst per cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_reg   <= 1'b0;
      last_grant_reg <= {CLIENT_W{1'b0}};
    end else begin
      if (ar_load) begin
        ar_valid_reg <= 1'b1;
        if (|(grant_onehot & ~PRIO_MASK)) last_grant_reg <= grant_index;
      end else if (m_axi_rd_arready) begin
        ar_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (ar_load) begin
      ar_addr_reg  <= grant_addr[`MW_AXI_ADDR_W-1:5];
      ar_len_reg   <= grant_beats[2:0] - 1'b1;
      ar_cache_reg <= axi_attr[`MW_ATTR_ARCACHE];
      ar_prot_reg  <= axi_attr[`MW_ATTR_ARPROT];
      ar_qos_reg   <= axi_attr[`MW_ATTR_ARQOS];
    end
  end

  // Register every R beat
  always @(posedge clk) begin
    if (!rst_n) r_valid_reg <= 1'b0;
    else r_valid_reg <= m_axi_rd_rvalid && m_axi_rd_rready;
  end

  // Zero the data of a failed beat here, once for every client of the port
  always @(posedge clk) begin
    if (fill_next) r_data_reg <= {`MW_AXI_DATA_W{1'b0}};
    else if (m_axi_rd_rvalid)
      r_data_reg <= m_axi_rd_rresp[1] ? {`MW_AXI_DATA_W{1'b0}} : m_axi_rd_rdata;
  end

  // Reset the beat flags, because the last flag ends a fill and a drop
  always @(posedge clk) begin
    if (!rst_n) begin
      r_err_reg  <= 1'b0;
      r_last_reg <= 1'b0;
    end else if (m_axi_rd_rvalid && m_axi_rd_rready) begin
      r_err_reg  <= m_axi_rd_rresp[1];
      r_last_reg <= m_axi_rd_rlast;
    end
  end

  // Count the beats passed on in the head burst
  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= 3'd0;
      fill_reg  <= 1'b0;
      drop_reg  <= 1'b0;
    end else begin
      if (out_valid) count_reg <= count_last ? 3'd0 : count_reg + 1'b1;
      fill_reg <= fill_next;
      drop_reg <= drop_next;
    end
  end

  assign m_axi_rd_arvalid = ar_valid_reg && rst_n;
  assign m_axi_rd_araddr  = {ar_addr_reg, 5'd0};
  assign m_axi_rd_arlen   = {{(`MW_AXI_LEN_W - 3) {1'b0}}, ar_len_reg};
  assign m_axi_rd_arsize  = SIZE_32B;
  assign m_axi_rd_arburst = BURST_INCR;
  assign m_axi_rd_arid    = {`MW_AXI_ID_W{1'b0}};
  assign m_axi_rd_arcache = ar_cache_reg;
  assign m_axi_rd_arprot  = ar_prot_reg;
  assign m_axi_rd_arlock  = 1'b0;
  assign m_axi_rd_arqos   = ar_qos_reg;

  // RREADY follows reset alone because every burst has room reserved. It
  // falls only while the beats of a burst ended early are made here.
  assign m_axi_rd_rready  = rst_n && !fill_next;

  assign m_rsp_valid  = out_valid;
  assign m_rsp_client = track_data[TRACK_W-1-:CLIENT_W];
  assign m_rsp_addr   = {track_data[BEAT_ADDR_W+2:3], 5'd0};
  assign m_rsp_data   = r_data_reg;
  assign m_rsp_err    = r_err_reg || fill_reg || (r_last_reg != count_last);
  assign m_rsp_last   = count_last;

  // OKAY and EXOKAY pass, SLVERR and DECERR fail
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{
    1'b0,
    m_axi_rd_rresp[0],
    axi_attr[31:20],
    axi_attr[15:11],
    axi_attr[7:4],
    grant_addr[4:0],
    grant_beats[3]
  };
  /* verilator lint_on UNUSEDSIGNAL */

  assign idle = !ar_valid_reg && !track_valid && !r_valid_reg && !fill_reg && !drop_reg;

endmodule
