// Mweru-SpMV stream fetch

`include "mw_defs.vh"

module mw_fetch #(
    parameter integer LANES        = `MW_LARGE_LANES,
    parameter integer RD_PORTS     = `MW_LARGE_RD_PORTS,
    parameter integer TILE_ENTRIES = `MW_LARGE_TILE
) (
    input wire clk,
    input wire rst_n,

    // AXI4 read managers
    output wire [               RD_PORTS-1:0] m_axi_rd_arvalid,
    input  wire [               RD_PORTS-1:0] m_axi_rd_arready,
    output wire [RD_PORTS*`MW_AXI_ADDR_W-1:0] m_axi_rd_araddr,
    output wire [ RD_PORTS*`MW_AXI_LEN_W-1:0] m_axi_rd_arlen,
    output wire [             RD_PORTS*3-1:0] m_axi_rd_arsize,
    output wire [             RD_PORTS*2-1:0] m_axi_rd_arburst,
    output wire [  RD_PORTS*`MW_AXI_ID_W-1:0] m_axi_rd_arid,
    output wire [             RD_PORTS*4-1:0] m_axi_rd_arcache,
    output wire [             RD_PORTS*3-1:0] m_axi_rd_arprot,
    output wire [               RD_PORTS-1:0] m_axi_rd_arlock,
    output wire [             RD_PORTS*4-1:0] m_axi_rd_arqos,
    input  wire [               RD_PORTS-1:0] m_axi_rd_rvalid,
    output wire [               RD_PORTS-1:0] m_axi_rd_rready,
    input  wire [RD_PORTS*`MW_AXI_DATA_W-1:0] m_axi_rd_rdata,
    input  wire [             RD_PORTS*2-1:0] m_axi_rd_rresp,
    input  wire [               RD_PORTS-1:0] m_axi_rd_rlast,
    // RID is not checked because every burst uses ID 0
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  RD_PORTS*`MW_AXI_ID_W-1:0] m_axi_rd_rid,
    /* verilator lint_on UNUSEDSIGNAL */

    // Descriptor reads
    input  wire                      s_dsc_req_valid,
    output wire                      s_dsc_req_ready,
    input  wire [`MW_AXI_ADDR_W-1:0] s_dsc_req_addr,
    output wire                      m_dsc_rsp_valid,
    input  wire                      m_dsc_rsp_ready,
    output wire [`MW_AXI_DATA_W-1:0] m_dsc_rsp_data,
    output wire                      m_dsc_rsp_err,
    output wire                      m_dsc_rsp_last,

    // Table reads
    input  wire                      s_tbl_req_valid,
    output wire                      s_tbl_req_ready,
    input  wire [`MW_AXI_ADDR_W-1:0] s_tbl_req_addr,
    input  wire [               3:0] s_tbl_req_beats,
    output wire                      m_tbl_rsp_valid,
    input  wire                      m_tbl_rsp_ready,
    output wire [`MW_AXI_DATA_W-1:0] m_tbl_rsp_data,
    output wire                      m_tbl_rsp_err,
    output wire                      m_tbl_rsp_last,

    // Stream bases
    input  wire                      s_lane_valid,
    output wire                      s_lane_ready,
    input  wire [               3:0] s_lane_index,
    input  wire [`MW_AXI_ADDR_W-1:0] s_lane_val_addr,
    input  wire [`MW_AXI_ADDR_W-1:0] s_lane_idx_addr,
    input  wire [`MW_AXI_ADDR_W-1:0] s_lane_str_addr,

    // Fetch credits
    input  wire                       s_credit_valid,
    output wire                       s_credit_ready,
    input  wire [LANES*`MW_CNT_W-1:0] s_credit_nnz,
    input  wire [LANES*`MW_CNT_W-1:0] s_credit_str,
    input  wire                       s_credit_last,

    // x load
    input  wire                               s_xload_valid,
    output wire                               s_xload_ready,
    input  wire [         `MW_AXI_ADDR_W-1:0] s_xload_addr,
    input  wire [            `MW_XADDR_W-1:0] s_xload_count,
    input  wire [            `MW_XADDR_W-1:0] s_xload_base,
    output wire [               RD_PORTS-1:0] m_xld_valid,
    input  wire [               RD_PORTS-1:0] m_xld_ready,
    output wire [RD_PORTS*`MW_AXI_DATA_W-1:0] m_xld_data,
    output wire [   RD_PORTS*`MW_XADDR_W-1:0] m_xld_entry,
    output wire [             RD_PORTS*4-1:0] m_xld_count,

    // y_old
    input  wire                      s_yold_req_valid,
    output wire                      s_yold_req_ready,
    input  wire [`MW_AXI_ADDR_W-1:0] s_yold_req_addr,
    input  wire [               3:0] s_yold_req_beats,
    output wire                      m_yold_rsp_valid,
    input  wire                      m_yold_rsp_ready,
    output wire [`MW_AXI_DATA_W-1:0] m_yold_rsp_data,
    output wire                      m_yold_rsp_err,

    // Lane values and indices
    output wire [          LANES-1:0] m_val_valid,
    input  wire [          LANES-1:0] m_val_ready,
    output wire [ LANES*`MW_FP_W-1:0] m_val_data,
    output wire [          LANES-1:0] m_idx_valid,
    input  wire [          LANES-1:0] m_idx_ready,
    output wire [LANES*`MW_COL_W-1:0] m_idx_data,

    // Structure windows
    output wire [ LANES*`MW_STR_WIN_W-1:0] m_str_count,
    output wire [LANES*`MW_STR_WIN*16-1:0] m_str_data,
    input  wire [ LANES*`MW_STR_WIN_W-1:0] s_str_pop,

    // Read error
    output wire                      m_rd_err_valid,
    output wire [               3:0] m_rd_err_port,
    output wire [`MW_AXI_ADDR_W-1:0] m_rd_err_addr,

    input  wire        job_prec,
    input  wire        lanes_idle,
    input  wire [31:0] axi_attr,
    /* verilator lint_off SYMRSVDWORD */
    input  wire        abort,
    /* verilator lint_on SYMRSVDWORD */
    input  wire        stop,
    output wire        idle
);

  // Clients of each read manager
  localparam integer CLIENTS = 10;
  localparam integer CLIENT_W = $clog2(CLIENTS);
  localparam integer CL_DSC = 0;
  localparam integer CL_TBL = 1;
  localparam integer CL_LANE = 2;
  localparam integer CL_XLD = 8;
  localparam integer CL_YOLD = 9;
  localparam integer STREAMS = 3;

  // FIFO depths in beats
  localparam integer VAL_BEATS = 96;
  localparam integer IDX_BEATS = 32;
  localparam integer STR_BEATS = 32;
  // Hold a port's whole share of a half-tile x load in the small build, where
  // the loads of short tiles follow one another with nothing to hide them
  localparam integer XLD_BEATS = (RD_PORTS > 2) ? 128 : 256;
  // Size y_old staging for 200 cycles at the writeback rate: one beat per
  // cycle over eight ports in the large build, half a beat over two in the small
  localparam integer YOLD_BEATS = (RD_PORTS > 2) ? 32 : 64;

  localparam integer PORT_W = (RD_PORTS > 1) ? $clog2(RD_PORTS) : 1;
  localparam integer LAST_PORT_INT = RD_PORTS - 1;
  localparam [PORT_W-1:0] LAST_PORT = LAST_PORT_INT[PORT_W-1:0];
  localparam [CLIENT_W-1:0] CL_DSC_ID = CL_DSC[CLIENT_W-1:0];
  localparam [CLIENTS-1:0] XLD_ONLY = 1 << CL_XLD;
  localparam integer BEAT_ADDR_W = `MW_AXI_ADDR_W - 5;
  localparam integer ENTRY_W = `MW_XADDR_W;

  wire                                       narrow = (job_prec == `MW_PREC_B32);

  // Per-port client buses
  wire [               RD_PORTS*CLIENTS-1:0] req_valid;
  wire [               RD_PORTS*CLIENTS-1:0] req_ready;
  wire [RD_PORTS*CLIENTS*`MW_AXI_ADDR_W-1:0] req_addr;
  wire [             RD_PORTS*CLIENTS*4-1:0] req_beats;
  wire [                       RD_PORTS-1:0] rsp_valid;
  wire [              RD_PORTS*CLIENT_W-1:0] rsp_client;
  wire [        RD_PORTS*`MW_AXI_ADDR_W-1:0] rsp_addr;
  wire [        RD_PORTS*`MW_AXI_DATA_W-1:0] rsp_data;
  wire [                       RD_PORTS-1:0] rsp_err;
  wire [                       RD_PORTS-1:0] rsp_last;
  wire [                       RD_PORTS-1:0] mgr_idle;
  wire [                       RD_PORTS-1:0] port_empty;

  // Chunk buses
  wire [                       RD_PORTS-1:0] xch_valid;
  wire [                       RD_PORTS-1:0] xch_ready;
  wire [                       RD_PORTS-1:0] ych_valid;
  wire [                       RD_PORTS-1:0] ych_ready;
  wire [                       RD_PORTS-1:0] yst_valid;
  wire [                       RD_PORTS-1:0] yst_ready;
  wire [        RD_PORTS*`MW_AXI_DATA_W-1:0] yst_data;
  wire [                       RD_PORTS-1:0] yst_err;
  wire [                       RD_PORTS-1:0] yst_last;
  wire [                 `MW_AXI_ADDR_W-1:0] xch_addr;
  wire [                                3:0] xch_beats;
  wire [                        ENTRY_W-1:0] xch_entry;
  wire [                                6:0] xch_entries;
  wire [                 `MW_AXI_ADDR_W-1:0] ych_addr;
  wire [                                3:0] ych_beats;

  // Lane window buses
  wire [                          LANES-1:0] val_count;
  wire [                          LANES-1:0] idx_count;
  wire [                  LANES*STREAMS-1:0] stream_empty;

  // Port 0 clients
  wire                                       dsc_empty;
  wire                                       tbl_empty;

  // Lane bases, one lane per transfer. Bases, credits, x loads and y_old
  // reads are taken during an abort and dropped, so no producer waits on it.
  wire                                       lane_take = s_lane_valid && rst_n;
  wire                                       credit_take = s_credit_valid && rst_n;

  assign s_lane_ready   = rst_n;
  assign s_credit_ready = rst_n;

  // Serve x chunks first while every lane waits. The lanes then need the
  // next tile's x, and the streams they left have slack.
  reg xld_first_reg;

  always @(posedge clk) begin
    if (!rst_n) xld_first_reg <= 1'b0;
    else xld_first_reg <= lanes_idle;
  end

  // Mark the job's first tile from the lane bases until the lanes start
  reg first_tile_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) first_tile_reg <= 1'b0;
    else if (lane_take) first_tile_reg <= 1'b1;
    else if (!xld_first_reg) first_tile_reg <= 1'b0;
  end

  // Hold stream prefetch on a port while the lanes wait for the first tile
  // and the port still has x chunks to issue. Beats return in request order,
  // so a stream burst taken between two x bursts delays the rest of the load
  // by its length. Later loads leave the streams alone, which keep the lanes
  // fed across a tile change.
  localparam [CLIENTS-1:0] STREAM_CLIENTS = ((1 << (2 * STREAMS)) - 1) << CL_LANE;

  reg                 xl_busy_reg;
  wire [RD_PORTS-1:0] xld_pending;
  wire [RD_PORTS-1:0] stream_hold;

  genvar p, k;
  generate
    for (p = 0; p < RD_PORTS; p = p + 1) begin : g_port
      wire [CLIENTS-1:0] beat_sel;
      genvar c;
      for (c = 0; c < CLIENTS; c = c + 1) begin : g_sel
        assign beat_sel[c] = rsp_valid[p] && (rsp_client[p*CLIENT_W+:CLIENT_W] == c);
      end

      wire [`MW_AXI_DATA_W-1:0] beat_data = rsp_data[p*`MW_AXI_DATA_W+:`MW_AXI_DATA_W];
      wire [CLIENTS-1:0] port_req_valid;

      assign stream_hold[p] = first_tile_reg && xld_first_reg && (xl_busy_reg || xld_pending[p]);

      // Buffer the abort and the stop per port
      wire port_abort;
      wire port_stop;

      mw_fanout_buf u_abort_buf (
          .a(abort),
          .y(port_abort)
      );

      mw_fanout_buf u_stop_buf (
          .a(stop),
          .y(port_stop)
      );

      // Issue nothing after a fatal stop
      assign port_req_valid = req_valid[p*CLIENTS+:CLIENTS] &
          ~(stream_hold[p] ? STREAM_CLIENTS : {CLIENTS{1'b0}}) & {CLIENTS{!port_stop}};

      // Read manager
      mw_rd_mgr #(
          .CLIENTS   (CLIENTS),
          .PRIO_COUNT(2)
      ) u_mgr (
          .clk             (clk),
          .rst_n           (rst_n),
          .s_req_valid     (port_req_valid),
          .s_req_ready     (req_ready[p*CLIENTS+:CLIENTS]),
          .s_req_addr      (req_addr[p*CLIENTS*`MW_AXI_ADDR_W+:CLIENTS*`MW_AXI_ADDR_W]),
          .s_req_beats     (req_beats[p*CLIENTS*4+:CLIENTS*4]),
          .s_req_first     (xld_first_reg ? XLD_ONLY : {CLIENTS{1'b0}}),
          .m_axi_rd_arvalid(m_axi_rd_arvalid[p]),
          .m_axi_rd_arready(m_axi_rd_arready[p]),
          .m_axi_rd_araddr (m_axi_rd_araddr[p*`MW_AXI_ADDR_W+:`MW_AXI_ADDR_W]),
          .m_axi_rd_arlen  (m_axi_rd_arlen[p*`MW_AXI_LEN_W+:`MW_AXI_LEN_W]),
          .m_axi_rd_arsize (m_axi_rd_arsize[p*3+:3]),
          .m_axi_rd_arburst(m_axi_rd_arburst[p*2+:2]),
          .m_axi_rd_arid   (m_axi_rd_arid[p*`MW_AXI_ID_W+:`MW_AXI_ID_W]),
          .m_axi_rd_arcache(m_axi_rd_arcache[p*4+:4]),
          .m_axi_rd_arprot (m_axi_rd_arprot[p*3+:3]),
          .m_axi_rd_arlock (m_axi_rd_arlock[p]),
          .m_axi_rd_arqos  (m_axi_rd_arqos[p*4+:4]),
          .m_axi_rd_rvalid (m_axi_rd_rvalid[p]),
          .m_axi_rd_rready (m_axi_rd_rready[p]),
          .m_axi_rd_rdata  (m_axi_rd_rdata[p*`MW_AXI_DATA_W+:`MW_AXI_DATA_W]),
          .m_axi_rd_rresp  (m_axi_rd_rresp[p*2+:2]),
          .m_axi_rd_rlast  (m_axi_rd_rlast[p]),
          .m_rsp_valid     (rsp_valid[p]),
          .m_rsp_client    (rsp_client[p*CLIENT_W+:CLIENT_W]),
          .m_rsp_addr      (rsp_addr[p*`MW_AXI_ADDR_W+:`MW_AXI_ADDR_W]),
          .m_rsp_data      (rsp_data[p*`MW_AXI_DATA_W+:`MW_AXI_DATA_W]),
          .m_rsp_err       (rsp_err[p]),
          .m_rsp_last      (rsp_last[p]),
          .axi_attr        (axi_attr),
          .idle            (mgr_idle[p])
      );

      // Descriptor and table clients on port 0
      if (p == 0) begin : g_block
        // Descriptor reads belong to no job, so an abort leaves them running.
        // Their return buffer holds one descriptor.
        mw_fetch_block #(
            .MAX_BEATS(`MW_DESC_BEATS)
        ) u_dsc (
            .clk         (clk),
            .rst_n       (rst_n),
            .abort       (1'b0),
            .s_req_valid (s_dsc_req_valid && rst_n),
            .s_req_ready (s_dsc_req_ready),
            .s_req_addr  (s_dsc_req_addr),
            .s_req_beats (`MW_DESC_BEATS),
            .m_rsp_valid (m_dsc_rsp_valid),
            .m_rsp_ready (m_dsc_rsp_ready),
            .m_rsp_data  (m_dsc_rsp_data),
            .m_rsp_err   (m_dsc_rsp_err),
            .m_rsp_last  (m_dsc_rsp_last),
            .m_req_valid (req_valid[p*CLIENTS+CL_DSC]),
            .m_req_ready (req_ready[p*CLIENTS+CL_DSC]),
            .m_req_addr  (req_addr[(p*CLIENTS+CL_DSC)*`MW_AXI_ADDR_W+:`MW_AXI_ADDR_W]),
            .m_req_beats (req_beats[(p*CLIENTS+CL_DSC)*4+:4]),
            .s_beat_valid(beat_sel[CL_DSC]),
            .s_beat_data (beat_data),
            .s_beat_err  (rsp_err[p]),
            .empty       (dsc_empty)
        );

        mw_fetch_block #(
            .BURSTS(8)
        ) u_tbl (
            .clk         (clk),
            .rst_n       (rst_n),
            .abort       (port_abort),
            .s_req_valid (s_tbl_req_valid && rst_n),
            .s_req_ready (s_tbl_req_ready),
            .s_req_addr  (s_tbl_req_addr),
            .s_req_beats (s_tbl_req_beats),
            .m_rsp_valid (m_tbl_rsp_valid),
            .m_rsp_ready (m_tbl_rsp_ready),
            .m_rsp_data  (m_tbl_rsp_data),
            .m_rsp_err   (m_tbl_rsp_err),
            .m_rsp_last  (m_tbl_rsp_last),
            .m_req_valid (req_valid[p*CLIENTS+CL_TBL]),
            .m_req_ready (req_ready[p*CLIENTS+CL_TBL]),
            .m_req_addr  (req_addr[(p*CLIENTS+CL_TBL)*`MW_AXI_ADDR_W+:`MW_AXI_ADDR_W]),
            .m_req_beats (req_beats[(p*CLIENTS+CL_TBL)*4+:4]),
            .s_beat_valid(beat_sel[CL_TBL]),
            .s_beat_data (beat_data),
            .s_beat_err  (rsp_err[p]),
            .empty       (tbl_empty)
        );
      end else begin : g_no_block
        assign req_valid[p*CLIENTS+CL_DSC] = 1'b0;
        assign req_valid[p*CLIENTS+CL_TBL] = 1'b0;
        assign req_addr[(p*CLIENTS+CL_DSC)*`MW_AXI_ADDR_W+:`MW_AXI_ADDR_W] = {`MW_AXI_ADDR_W{1'b0}};
        assign req_addr[(p*CLIENTS+CL_TBL)*`MW_AXI_ADDR_W+:`MW_AXI_ADDR_W] = {`MW_AXI_ADDR_W{1'b0}};
        assign req_beats[(p*CLIENTS+CL_DSC)*4+:8] = 8'd0;
      end

      // Two lanes, three streams each
      for (k = 0; k < 2; k = k + 1) begin : g_lane
        localparam integer L = 2 * p + k;
        localparam integer CV = CL_LANE + STREAMS * k;
        localparam [3:0] LANE_ID = L[3:0];
        wire base = lane_take && (s_lane_index == LANE_ID);

        mw_fetch_stream #(
            .ELEM_W(`MW_FP_W),
            .WIN   (1),
            .DEPTH (VAL_BEATS)
        ) u_val (
            .clk         (clk),
            .rst_n       (rst_n),
            .abort       (port_abort),
            .narrow      (narrow),
            .base_valid  (base),
            .base_addr   (s_lane_val_addr),
            .credit_valid(credit_take),
            .credit_count(s_credit_nnz[L*`MW_CNT_W+:`MW_CNT_W]),
            .credit_last (s_credit_last),
            .m_req_valid (req_valid[p*CLIENTS+CV]),
            .m_req_ready (req_ready[p*CLIENTS+CV]),
            .m_req_addr  (req_addr[(p*CLIENTS+CV)*`MW_AXI_ADDR_W+:`MW_AXI_ADDR_W]),
            .m_req_beats (req_beats[(p*CLIENTS+CV)*4+:4]),
            .s_beat_valid(beat_sel[CV]),
            .s_beat_data (beat_data),
            .out_count   (val_count[L]),
            .out_data    (m_val_data[L*`MW_FP_W+:`MW_FP_W]),
            .out_pop     (m_val_valid[L] && m_val_ready[L]),
            .empty       (stream_empty[L*STREAMS])
        );

        mw_fetch_stream #(
            .ELEM_W(`MW_COL_W),
            .WIN   (1),
            .DEPTH (IDX_BEATS)
        ) u_idx (
            .clk         (clk),
            .rst_n       (rst_n),
            .abort       (port_abort),
            .narrow      (1'b0),
            .base_valid  (base),
            .base_addr   (s_lane_idx_addr),
            .credit_valid(credit_take),
            .credit_count(s_credit_nnz[L*`MW_CNT_W+:`MW_CNT_W]),
            .credit_last (s_credit_last),
            .m_req_valid (req_valid[p*CLIENTS+CV+1]),
            .m_req_ready (req_ready[p*CLIENTS+CV+1]),
            .m_req_addr  (req_addr[(p*CLIENTS+CV+1)*`MW_AXI_ADDR_W+:`MW_AXI_ADDR_W]),
            .m_req_beats (req_beats[(p*CLIENTS+CV+1)*4+:4]),
            .s_beat_valid(beat_sel[CV+1]),
            .s_beat_data (beat_data),
            .out_count   (idx_count[L]),
            .out_data    (m_idx_data[L*`MW_COL_W+:`MW_COL_W]),
            .out_pop     (m_idx_valid[L] && m_idx_ready[L]),
            .empty       (stream_empty[L*STREAMS+1])
        );

        mw_fetch_stream #(
            .ELEM_W(`MW_STR_W),
            .WIN   (`MW_STR_WIN),
            .DEPTH (STR_BEATS)
        ) u_str (
            .clk         (clk),
            .rst_n       (rst_n),
            .abort       (port_abort),
            .narrow      (1'b0),
            .base_valid  (base),
            .base_addr   (s_lane_str_addr),
            .credit_valid(credit_take),
            .credit_count(s_credit_str[L*`MW_CNT_W+:`MW_CNT_W]),
            .credit_last (s_credit_last),
            .m_req_valid (req_valid[p*CLIENTS+CV+2]),
            .m_req_ready (req_ready[p*CLIENTS+CV+2]),
            .m_req_addr  (req_addr[(p*CLIENTS+CV+2)*`MW_AXI_ADDR_W+:`MW_AXI_ADDR_W]),
            .m_req_beats (req_beats[(p*CLIENTS+CV+2)*4+:4]),
            .s_beat_valid(beat_sel[CV+2]),
            .s_beat_data (beat_data),
            .out_count   (m_str_count[L*`MW_STR_WIN_W+:`MW_STR_WIN_W]),
            .out_data    (m_str_data[L*`MW_STR_WIN*16+:`MW_STR_WIN*16]),
            .out_pop     (s_str_pop[L*`MW_STR_WIN_W+:`MW_STR_WIN_W]),
            .empty       (stream_empty[L*STREAMS+2])
        );

        assign m_val_valid[L] = val_count[L];
        assign m_idx_valid[L] = idx_count[L];
      end

      // x load chunks
      wire xld_empty;
      wire yold_empty;

      /* verilator lint_off PINCONNECTEMPTY */
      mw_fetch_chunk #(
          .XLOAD(1),
          .DEPTH(XLD_BEATS)
      ) u_xld (
          .clk            (clk),
          .rst_n          (rst_n),
          .abort          (port_abort),
          .narrow         (narrow),
          .s_chunk_valid  (xch_valid[p]),
          .s_chunk_ready  (xch_ready[p]),
          .s_chunk_addr   (xch_addr),
          .s_chunk_beats  (xch_beats),
          .s_chunk_entry  (xch_entry),
          .s_chunk_entries(xch_entries),
          .m_req_valid    (req_valid[p*CLIENTS+CL_XLD]),
          .m_req_ready    (req_ready[p*CLIENTS+CL_XLD]),
          .m_req_addr     (req_addr[(p*CLIENTS+CL_XLD)*`MW_AXI_ADDR_W+:`MW_AXI_ADDR_W]),
          .m_req_beats    (req_beats[(p*CLIENTS+CL_XLD)*4+:4]),
          .s_beat_valid   (beat_sel[CL_XLD]),
          .s_beat_data    (beat_data),
          .s_beat_err     (rsp_err[p]),
          .s_beat_last    (rsp_last[p]),
          .m_valid        (m_xld_valid[p]),
          .m_ready        (m_xld_ready[p]),
          .m_data         (m_xld_data[p*`MW_AXI_DATA_W+:`MW_AXI_DATA_W]),
          .m_entry        (m_xld_entry[p*ENTRY_W+:ENTRY_W]),
          .m_count        (m_xld_count[p*4+:4]),
          .m_err          (),
          .m_last         (),
          .pending        (xld_pending[p]),
          .empty          (xld_empty)
      );

      // y_old chunks
      mw_fetch_chunk #(
          .XLOAD(0),
          .DEPTH(YOLD_BEATS)
      ) u_yold (
          .clk            (clk),
          .rst_n          (rst_n),
          .abort          (port_abort),
          .narrow         (narrow),
          .s_chunk_valid  (ych_valid[p]),
          .s_chunk_ready  (ych_ready[p]),
          .s_chunk_addr   (ych_addr),
          .s_chunk_beats  (ych_beats),
          .s_chunk_entry  ({ENTRY_W{1'b0}}),
          .s_chunk_entries(7'd0),
          .m_req_valid    (req_valid[p*CLIENTS+CL_YOLD]),
          .m_req_ready    (req_ready[p*CLIENTS+CL_YOLD]),
          .m_req_addr     (req_addr[(p*CLIENTS+CL_YOLD)*`MW_AXI_ADDR_W+:`MW_AXI_ADDR_W]),
          .m_req_beats    (req_beats[(p*CLIENTS+CL_YOLD)*4+:4]),
          .s_beat_valid   (beat_sel[CL_YOLD]),
          .s_beat_data    (beat_data),
          .s_beat_err     (rsp_err[p]),
          .s_beat_last    (rsp_last[p]),
          .m_valid        (yst_valid[p]),
          .m_ready        (yst_ready[p]),
          .m_data         (yst_data[p*`MW_AXI_DATA_W+:`MW_AXI_DATA_W]),
          .m_entry        (),
          .m_count        (),
          .m_err          (yst_err[p]),
          .m_last         (yst_last[p]),
          .pending        (),
          .empty          (yold_empty)
      );
      /* verilator lint_on PINCONNECTEMPTY */

      assign port_empty[p] = mgr_idle[p] && xld_empty && yold_empty;
    end
  endgenerate

  // Cut x loads into 256-byte chunks
  // A load from entry 0 past the middle of the tile is dealt as two parts,
  // one chunk of each in turn, so that neighbouring ports return beats of
  // different halves and the x buffer writes both halves at once. The part
  // not being cut waits in the other registers and is swapped in on each
  // chunk, so the chunk size logic sees only the current part.
  localparam integer HALF_INT = TILE_ENTRIES / 2;
  localparam [ENTRY_W-1:0] HALF = HALF_INT[ENTRY_W-1:0];
  localparam integer HALF_B64_INT = HALF_INT / 4;
  localparam integer HALF_B32_INT = HALF_INT / 8;
  localparam [BEAT_ADDR_W-1:0] HALF_B64_BEATS = {
    {(BEAT_ADDR_W - ENTRY_W) {1'b0}}, HALF_B64_INT[ENTRY_W-1:0]
  };
  localparam [BEAT_ADDR_W-1:0] HALF_B32_BEATS = {
    {(BEAT_ADDR_W - ENTRY_W) {1'b0}}, HALF_B32_INT[ENTRY_W-1:0]
  };

  reg [BEAT_ADDR_W-1:0] xl_addr_reg;
  reg [ENTRY_W:0] xl_left_reg;
  reg [ENTRY_W-1:0] xl_entry_reg;
  reg [BEAT_ADDR_W-1:0] xo_addr_reg;
  reg [ENTRY_W:0] xo_left_reg;
  reg [ENTRY_W-1:0] xo_entry_reg;
  reg xo_valid_reg;
  reg [PORT_W-1:0] xl_port_reg;

  wire [2:0] epb_log = narrow ? 3'd3 : 3'd2;
  wire [3:0] xl_boundary = 4'd8 - {1'b0, xl_addr_reg[2:0]};
  wire [7:0] xl_cap = {4'd0, xl_boundary} << epb_log;
  wire xl_short = xl_left_reg < {{(ENTRY_W - 7) {1'b0}}, xl_cap};
  wire [6:0] xl_entries = xl_short ? xl_left_reg[6:0] : xl_cap[6:0];
  wire [6:0] xl_round = xl_entries + (narrow ? 7'd7 : 7'd3);
  wire [3:0] xl_beats = narrow ? xl_round[6:3] : xl_round[5:2];
  wire xl_push = xl_busy_reg && xch_ready[xl_port_reg];
  wire xl_take = s_xload_valid && s_xload_ready && !abort;
  wire xl_last = (xl_left_reg == {{(ENTRY_W - 6) {1'b0}}, xl_entries});

  // Split a load from entry 0 that passes the middle of the tile
  wire xl_split = (s_xload_base == {ENTRY_W{1'b0}}) && (s_xload_count > HALF);
  wire [BEAT_ADDR_W-1:0] xl_half_beats = narrow ? HALF_B32_BEATS : HALF_B64_BEATS;

  // Advance the current part by the chunk just dealt
  wire [BEAT_ADDR_W-1:0] xl_addr_step = xl_addr_reg + {{(BEAT_ADDR_W - 4) {1'b0}}, xl_beats};
  wire [ENTRY_W:0] xl_left_step = xl_left_reg - {{(ENTRY_W - 6) {1'b0}}, xl_entries};
  wire [ENTRY_W-1:0] xl_entry_step = xl_entry_reg + {{(ENTRY_W - 7) {1'b0}}, xl_entries};

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      xl_busy_reg <= 1'b0;
      xl_port_reg <= {PORT_W{1'b0}};
    end else if (xl_take) begin
      xl_busy_reg <= (s_xload_count != {ENTRY_W{1'b0}});
    end else if (xl_push) begin
      xl_busy_reg <= !xl_last || xo_valid_reg;
      xl_port_reg <= (xl_port_reg == LAST_PORT) ? {PORT_W{1'b0}} : xl_port_reg + 1'b1;
    end
  end

  // Track the part waiting to be cut
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      xo_valid_reg <= 1'b0;
    end else if (xl_take) begin
      xo_valid_reg <= xl_split;
    end else if (xl_push) begin
      xo_valid_reg <= xo_valid_reg && !xl_last;
    end
  end

  // Reset the address and count, because they size every chunk and the
  // busy flag compares with them
  always @(posedge clk) begin
    if (!rst_n) begin
      xl_addr_reg <= {BEAT_ADDR_W{1'b0}};
      xl_left_reg <= {(ENTRY_W + 1) {1'b0}};
      xo_addr_reg <= {BEAT_ADDR_W{1'b0}};
      xo_left_reg <= {(ENTRY_W + 1) {1'b0}};
    end else if (xl_take) begin
      xl_addr_reg <= s_xload_addr[`MW_AXI_ADDR_W-1:5];
      xl_left_reg <= xl_split ? {1'b0, HALF} : {1'b0, s_xload_count};
      if (xl_split) begin
        xo_addr_reg <= s_xload_addr[`MW_AXI_ADDR_W-1:5] + xl_half_beats;
        xo_left_reg <= {1'b0, s_xload_count} - {1'b0, HALF};
      end
    end else if (xl_push && xo_valid_reg) begin
      xl_addr_reg <= xo_addr_reg;
      xl_left_reg <= xo_left_reg;
      xo_addr_reg <= xl_addr_step;
      xo_left_reg <= xl_left_step;
    end else if (xl_push) begin
      xl_addr_reg <= xl_addr_step;
      xl_left_reg <= xl_left_step;
    end
  end

  // Choose the next entries
  reg  [ENTRY_W-1:0] xl_entry_next;
  reg  [ENTRY_W-1:0] xo_entry_next;
  wire [ENTRY_W-1:0] xl_entry_gated;
  wire [ENTRY_W-1:0] xo_entry_gated;

  always @* begin
    xl_entry_next = xl_entry_reg;
    xo_entry_next = xo_entry_reg;
    if (xl_take) begin
      xl_entry_next = s_xload_base;
      if (xl_split) xo_entry_next = HALF;
    end else if (xl_push && xo_valid_reg) begin
      xl_entry_next = xo_entry_reg;
      xo_entry_next = xl_entry_step;
    end else if (xl_push) begin
      xl_entry_next = xl_entry_step;
    end
  end

  // Reset the entries through gate cells of their own
  // The x buffer decodes the half of each beat's entry into its ready, so an
  // entry must be known from reset on. Synthesis combines the old entry with
  // its inverse in the next entry, and with the reset folded into that logic
  // a gate-level run keeps an unknown entry bit through reset and every load.
  mw_reset_gate #(
      .WIDTH(2 * ENTRY_W)
  ) u_entry_reset (
      .rst_n(rst_n),
      .d    ({xo_entry_next, xl_entry_next}),
      .q    ({xo_entry_gated, xl_entry_gated})
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      xl_entry_reg <= {ENTRY_W{1'b0}};
      xo_entry_reg <= {ENTRY_W{1'b0}};
    end else begin
      xl_entry_reg <= xl_entry_gated;
      xo_entry_reg <= xo_entry_gated;
    end
  end

  assign s_xload_ready = rst_n && (!xl_busy_reg || abort);
  assign xch_addr = {xl_addr_reg, 5'd0};
  assign xch_beats = xl_beats;
  assign xch_entry = xl_entry_reg;
  assign xch_entries = xl_entries;

  // Cut y_old reads into chunks in port order
  reg                    yl_busy_reg;
  reg  [BEAT_ADDR_W-1:0] yl_addr_reg;
  reg  [            3:0] yl_left_reg;
  reg  [     PORT_W-1:0] yl_port_reg;
  reg  [     PORT_W-1:0] yr_port_reg;

  wire [            3:0] yl_boundary = 4'd8 - {1'b0, yl_addr_reg[2:0]};
  wire [            3:0] yl_beats = (yl_left_reg < yl_boundary) ? yl_left_reg : yl_boundary;
  wire                   yl_push = yl_busy_reg && ych_ready[yl_port_reg];
  wire                   yl_take = s_yold_req_valid && s_yold_req_ready && !abort;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      yl_busy_reg <= 1'b0;
      yl_port_reg <= {PORT_W{1'b0}};
    end else if (yl_take) begin
      yl_busy_reg <= (s_yold_req_beats != 4'd0);
    end else if (yl_push) begin
      yl_busy_reg <= (yl_left_reg != yl_beats);
      yl_port_reg <= (yl_port_reg == LAST_PORT) ? {PORT_W{1'b0}} : yl_port_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      yl_addr_reg <= {BEAT_ADDR_W{1'b0}};
      yl_left_reg <= 4'd0;
    end else if (yl_take) begin
      yl_addr_reg <= s_yold_req_addr[`MW_AXI_ADDR_W-1:5];
      yl_left_reg <= s_yold_req_beats;
    end else if (yl_push) begin
      yl_addr_reg <= yl_addr_reg + {{(BEAT_ADDR_W - 4) {1'b0}}, yl_beats};
      yl_left_reg <= yl_left_reg - yl_beats;
    end
  end

  assign s_yold_req_ready = rst_n && (!yl_busy_reg || abort);
  assign ych_addr = {yl_addr_reg, 5'd0};
  assign ych_beats = yl_beats;

  // Return y_old beats in the order the chunks were dealt
  wire yr_pop = m_yold_rsp_valid && m_yold_rsp_ready;

  always @(posedge clk) begin
    if (!rst_n || abort) yr_port_reg <= {PORT_W{1'b0}};
    else if (yr_pop && yst_last[yr_port_reg])
      yr_port_reg <= (yr_port_reg == LAST_PORT) ? {PORT_W{1'b0}} : yr_port_reg + 1'b1;
  end

  assign m_yold_rsp_valid = yst_valid[yr_port_reg] && !abort;
  assign m_yold_rsp_data  = yst_data[yr_port_reg*`MW_AXI_DATA_W+:`MW_AXI_DATA_W];
  assign m_yold_rsp_err   = yst_err[yr_port_reg];

  genvar q;
  generate
    for (q = 0; q < RD_PORTS; q = q + 1) begin : g_deal
      assign xch_valid[q] = xl_busy_reg && (xl_port_reg == q);
      assign ych_valid[q] = yl_busy_reg && (yl_port_reg == q);
      assign yst_ready[q] = yr_pop && (yr_port_reg == q);
    end
  endgenerate

  // Report the first read error of a job
  reg                          err_valid_reg;
  reg     [               3:0] err_port_reg;
  reg     [`MW_AXI_ADDR_W-1:0] err_addr_reg;
  reg                          err_seen_reg;
  reg     [      RD_PORTS-1:0] err_hit;
  reg     [               3:0] err_port;
  reg     [`MW_AXI_ADDR_W-1:0] err_addr;
  integer                      j;

  always @(*) begin
    err_port = 4'd0;
    err_addr = {`MW_AXI_ADDR_W{1'b0}};
    for (j = 0; j < RD_PORTS; j = j + 1) begin
      err_hit[j] = rsp_valid[j] && rsp_err[j] && (rsp_client[j*CLIENT_W+:CLIENT_W] != CL_DSC_ID);
    end
    for (j = RD_PORTS - 1; j >= 0; j = j - 1) begin
      if (err_hit[j]) begin
        err_port = j[3:0];
        err_addr = rsp_addr[j*`MW_AXI_ADDR_W+:`MW_AXI_ADDR_W];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      err_valid_reg <= 1'b0;
      err_seen_reg  <= 1'b0;
    end else begin
      err_valid_reg <= (|err_hit) && !err_seen_reg;
      if (|err_hit) err_seen_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      err_port_reg <= 4'd0;
      err_addr_reg <= {`MW_AXI_ADDR_W{1'b0}};
    end else if ((|err_hit) && !err_seen_reg && !abort) begin
      err_port_reg <= err_port;
      err_addr_reg <= err_addr;
    end
  end

  assign m_rd_err_valid = err_valid_reg;
  assign m_rd_err_port  = err_port_reg;
  assign m_rd_err_addr  = err_addr_reg;

  // Idle when nothing is outstanding or buffered
  reg idle_reg;

  always @(posedge clk) begin
    if (!rst_n) idle_reg <= 1'b1;
    else
      idle_reg <= (&port_empty) && (&stream_empty) && dsc_empty && tbl_empty &&
          !xl_busy_reg && !yl_busy_reg;
  end

  assign idle = idle_reg;

  // Requests are beat aligned
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, s_xload_addr[4:0], s_yold_req_addr[4:0], xl_round[1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
