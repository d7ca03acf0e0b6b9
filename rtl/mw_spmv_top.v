// Mweru-SpMV top level

`include "mw_defs.vh"

module mw_spmv_top #(
`ifdef MW_BUILD_SMALL
    parameter integer LANES        = `MW_SMALL_LANES,
    parameter integer RD_PORTS     = `MW_SMALL_RD_PORTS,
    parameter integer TILE_ENTRIES = `MW_SMALL_TILE
`else
    parameter integer LANES        = `MW_LARGE_LANES,
    parameter integer RD_PORTS     = `MW_LARGE_RD_PORTS,
    parameter integer TILE_ENTRIES = `MW_LARGE_TILE
`endif
) (
    input wire clk,
    input wire rst_n,
    input wire test_en,

    // APB4 subordinate
    input  wire                      s_apb_psel,
    input  wire                      s_apb_penable,
    input  wire                      s_apb_pwrite,
    input  wire [`MW_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [`MW_APB_DATA_W-1:0] s_apb_pwdata,
    input  wire [               3:0] s_apb_pstrb,
    input  wire [               2:0] s_apb_pprot,
    output wire [`MW_APB_DATA_W-1:0] s_apb_prdata,
    output wire                      s_apb_pready,
    output wire                      s_apb_pslverr,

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
    input  wire [  RD_PORTS*`MW_AXI_ID_W-1:0] m_axi_rd_rid,

    // AXI4 write manager
    output wire                      m_axi_wr_awvalid,
    input  wire                      m_axi_wr_awready,
    output wire [`MW_AXI_ADDR_W-1:0] m_axi_wr_awaddr,
    output wire [ `MW_AXI_LEN_W-1:0] m_axi_wr_awlen,
    output wire [               2:0] m_axi_wr_awsize,
    output wire [               1:0] m_axi_wr_awburst,
    output wire [  `MW_AXI_ID_W-1:0] m_axi_wr_awid,
    output wire [               3:0] m_axi_wr_awcache,
    output wire [               2:0] m_axi_wr_awprot,
    output wire                      m_axi_wr_awlock,
    output wire [               3:0] m_axi_wr_awqos,
    output wire                      m_axi_wr_wvalid,
    input  wire                      m_axi_wr_wready,
    output wire [`MW_AXI_DATA_W-1:0] m_axi_wr_wdata,
    output wire [`MW_AXI_STRB_W-1:0] m_axi_wr_wstrb,
    output wire                      m_axi_wr_wlast,
    input  wire                      m_axi_wr_bvalid,
    output wire                      m_axi_wr_bready,
    input  wire [               1:0] m_axi_wr_bresp,
    input  wire [  `MW_AXI_ID_W-1:0] m_axi_wr_bid,

    // Interrupt and Q-channel
    output wire irq,
    input  wire qreq_n,
    output wire qaccept_n,
    output wire qdeny,
    output wire qactive
);

  // Refuse any build but the two shipped ones
  localparam LARGE_BUILD = (LANES == `MW_LARGE_LANES) && (RD_PORTS == `MW_LARGE_RD_PORTS) &&
      (TILE_ENTRIES == `MW_LARGE_TILE);
  localparam SMALL_BUILD = (LANES == `MW_SMALL_LANES) && (RD_PORTS == `MW_SMALL_RD_PORTS) &&
      (TILE_ENTRIES == `MW_SMALL_TILE);

  generate
    if (!LARGE_BUILD && !SMALL_BUILD) begin : g_unsupported_build
      $fatal(1, "mw_spmv_top: only the large and small builds are supported");
    end
  endgenerate

  localparam integer ROW_W = `MW_ROW_W;
  localparam integer XA_W = `MW_XADDR_W;
  localparam integer FP_W = `MW_FP_W;
  localparam integer AW = `MW_AXI_ADDR_W;
  localparam integer DW = `MW_AXI_DATA_W;
  localparam integer CW = `MW_CNT_W;
  localparam integer WIN_W = `MW_STR_WIN_W;
  localparam integer STR_W = `MW_STR_W;
  localparam integer LJOB_W = `MW_LJOB_W;
  localparam integer ECC_CNT_W = `MW_ECC_CNT_W;

  // Settings from the registers
  wire [                       31:0] axi_attr;
  wire [                       31:0] timeout;
  wire                               sleep_en;

  // Job settings from the sequencer
  wire                               job_prec;
  wire                               job_fmt;
  wire [                   FP_W-1:0] job_alpha;
  wire [                   FP_W-1:0] job_beta;
  wire [           `MW_JOB_ID_W-1:0] job_id;
  wire                               abort;

  // Fatal stop and the transfer watches
  wire                               stop;
  wire                               wr_head_record;
  wire                               wr_head_slot;
  wire                               dsc_port_step;
  wire                               wr_port_step;

  // Descriptor client
  wire                               dsc_req_valid;
  wire                               dsc_req_ready;
  wire [                     AW-1:0] dsc_req_addr;
  wire                               dsc_rsp_valid;
  wire                               dsc_rsp_ready;
  wire [                     DW-1:0] dsc_rsp_data;
  wire                               dsc_rsp_err;
  wire                               dsc_rsp_last;

  // Job hand-off and end
  wire                               job_valid;
  wire                               job_ready;
  wire [           `MW_JOB_ID_W-1:0] job_hand_id;
  wire [                       31:0] job_tag;
  wire                               job_hand_prec;
  wire                               job_hand_fmt;
  wire [              `MW_DIM_W-1:0] job_m;
  wire [              `MW_DIM_W-1:0] job_n;
  wire [              `MW_DIM_W-1:0] job_h;
  wire [              `MW_DIM_W-1:0] job_w;
  wire [                   FP_W-1:0] job_hand_alpha;
  wire [                   FP_W-1:0] job_hand_beta;
  wire [                     AW-1:0] job_xaddr;
  wire [                     AW-1:0] job_yaddr;
  wire [                     AW-1:0] job_ltaddr;
  wire [                     AW-1:0] job_ttaddr;
  wire                               end_valid;
  wire                               end_ready;
  wire [           `MW_JOB_ID_W-1:0] end_id;
  wire [           `MW_STATUS_W-1:0] end_status;
  wire [                        7:0] end_unit;
  wire [           `MW_DETAIL_W-1:0] end_detail;
  wire [                       63:0] end_nnz;
  wire                               abort_req;
  wire [           `MW_STATUS_W-1:0] abort_status;
  wire                               fatal;

  // Record write and write tracking
  wire                               rec_valid;
  wire                               rec_ready;
  wire [                     AW-1:0] rec_addr;
  wire [                     DW-1:0] rec_data;
  wire                               rec_bvalid;
  wire                               rec_berr;
  wire [                        1:0] wr_busy;
  wire [                        1:0] wr_error;
  wire [                        1:0] wr_clear;

  // Table client
  wire                               tbl_req_valid;
  wire                               tbl_req_ready;
  wire [                     AW-1:0] tbl_req_addr;
  wire [                        3:0] tbl_req_beats;
  wire                               tbl_rsp_valid;
  wire                               tbl_rsp_ready;
  wire [                     DW-1:0] tbl_rsp_data;
  wire                               tbl_rsp_err;
  wire                               tbl_rsp_last;

  // Stream bases and credits
  wire                               lane_valid;
  wire                               lane_ready;
  wire [                        3:0] lane_index;
  wire [                     AW-1:0] lane_val_addr;
  wire [                     AW-1:0] lane_idx_addr;
  wire [                     AW-1:0] lane_str_addr;
  wire                               credit_valid;
  wire                               credit_ready;
  wire [               LANES*CW-1:0] credit_nnz;
  wire [               LANES*CW-1:0] credit_str;
  wire                               credit_last;

  // x load
  wire                               xload_valid;
  wire                               xload_ready;
  wire [                     AW-1:0] xload_addr;
  wire [                   XA_W-1:0] xload_count;
  wire [                   XA_W-1:0] xload_base;
  wire                               xload_done;
  wire [                   XA_W-1:0] xext_lo;
  wire [                   XA_W-1:0] xext_hi;
  wire [               RD_PORTS-1:0] xld_valid;
  wire [               RD_PORTS-1:0] xld_ready;
  wire [            RD_PORTS*DW-1:0] xld_data;
  wire [          RD_PORTS*XA_W-1:0] xld_entry;
  wire [             RD_PORTS*4-1:0] xld_count;

  // Decoder tiles, row tiles, row marks
  wire                               dtile_valid;
  wire                               dtile_ready;
  wire [               LANES*CW-1:0] dtile_nnz;
  wire [               LANES*CW-1:0] dtile_str;
  wire [                  ROW_W-1:0] dtile_rows;
  wire [                   XA_W-1:0] dtile_width;
  wire [                   XA_W-1:0] dtile_xbase;
  wire                               dtile_first_col;
  wire                               dtile_last_col;
  wire                               ytile_valid;
  wire                               ytile_ready;
  wire [                  ROW_W-1:0] ytile_rows;
  wire [                     AW-1:0] ytile_addr;
  wire [                       31:0] ytile_cols;
  wire                               ytile_last_job;
  wire                               ytile_issued;
  wire                               rmark_valid;
  wire                               rmark_ready;
  wire [                  ROW_W-1:0] rmark_upto;
  wire [                  LANES-1:0] rmark_set;
  wire [            LANES*ROW_W-1:0] rmark_row;
  wire                               rmark_final;
  wire                               order_valid;
  wire [                  LANES-1:0] order_mask;
  wire [                  LANES-1:0] order_start;
  wire [                  LANES-1:0] order_phase;
  wire [            LANES*ROW_W-1:0] order_row;
  wire                               order_tile_end;

  // y_old client
  wire                               yold_req_valid;
  wire                               yold_req_ready;
  wire [                     AW-1:0] yold_req_addr;
  wire [                        3:0] yold_req_beats;
  wire                               yold_rsp_valid;
  wire                               yold_rsp_ready;
  wire [                     DW-1:0] yold_rsp_data;
  wire                               yold_rsp_err;

  // Write bursts
  wire                               wb_valid;
  wire                               wb_ready;
  wire [                     AW-1:0] wb_addr;
  wire [                        2:0] wb_len;
  wire                               wb_last_of_job;
  wire                               wbd_valid;
  wire                               wbd_ready;
  wire [                     DW-1:0] wbd_data;
  wire [         `MW_AXI_STRB_W-1:0] wbd_strb;
  wire                               wbd_last;

  // Per-lane streams
  wire [                  LANES-1:0] val_valid;
  wire [                  LANES-1:0] val_ready;
  wire [             LANES*FP_W-1:0] val_data;
  wire [                  LANES-1:0] idx_valid;
  wire [                  LANES-1:0] idx_ready;
  wire [        LANES*`MW_COL_W-1:0] idx_data;
  wire [            LANES*WIN_W-1:0] str_count;
  wire [LANES*STR_W*`MW_STR_WIN-1:0] str_data;
  wire [            LANES*WIN_W-1:0] str_pop;
  wire [                  LANES-1:0] ljob_valid;
  wire [                  LANES-1:0] ljob_ready;
  wire [           LANES*LJOB_W-1:0] ljob_data;
  wire [                  LANES-1:0] xreq_valid;
  wire [                  LANES-1:0] xreq_ready;
  wire [             LANES*XA_W-1:0] xreq_addr;
  wire [                  LANES-1:0] xrsp_valid;
  wire [                  LANES-1:0] xrsp_ready;
  wire [             LANES*FP_W-1:0] xrsp_data;
  wire [                  LANES-1:0] prod_valid;
  wire [                  LANES-1:0] prod_ready;
  wire [             LANES*FP_W-1:0] prod_data;
  wire [            LANES*ROW_W-1:0] prod_row;
  wire [                  LANES-1:0] prod_first;
  wire [                  LANES-1:0] prod_last;
  wire [                  LANES-1:0] prod_tile_end;
  wire [                  LANES-1:0] upd_valid;
  wire [                  LANES-1:0] upd_ready;
  wire [             LANES*FP_W-1:0] upd_data;
  wire [            LANES*ROW_W-1:0] upd_row;
  wire [                  LANES-1:0] upd_tile_end;
  wire [                  LANES-1:0] comb_valid;
  wire [                  LANES-1:0] comb_ready;
  wire [             LANES*FP_W-1:0] comb_data;
  wire [            LANES*ROW_W-1:0] comb_row;
  wire [                  LANES-1:0] comb_tile_end;
  wire                               order_ready;
  wire                               comb_idle;
  wire [                  LANES-1:0] lane_tile_checked;
  wire [                  LANES-1:0] lane_tile_done;
  wire [                  LANES-1:0] lane_fire;
  wire [                  LANES-1:0] lane_err;

  // Errors and idle
  wire                               rd_err_valid;
  wire [                        3:0] rd_err_port;
  wire [                     AW-1:0] rd_err_addr;
  wire                               dec_err_valid;
  wire [                        3:0] dec_err_lane;
  wire                               yecc_err;
  wire [                   XA_W-1:0] yecc_err_entry;

  // SECDED
  wire [                        1:0] xecc_inject;
  wire [                        1:0] yecc_inject;
  wire [          `MW_ECC_BIT_W-1:0] ecc_inject_bit0;
  wire [          `MW_ECC_BIT_W-1:0] ecc_inject_bit1;
  wire [              `MW_ROW_W-1:0] ecc_inject_entry;
  wire                               yinject_done;
  wire [              ECC_CNT_W-1:0] yecc_corr;
  wire [                       95:0] wr_err_addr;
  wire                               fetch_idle;
  wire                               decode_idle;
  wire [                  LANES-1:0] lane_idle;
  wire [                  LANES-1:0] racc_idle;
  wire                               xbuf_idle;
  wire                               xbuf_ecc_inject_done;
  wire [              ECC_CNT_W-1:0] xbuf_ecc_corr;
  wire                               xbuf_ecc_err_valid;
  wire [                   XA_W-1:0] xbuf_ecc_err_entry;
  wire                               ybuf_idle;
  wire                               wr_idle;

  // Counter events
  wire [                  LANES-1:0] lane_busy;
  wire [       LANES*`MW_LCYC_W-1:0] lane_cycle_class;
  wire [              ECC_CNT_W-1:0] xbuf_ecc_uncorr;
  wire [              ECC_CNT_W-1:0] yecc_uncorr;

  // Unit clock gates, one per unit and one per lane with its accumulator
  localparam integer UNITS = LANES + 6;
  localparam integer UNIT_FETCH = 0;
  localparam integer UNIT_DECODE = 1;
  localparam integer UNIT_COMB = 2;
  localparam integer UNIT_XBUF = 3;
  localparam integer UNIT_YBUF = 4;
  localparam integer UNIT_WR = 5;
  localparam integer UNIT_LANE = 6;

  wire [UNITS-1:0] unit_idle;
  wire [UNITS-1:0] unit_wake;
  wire [UNITS-1:0] unit_en;
  wire [UNITS-1:0] unit_clk;

  genvar unit;
  generate
    for (unit = 0; unit < UNITS; unit = unit + 1) begin : g_gate
      mw_clk_gate u_gate (
          .clk    (clk),
          .en     (unit_en[unit]),
          .test_en(test_en),
          .gclk   (unit_clk[unit])
      );
    end
  endgenerate

  // Buffer the abort broadcast per unit
  wire             abort_ctl;
  wire             abort_fetch;
  wire             abort_decode;
  wire             abort_comb;
  wire             abort_xbuf;
  wire             abort_ybuf;
  wire [LANES-1:0] abort_lane;

  mw_fanout_buf u_abort_ctl (
      .a(abort),
      .y(abort_ctl)
  );
  mw_fanout_buf u_abort_fetch (
      .a(abort),
      .y(abort_fetch)
  );
  mw_fanout_buf u_abort_decode (
      .a(abort),
      .y(abort_decode)
  );
  mw_fanout_buf u_abort_comb (
      .a(abort),
      .y(abort_comb)
  );
  mw_fanout_buf u_abort_xbuf (
      .a(abort),
      .y(abort_xbuf)
  );
  mw_fanout_buf u_abort_ybuf (
      .a(abort),
      .y(abort_ybuf)
  );

  // Mark progress of the descriptor port and the write port
  assign dsc_port_step = (m_axi_rd_arvalid[0] && m_axi_rd_arready[0]) ||
      (m_axi_rd_rvalid[0] && m_axi_rd_rready[0]);
  assign wr_port_step = (m_axi_wr_awvalid && m_axi_wr_awready) ||
      (m_axi_wr_wvalid && m_axi_wr_wready) || (m_axi_wr_bvalid && m_axi_wr_bready);

  // Wake a unit on any transfer or abort at its inputs
  // A unit counts as idle only when it also drives no valid and no pulse. The
  // y buffer is not idle until it takes a row tile again, which holds its
  // clock through the tag sweep after reset and at each tag wrap. Both
  // buffers also wake at a job start, where they sample SLEEP_EN.
  assign unit_wake[UNIT_FETCH] = abort_ctl || dsc_req_valid || tbl_req_valid || lane_valid ||
      credit_valid || xload_valid || yold_req_valid || (|m_axi_rd_rvalid) || (|str_pop);
  assign unit_idle[UNIT_FETCH] = fetch_idle && !(|m_axi_rd_arvalid) && !dsc_rsp_valid &&
      !tbl_rsp_valid && !(|xld_valid) && !yold_rsp_valid && !(|val_valid) && !(|idx_valid) &&
      !(|str_count) && !rd_err_valid;

  assign unit_wake[UNIT_DECODE] = abort_ctl || dtile_valid;
  assign unit_idle[UNIT_DECODE] = decode_idle && !(|ljob_valid) && !rmark_valid && !order_valid &&
      !dec_err_valid && !(|str_pop);

  assign unit_wake[UNIT_COMB] = abort_ctl || (|upd_valid) || order_valid;
  assign unit_idle[UNIT_COMB] = comb_idle && !(|comb_valid);

  assign unit_wake[UNIT_XBUF] = abort_ctl || (job_valid && job_ready) || (|xreq_valid) ||
      (xload_valid && xload_ready) || (|xld_valid);
  assign unit_idle[UNIT_XBUF] = xbuf_idle && !(|xrsp_valid) && !xload_done &&
      !xbuf_ecc_inject_done && !(|xbuf_ecc_corr) && !(|xbuf_ecc_uncorr) && !xbuf_ecc_err_valid;

  assign unit_wake[UNIT_YBUF] = abort_ctl || (job_valid && job_ready) || ytile_valid ||
      (|comb_valid) || rmark_valid || yold_rsp_valid;
  assign unit_idle[UNIT_YBUF] = ybuf_idle && ytile_ready && !ytile_issued && !yold_req_valid &&
      !wb_valid && !wbd_valid && !yinject_done && !(|yecc_corr) && !(|yecc_uncorr) && !yecc_err;

  assign unit_wake[UNIT_WR] = wb_valid || wbd_valid || rec_valid || m_axi_wr_bvalid || (|wr_clear);
  assign unit_idle[UNIT_WR] = wr_idle && !m_axi_wr_awvalid && !m_axi_wr_wvalid && !rec_bvalid;

  // Command processor
  mw_cmd #(
      .LANES       (LANES),
      .RD_PORTS    (RD_PORTS),
      .TILE_ENTRIES(TILE_ENTRIES),
      .UNITS       (UNITS)
  ) u_cmd (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_apb_psel        (s_apb_psel),
      .s_apb_penable     (s_apb_penable),
      .s_apb_pwrite      (s_apb_pwrite),
      .s_apb_paddr       (s_apb_paddr),
      .s_apb_pwdata      (s_apb_pwdata),
      .s_apb_pstrb       (s_apb_pstrb),
      .s_apb_pprot       (s_apb_pprot),
      .s_apb_prdata      (s_apb_prdata),
      .s_apb_pready      (s_apb_pready),
      .s_apb_pslverr     (s_apb_pslverr),
      .irq               (irq),
      .qreq_n            (qreq_n),
      .qaccept_n         (qaccept_n),
      .qdeny             (qdeny),
      .qactive           (qactive),
      .m_dsc_req_valid   (dsc_req_valid),
      .m_dsc_req_ready   (dsc_req_ready),
      .m_dsc_req_addr    (dsc_req_addr),
      .s_dsc_rsp_valid   (dsc_rsp_valid),
      .s_dsc_rsp_ready   (dsc_rsp_ready),
      .s_dsc_rsp_data    (dsc_rsp_data),
      .s_dsc_rsp_err     (dsc_rsp_err),
      .s_dsc_rsp_last    (dsc_rsp_last),
      .m_job_valid       (job_valid),
      .m_job_ready       (job_ready),
      .m_job_id          (job_hand_id),
      .m_job_tag         (job_tag),
      .m_job_prec        (job_hand_prec),
      .m_job_fmt         (job_hand_fmt),
      .m_job_m           (job_m),
      .m_job_n           (job_n),
      .m_job_h           (job_h),
      .m_job_w           (job_w),
      .m_job_alpha       (job_hand_alpha),
      .m_job_beta        (job_hand_beta),
      .m_job_xaddr       (job_xaddr),
      .m_job_yaddr       (job_yaddr),
      .m_job_ltaddr      (job_ltaddr),
      .m_job_ttaddr      (job_ttaddr),
      .s_end_valid       (end_valid),
      .s_end_ready       (end_ready),
      .s_end_id          (end_id),
      .s_end_status      (end_status),
      .s_end_unit        (end_unit),
      .s_end_detail      (end_detail),
      .s_end_nnz         (end_nnz),
      .m_abort_req       (abort_req),
      .m_abort_status    (abort_status),
      .s_fatal           (fatal),
      .s_abort           (abort_ctl),
      .m_rec_valid       (rec_valid),
      .m_rec_ready       (rec_ready),
      .m_rec_addr        (rec_addr),
      .m_rec_data        (rec_data),
      .s_rec_bvalid      (rec_bvalid),
      .s_rec_berr        (rec_berr),
      .s_wr_head_record  (wr_head_record),
      .s_wr_head_slot    (wr_head_slot),
      .s_wr_busy         (wr_busy),
      .s_wr_error        (wr_error),
      .s_wr_err_addr     (wr_err_addr),
      .m_wr_clear        (wr_clear),
      .s_rd_beats        (m_axi_rd_rvalid & m_axi_rd_rready),
      .s_wr_beat         (m_axi_wr_wvalid & m_axi_wr_wready),
      .s_lane_busy       (lane_busy),
      .s_lane_class      (lane_cycle_class),
      .s_xecc_corr       (xbuf_ecc_corr),
      .s_yecc_corr       (yecc_corr),
      .s_xecc_uncorr     (xbuf_ecc_uncorr),
      .s_yecc_uncorr     (yecc_uncorr),
      .s_xecc_err        (xbuf_ecc_err_valid),
      .s_yecc_err        (yecc_err),
      .s_xinject_done    (xbuf_ecc_inject_done),
      .s_yinject_done    (yinject_done),
      .m_xecc_inject     (xecc_inject),
      .m_yecc_inject     (yecc_inject),
      .m_ecc_inject_bit0 (ecc_inject_bit0),
      .m_ecc_inject_bit1 (ecc_inject_bit1),
      .m_ecc_inject_entry(ecc_inject_entry),
      .axi_attr          (axi_attr),
      .timeout           (timeout),
      .sleep_en          (sleep_en),
      .s_rd_idle         (fetch_idle),
      .s_wr_idle         (wr_idle),
      .s_dsc_port_step   (dsc_port_step),
      .s_wr_port_step    (wr_port_step),
      .m_stop            (stop),
      .s_unit_idle       (unit_idle),
      .s_unit_wake       (unit_wake),
      .s_lanes_idle      (&lane_idle),
      .m_unit_en         (unit_en)
  );

  // Job sequencer
  mw_seq #(
      .LANES       (LANES),
      .RD_PORTS    (RD_PORTS),
      .TILE_ENTRIES(TILE_ENTRIES)
  ) u_seq (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_job_valid        (job_valid),
      .s_job_ready        (job_ready),
      .s_job_id           (job_hand_id),
      .s_job_tag          (job_tag),
      .s_job_prec         (job_hand_prec),
      .s_job_fmt          (job_hand_fmt),
      .s_job_m            (job_m),
      .s_job_n            (job_n),
      .s_job_h            (job_h),
      .s_job_w            (job_w),
      .s_job_alpha        (job_hand_alpha),
      .s_job_beta         (job_hand_beta),
      .s_job_xaddr        (job_xaddr),
      .s_job_yaddr        (job_yaddr),
      .s_job_ltaddr       (job_ltaddr),
      .s_job_ttaddr       (job_ttaddr),
      .m_end_valid        (end_valid),
      .m_end_ready        (end_ready),
      .m_end_id           (end_id),
      .m_end_status       (end_status),
      .m_end_unit         (end_unit),
      .m_end_detail       (end_detail),
      .m_end_nnz          (end_nnz),
      .s_abort_req        (abort_req),
      .s_abort_status     (abort_status),
      .m_fatal            (fatal),
      .timeout            (timeout),
      .m_tbl_req_valid    (tbl_req_valid),
      .m_tbl_req_ready    (tbl_req_ready),
      .m_tbl_req_addr     (tbl_req_addr),
      .m_tbl_req_beats    (tbl_req_beats),
      .s_tbl_rsp_valid    (tbl_rsp_valid),
      .s_tbl_rsp_ready    (tbl_rsp_ready),
      .s_tbl_rsp_data     (tbl_rsp_data),
      .s_tbl_rsp_err      (tbl_rsp_err),
      .s_tbl_rsp_last     (tbl_rsp_last),
      .m_lane_valid       (lane_valid),
      .m_lane_ready       (lane_ready),
      .m_lane_index       (lane_index),
      .m_lane_val_addr    (lane_val_addr),
      .m_lane_idx_addr    (lane_idx_addr),
      .m_lane_str_addr    (lane_str_addr),
      .m_credit_valid     (credit_valid),
      .m_credit_ready     (credit_ready),
      .m_credit_nnz       (credit_nnz),
      .m_credit_str       (credit_str),
      .m_credit_last      (credit_last),
      .m_xload_valid      (xload_valid),
      .m_xload_ready      (xload_ready),
      .m_xload_addr       (xload_addr),
      .m_xload_count      (xload_count),
      .m_xload_base       (xload_base),
      .s_xload_done       (xload_done),
      .m_xext_lo          (xext_lo),
      .m_xext_hi          (xext_hi),
      .m_dtile_valid      (dtile_valid),
      .m_dtile_ready      (dtile_ready),
      .m_dtile_nnz        (dtile_nnz),
      .m_dtile_str        (dtile_str),
      .m_dtile_rows       (dtile_rows),
      .m_dtile_width      (dtile_width),
      .m_dtile_xbase      (dtile_xbase),
      .m_dtile_first_col  (dtile_first_col),
      .m_dtile_last_col   (dtile_last_col),
      .m_ytile_valid      (ytile_valid),
      .m_ytile_ready      (ytile_ready),
      .m_ytile_rows       (ytile_rows),
      .m_ytile_addr       (ytile_addr),
      .m_ytile_cols       (ytile_cols),
      .m_ytile_last_job   (ytile_last_job),
      .s_ytile_issued     (ytile_issued),
      .s_lane_tile_checked(lane_tile_checked),
      .s_lane_tile_done   (lane_tile_done),
      .s_lane_fire        (lane_fire),
      .m_lane_busy        (lane_busy),
      .s_rd_err_valid     (rd_err_valid),
      .s_rd_err_port      (rd_err_port),
      .s_rd_err_addr      (rd_err_addr),
      .s_dec_err_valid    (dec_err_valid),
      .s_dec_err_lane     (dec_err_lane),
      .s_lane_err         (lane_err),
      .s_xecc_err_valid   (xbuf_ecc_err_valid),
      .s_xecc_err_entry   (xbuf_ecc_err_entry),
      .s_yecc_err_valid   (yecc_err),
      .s_yecc_err_entry   (yecc_err_entry),
      .job_prec           (job_prec),
      .job_fmt            (job_fmt),
      .job_alpha          (job_alpha),
      .job_beta           (job_beta),
      .job_id             (job_id),
      .abort              (abort),
      .s_fetch_idle       (fetch_idle),
      .s_decode_idle      (decode_idle),
      .s_lane_idle        (lane_idle),
      .s_racc_idle        (racc_idle & {LANES{comb_idle}}),
      .s_xbuf_idle        (xbuf_idle),
      .s_ybuf_idle        (ybuf_idle),
      .s_wr_idle          (wr_idle),
      .s_rd_beat          (|(m_axi_rd_rvalid & m_axi_rd_rready)),
      .s_wr_beat          (m_axi_wr_wvalid & m_axi_wr_wready)
  );

  // Stream fetch
  mw_fetch #(
      .LANES       (LANES),
      .RD_PORTS    (RD_PORTS),
      .TILE_ENTRIES(TILE_ENTRIES)
  ) u_fetch (
      .clk             (unit_clk[UNIT_FETCH]),
      .rst_n           (rst_n),
      .m_axi_rd_arvalid(m_axi_rd_arvalid),
      .m_axi_rd_arready(m_axi_rd_arready),
      .m_axi_rd_araddr (m_axi_rd_araddr),
      .m_axi_rd_arlen  (m_axi_rd_arlen),
      .m_axi_rd_arsize (m_axi_rd_arsize),
      .m_axi_rd_arburst(m_axi_rd_arburst),
      .m_axi_rd_arid   (m_axi_rd_arid),
      .m_axi_rd_arcache(m_axi_rd_arcache),
      .m_axi_rd_arprot (m_axi_rd_arprot),
      .m_axi_rd_arlock (m_axi_rd_arlock),
      .m_axi_rd_arqos  (m_axi_rd_arqos),
      .m_axi_rd_rvalid (m_axi_rd_rvalid),
      .m_axi_rd_rready (m_axi_rd_rready),
      .m_axi_rd_rdata  (m_axi_rd_rdata),
      .m_axi_rd_rresp  (m_axi_rd_rresp),
      .m_axi_rd_rlast  (m_axi_rd_rlast),
      .m_axi_rd_rid    (m_axi_rd_rid),
      .s_dsc_req_valid (dsc_req_valid),
      .s_dsc_req_ready (dsc_req_ready),
      .s_dsc_req_addr  (dsc_req_addr),
      .m_dsc_rsp_valid (dsc_rsp_valid),
      .m_dsc_rsp_ready (dsc_rsp_ready),
      .m_dsc_rsp_data  (dsc_rsp_data),
      .m_dsc_rsp_err   (dsc_rsp_err),
      .m_dsc_rsp_last  (dsc_rsp_last),
      .s_tbl_req_valid (tbl_req_valid),
      .s_tbl_req_ready (tbl_req_ready),
      .s_tbl_req_addr  (tbl_req_addr),
      .s_tbl_req_beats (tbl_req_beats),
      .m_tbl_rsp_valid (tbl_rsp_valid),
      .m_tbl_rsp_ready (tbl_rsp_ready),
      .m_tbl_rsp_data  (tbl_rsp_data),
      .m_tbl_rsp_err   (tbl_rsp_err),
      .m_tbl_rsp_last  (tbl_rsp_last),
      .s_lane_valid    (lane_valid),
      .s_lane_ready    (lane_ready),
      .s_lane_index    (lane_index),
      .s_lane_val_addr (lane_val_addr),
      .s_lane_idx_addr (lane_idx_addr),
      .s_lane_str_addr (lane_str_addr),
      .s_credit_valid  (credit_valid),
      .s_credit_ready  (credit_ready),
      .s_credit_nnz    (credit_nnz),
      .s_credit_str    (credit_str),
      .s_credit_last   (credit_last),
      .s_xload_valid   (xload_valid),
      .s_xload_ready   (xload_ready),
      .s_xload_addr    (xload_addr),
      .s_xload_count   (xload_count),
      .s_xload_base    (xload_base),
      .m_xld_valid     (xld_valid),
      .m_xld_ready     (xld_ready),
      .m_xld_data      (xld_data),
      .m_xld_entry     (xld_entry),
      .m_xld_count     (xld_count),
      .s_yold_req_valid(yold_req_valid),
      .s_yold_req_ready(yold_req_ready),
      .s_yold_req_addr (yold_req_addr),
      .s_yold_req_beats(yold_req_beats),
      .m_yold_rsp_valid(yold_rsp_valid),
      .m_yold_rsp_ready(yold_rsp_ready),
      .m_yold_rsp_data (yold_rsp_data),
      .m_yold_rsp_err  (yold_rsp_err),
      .m_val_valid     (val_valid),
      .m_val_ready     (val_ready),
      .m_val_data      (val_data),
      .m_idx_valid     (idx_valid),
      .m_idx_ready     (idx_ready),
      .m_idx_data      (idx_data),
      .m_str_count     (str_count),
      .m_str_data      (str_data),
      .s_str_pop       (str_pop),
      .m_rd_err_valid  (rd_err_valid),
      .m_rd_err_port   (rd_err_port),
      .m_rd_err_addr   (rd_err_addr),
      .job_prec        (job_prec),
      .lanes_idle      (&lane_idle),
      .axi_attr        (axi_attr),
      .abort           (abort_fetch),
      .stop            (stop),
      .idle            (fetch_idle)
  );

  // Structure decoder
  mw_decode #(
      .LANES       (LANES),
      .TILE_ENTRIES(TILE_ENTRIES)
  ) u_decode (
      .clk              (unit_clk[UNIT_DECODE]),
      .rst_n            (rst_n),
      .s_dtile_valid    (dtile_valid),
      .s_dtile_ready    (dtile_ready),
      .s_dtile_nnz      (dtile_nnz),
      .s_dtile_str      (dtile_str),
      .s_dtile_rows     (dtile_rows),
      .s_dtile_width    (dtile_width),
      .s_dtile_xbase    (dtile_xbase),
      .s_dtile_first_col(dtile_first_col),
      .s_dtile_last_col (dtile_last_col),
      .s_str_count      (str_count),
      .s_str_data       (str_data),
      .m_str_pop        (str_pop),
      .m_ljob_valid     (ljob_valid),
      .m_ljob_ready     (ljob_ready),
      .m_ljob_data      (ljob_data),
      .m_rmark_valid    (rmark_valid),
      .m_rmark_ready    (rmark_ready),
      .m_rmark_upto     (rmark_upto),
      .m_rmark_set      (rmark_set),
      .m_rmark_row      (rmark_row),
      .m_rmark_final    (rmark_final),
      .m_order_valid    (order_valid),
      .m_order_ready    (order_ready),
      .m_order_mask     (order_mask),
      .m_order_start    (order_start),
      .m_order_row      (order_row),
      .m_order_phase    (order_phase),
      .m_order_tile_end (order_tile_end),
      .m_err_valid      (dec_err_valid),
      .m_err_lane       (dec_err_lane),
      .job_fmt          (job_fmt),
      .abort            (abort_decode),
      .idle             (decode_idle)
  );

  // Multiply lanes and row accumulators
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      mw_fanout_buf u_abort_lane (
          .a(abort),
          .y(abort_lane[lane])
      );

      assign unit_wake[UNIT_LANE+lane] = abort_lane[lane] || ljob_valid[lane] || val_valid[lane] ||
          idx_valid[lane] || xrsp_valid[lane];
      assign unit_idle[UNIT_LANE+lane] = lane_idle[lane] && racc_idle[lane] && !xreq_valid[lane] &&
          !prod_valid[lane] && !upd_valid[lane] && !lane_fire[lane] && !lane_tile_checked[lane] &&
          !lane_tile_done[lane] && !lane_err[lane];

      mw_lane u_lane (
          .clk            (unit_clk[UNIT_LANE+lane]),
          .rst_n          (rst_n),
          .s_ljob_valid   (ljob_valid[lane]),
          .s_ljob_ready   (ljob_ready[lane]),
          .s_ljob_data    (ljob_data[lane*LJOB_W+:LJOB_W]),
          .s_val_valid    (val_valid[lane]),
          .s_val_ready    (val_ready[lane]),
          .s_val_data     (val_data[lane*FP_W+:FP_W]),
          .s_idx_valid    (idx_valid[lane]),
          .s_idx_ready    (idx_ready[lane]),
          .s_idx_data     (idx_data[lane*`MW_COL_W+:`MW_COL_W]),
          .m_xreq_valid   (xreq_valid[lane]),
          .m_xreq_ready   (xreq_ready[lane]),
          .m_xreq_addr    (xreq_addr[lane*XA_W+:XA_W]),
          .s_xrsp_valid   (xrsp_valid[lane]),
          .s_xrsp_ready   (xrsp_ready[lane]),
          .s_xrsp_data    (xrsp_data[lane*FP_W+:FP_W]),
          .m_prod_valid   (prod_valid[lane]),
          .m_prod_ready   (prod_ready[lane]),
          .m_prod_data    (prod_data[lane*FP_W+:FP_W]),
          .m_prod_row     (prod_row[lane*ROW_W+:ROW_W]),
          .m_prod_first   (prod_first[lane]),
          .m_prod_last    (prod_last[lane]),
          .m_prod_tile_end(prod_tile_end[lane]),
          .m_tile_checked (lane_tile_checked[lane]),
          .m_tile_done    (lane_tile_done[lane]),
          .m_fire         (lane_fire[lane]),
          .m_err          (lane_err[lane]),
          .m_cycle_class  (lane_cycle_class[lane*`MW_LCYC_W+:`MW_LCYC_W]),
          .job_prec       (job_prec),
          .abort          (abort_lane[lane]),
          .idle           (lane_idle[lane])
      );

      mw_racc u_racc (
          .clk            (unit_clk[UNIT_LANE+lane]),
          .rst_n          (rst_n),
          .s_prod_valid   (prod_valid[lane]),
          .s_prod_ready   (prod_ready[lane]),
          .s_prod_data    (prod_data[lane*FP_W+:FP_W]),
          .s_prod_row     (prod_row[lane*ROW_W+:ROW_W]),
          .s_prod_first   (prod_first[lane]),
          .s_prod_last    (prod_last[lane]),
          .s_prod_tile_end(prod_tile_end[lane]),
          .m_upd_valid    (upd_valid[lane]),
          .m_upd_ready    (upd_ready[lane]),
          .m_upd_data     (upd_data[lane*FP_W+:FP_W]),
          .m_upd_row      (upd_row[lane*ROW_W+:ROW_W]),
          .m_upd_tile_end (upd_tile_end[lane]),
          .job_prec       (job_prec),
          .abort          (abort_lane[lane]),
          .idle           (racc_idle[lane])
      );
    end
  endgenerate

  // Cross-lane combiner
  mw_comb #(
      .LANES(LANES)
  ) u_comb (
      .clk             (unit_clk[UNIT_COMB]),
      .rst_n           (rst_n),
      .s_upd_valid     (upd_valid),
      .s_upd_ready     (upd_ready),
      .s_upd_data      (upd_data),
      .s_upd_row       (upd_row),
      .s_upd_tile_end  (upd_tile_end),
      .s_order_valid   (order_valid),
      .s_order_ready   (order_ready),
      .s_order_mask    (order_mask),
      .s_order_start   (order_start),
      .s_order_phase   (order_phase),
      .s_order_row     (order_row),
      .s_order_tile_end(order_tile_end),
      .m_upd_valid     (comb_valid),
      .m_upd_ready     (comb_ready),
      .m_upd_data      (comb_data),
      .m_upd_row       (comb_row),
      .m_upd_tile_end  (comb_tile_end),
      .job_fmt         (job_fmt),
      .job_prec        (job_prec),
      .abort           (abort_comb),
      .idle            (comb_idle)
  );

  // x buffer
  mw_xbuf #(
      .LANES       (LANES),
      .RD_PORTS    (RD_PORTS),
      .TILE_ENTRIES(TILE_ENTRIES)
  ) u_xbuf (
      .clk             (unit_clk[UNIT_XBUF]),
      .rst_n           (rst_n),
      .s_xreq_valid    (xreq_valid),
      .s_xreq_ready    (xreq_ready),
      .s_xreq_addr     (xreq_addr),
      .m_xrsp_valid    (xrsp_valid),
      .m_xrsp_ready    (xrsp_ready),
      .m_xrsp_data     (xrsp_data),
      .s_xload_fire    (xload_valid & xload_ready),
      .s_xload_count   (xload_count),
      .s_xload_base    (xload_base),
      .sleep_en        (sleep_en),
      .job_start       (job_valid & job_ready),
      .s_xext_lo       (xext_lo),
      .s_xext_hi       (xext_hi),
      .s_xld_valid     (xld_valid),
      .s_xld_ready     (xld_ready),
      .s_xld_data      (xld_data),
      .s_xld_entry     (xld_entry),
      .s_xld_count     (xld_count),
      .m_xload_done    (xload_done),
      .ecc_inject      (xecc_inject),
      .ecc_inject_bit0 (ecc_inject_bit0),
      .ecc_inject_bit1 (ecc_inject_bit1),
      .ecc_inject_entry(ecc_inject_entry),
      .m_inject_done   (xbuf_ecc_inject_done),
      .m_ecc_corr      (xbuf_ecc_corr),
      .m_ecc_uncorr    (xbuf_ecc_uncorr),
      .m_ecc_err_valid (xbuf_ecc_err_valid),
      .m_ecc_err_entry (xbuf_ecc_err_entry),
      .job_prec        (job_prec),
      .abort           (abort_xbuf),
      .idle            (xbuf_idle)
  );

  // y buffer and writeback
  mw_ybuf #(
      .LANES       (LANES),
      .TILE_ENTRIES(TILE_ENTRIES)
  ) u_ybuf (
      .clk             (unit_clk[UNIT_YBUF]),
      .rst_n           (rst_n),
      .s_ytile_valid   (ytile_valid),
      .s_ytile_ready   (ytile_ready),
      .s_ytile_rows    (ytile_rows),
      .s_ytile_addr    (ytile_addr),
      .s_ytile_cols    (ytile_cols),
      .s_ytile_last_job(ytile_last_job),
      .m_ytile_issued  (ytile_issued),
      .sleep_en        (sleep_en),
      .job_start       (job_valid & job_ready),
      .s_upd_valid     (comb_valid),
      .s_upd_ready     (comb_ready),
      .s_upd_data      (comb_data),
      .s_upd_row       (comb_row),
      .s_upd_tile_end  (comb_tile_end),
      .s_rmark_valid   (rmark_valid),
      .s_rmark_ready   (rmark_ready),
      .s_rmark_upto    (rmark_upto),
      .s_rmark_set     (rmark_set),
      .s_rmark_row     (rmark_row),
      .s_rmark_final   (rmark_final),
      .m_yold_req_valid(yold_req_valid),
      .m_yold_req_ready(yold_req_ready),
      .m_yold_req_addr (yold_req_addr),
      .m_yold_req_beats(yold_req_beats),
      .s_yold_rsp_valid(yold_rsp_valid),
      .s_yold_rsp_ready(yold_rsp_ready),
      .s_yold_rsp_data (yold_rsp_data),
      .s_yold_rsp_err  (yold_rsp_err),
      .m_wb_valid      (wb_valid),
      .m_wb_ready      (wb_ready),
      .m_wb_addr       (wb_addr),
      .m_wb_len        (wb_len),
      .m_wb_last_of_job(wb_last_of_job),
      .m_wbd_valid     (wbd_valid),
      .m_wbd_ready     (wbd_ready),
      .m_wbd_data      (wbd_data),
      .m_wbd_strb      (wbd_strb),
      .m_wbd_last      (wbd_last),
      .ecc_inject      (yecc_inject),
      .ecc_inject_bit0 (ecc_inject_bit0),
      .ecc_inject_bit1 (ecc_inject_bit1),
      .ecc_inject_entry(ecc_inject_entry),
      .m_inject_done   (yinject_done),
      .m_ecc_corr      (yecc_corr),
      .m_ecc_uncorr    (yecc_uncorr),
      .m_ecc_err_valid (yecc_err),
      .m_ecc_err_entry (yecc_err_entry),
      .job_prec        (job_prec),
      .job_fmt         (job_fmt),
      .job_alpha       (job_alpha),
      .job_beta        (job_beta),
      .job_id          (job_id),
      .abort           (abort_ybuf),
      .idle            (ybuf_idle)
  );

  // AXI4 write manager
  mw_wr_mgr u_wr_mgr (
      .clk             (unit_clk[UNIT_WR]),
      .rst_n           (rst_n),
      .m_axi_wr_awvalid(m_axi_wr_awvalid),
      .m_axi_wr_awready(m_axi_wr_awready),
      .m_axi_wr_awaddr (m_axi_wr_awaddr),
      .m_axi_wr_awlen  (m_axi_wr_awlen),
      .m_axi_wr_awsize (m_axi_wr_awsize),
      .m_axi_wr_awburst(m_axi_wr_awburst),
      .m_axi_wr_awid   (m_axi_wr_awid),
      .m_axi_wr_awcache(m_axi_wr_awcache),
      .m_axi_wr_awprot (m_axi_wr_awprot),
      .m_axi_wr_awlock (m_axi_wr_awlock),
      .m_axi_wr_awqos  (m_axi_wr_awqos),
      .m_axi_wr_wvalid (m_axi_wr_wvalid),
      .m_axi_wr_wready (m_axi_wr_wready),
      .m_axi_wr_wdata  (m_axi_wr_wdata),
      .m_axi_wr_wstrb  (m_axi_wr_wstrb),
      .m_axi_wr_wlast  (m_axi_wr_wlast),
      .m_axi_wr_bvalid (m_axi_wr_bvalid),
      .m_axi_wr_bready (m_axi_wr_bready),
      .m_axi_wr_bresp  (m_axi_wr_bresp),
      .m_axi_wr_bid    (m_axi_wr_bid),
      .s_wb_valid      (wb_valid),
      .s_wb_ready      (wb_ready),
      .s_wb_addr       (wb_addr),
      .s_wb_len        (wb_len),
      .s_wb_last_of_job(wb_last_of_job),
      .s_wbd_valid     (wbd_valid),
      .s_wbd_ready     (wbd_ready),
      .s_wbd_data      (wbd_data),
      .s_wbd_strb      (wbd_strb),
      .s_wbd_last      (wbd_last),
      .s_rec_valid     (rec_valid),
      .s_rec_ready     (rec_ready),
      .s_rec_addr      (rec_addr),
      .s_rec_data      (rec_data),
      .m_rec_bvalid    (rec_bvalid),
      .m_rec_berr      (rec_berr),
      .wr_busy         (wr_busy),
      .wr_error        (wr_error),
      .wr_err_addr     (wr_err_addr),
      .wr_clear        (wr_clear),
      .head_record     (wr_head_record),
      .head_slot       (wr_head_slot),
      .job_id          (job_id),
      .axi_attr        (axi_attr),
      .stop            (stop),
      .idle            (wr_idle)
  );

endmodule
