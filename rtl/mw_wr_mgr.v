// Mweru-SpMV AXI4 write manager.
//
// Port names are from this unit's side (as mw_spmv_top connects them): the
// m_wb_*/m_wbd_* and m_rec_* outputs of mw_ybuf and mw_cmd arrive here as
// s_wb_*/s_wbd_* and s_rec_*, and the record response leaves as
// m_rec_bvalid/m_rec_berr (mw_cmd's s_rec_bvalid/s_rec_berr).
//
// Two sources share one AXI4 write port: y write bursts from mw_ybuf (address
// and length first, then the beats; mw_ybuf offers an address only when all
// its beats are staged) and one-beat completion record writes from mw_cmd.
//
// AW stage: a register slice. It loads the next write when it is empty or
// its write is being accepted, the tracking FIFO has room (at most MAX_OUT
// writes between AW load and B) and the W order FIFO has room. A record has
// priority over a burst; writes are chosen whole, so a record falls between
// bursts. Each load pushes {kind, slot} into the tracking FIFO and
// {kind, len} into the W order FIFO.
//
// W stage: a register slice fed in AW order. A burst entry takes len+1 beats
// from s_wbd (WLAST from the beat count); a record entry takes the record
// word, and only then is the record handshake (s_rec_ready) completed, so
// mw_cmd holds the record data until its beat is sent. W never waits for
// AWREADY: an entry exists as soon as its AW is presented.
//
// B: one AWID, so responses return in order and pop the tracking FIFO.
// SLVERR or DECERR on a burst sets wr_error of its slot (job_id[0] when the
// burst was taken) until wr_clear; a set in the same cycle wins, and
// wr_err_addr of the slot keeps the address of the first such burst. wr_busy of a
// slot is high while a burst of the slot is between AW load and B. A record's
// response pulses m_rec_bvalid (with m_rec_berr) one cycle after the B.

`include "mw_defs.vh"

module mw_wr_mgr #(
    parameter MAX_OUT = 32  // writes outstanding, AW load to B
) (
    input wire clk,
    input wire rst_n,

    // AXI4 write manager
    output wire         m_axi_wr_awvalid,
    input  wire         m_axi_wr_awready,
    output wire [ 47:0] m_axi_wr_awaddr,
    output wire [  7:0] m_axi_wr_awlen,
    output wire [  2:0] m_axi_wr_awsize,
    output wire [  1:0] m_axi_wr_awburst,
    output wire [  3:0] m_axi_wr_awid,
    output wire [  3:0] m_axi_wr_awcache,
    output wire [  2:0] m_axi_wr_awprot,
    output wire         m_axi_wr_awlock,
    output wire [  3:0] m_axi_wr_awqos,
    output wire         m_axi_wr_wvalid,
    input  wire         m_axi_wr_wready,
    output wire [255:0] m_axi_wr_wdata,
    output wire [ 31:0] m_axi_wr_wstrb,
    output wire         m_axi_wr_wlast,
    input  wire         m_axi_wr_bvalid,
    output wire         m_axi_wr_bready,
    input  wire [  1:0] m_axi_wr_bresp,
    input  wire [  3:0] m_axi_wr_bid,

    // Write bursts from mw_ybuf
    input  wire         s_wb_valid,
    output wire         s_wb_ready,
    input  wire [ 47:0] s_wb_addr,
    input  wire [  2:0] s_wb_len,
    input  wire         s_wb_last_of_job,
    input  wire         s_wbd_valid,
    output wire         s_wbd_ready,
    input  wire [255:0] s_wbd_data,
    input  wire [ 31:0] s_wbd_strb,
    input  wire         s_wbd_last,

    // Completion record write from mw_cmd
    input  wire         s_rec_valid,
    output wire         s_rec_ready,
    input  wire [ 47:0] s_rec_addr,
    input  wire [255:0] s_rec_data,
    output wire         m_rec_bvalid,
    output wire         m_rec_berr,

    // Write tracking per job slot (job id bit 0)
    output wire [ 1:0] wr_busy,
    output wire [ 1:0] wr_error,
    output wire [95:0] wr_err_addr,
    input  wire [ 1:0] wr_clear,

    // Oldest write between AW load and B
    output wire head_record,
    output wire head_slot,

    input  wire [ 1:0] job_id,
    input  wire [31:0] axi_attr,
    input  wire        stop,
    output wire        idle
);

  localparam OCW = $clog2(MAX_OUT + 1);
  localparam WO_DEPTH = 8;  // W order entries (AW ahead of W)

  // The burst's end-of-job mark and the beat's last mark are not needed:
  // busy counts every burst, and WLAST comes from the burst length (the
  // checker compares it with s_wbd_last). The B ID is always 0.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = s_wb_last_of_job ^ s_wbd_last ^ (^s_wb_addr[4:0]) ^ (^m_axi_wr_bid) ^ m_axi_wr_bresp[0] ^
      job_id[1] ^ (^axi_attr[31:24]) ^ (^axi_attr[19:15]) ^ (^axi_attr[11:8]) ^ (^axi_attr[3:0]);
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------- AW stage
  reg aw_valid_q;
  reg [47:0] aw_addr_q;
  reg [2:0] aw_len_q;
  reg [3:0] aw_cache_q;
  reg [2:0] aw_prot_q;
  reg [3:0] aw_qos_q;
  reg rec_aw_q;  // the pending record's AW has been loaded

  wire trk_s_ready;
  wire wo_s_ready;
  wire aw_free = !aw_valid_q || m_axi_wr_awready;
  wire aw_room = aw_free && trk_s_ready && wo_s_ready && !stop;
  wire rec_take = s_rec_valid && !rec_aw_q && aw_room;
  wire wb_take = s_wb_valid && !(s_rec_valid && !rec_aw_q) && aw_room;
  wire aw_load = rec_take || wb_take;
  wire wb_slot = job_id[0];

  assign s_wb_ready = wb_take;

  always @(posedge clk) begin
    if (!rst_n) aw_valid_q <= 1'b0;
    else if (aw_load) aw_valid_q <= 1'b1;
    else if (m_axi_wr_awready) aw_valid_q <= 1'b0;
  end

  always @(posedge clk) begin
    if (aw_load) begin
      aw_addr_q  <= rec_take ? s_rec_addr : s_wb_addr;
      aw_len_q   <= rec_take ? 3'd0 : s_wb_len;
      aw_cache_q <= axi_attr[`MW_ATTR_AWCACHE];
      aw_prot_q  <= axi_attr[`MW_ATTR_AWPROT];
      aw_qos_q   <= axi_attr[`MW_ATTR_AWQOS];
    end
  end

  assign m_axi_wr_awvalid = aw_valid_q && rst_n;
  assign m_axi_wr_awaddr  = aw_addr_q;
  assign m_axi_wr_awlen   = {5'd0, aw_len_q};
  assign m_axi_wr_awsize  = 3'd5;  // 32 bytes per beat
  assign m_axi_wr_awburst = 2'b01;  // INCR
  assign m_axi_wr_awid    = 4'd0;
  assign m_axi_wr_awcache = aw_cache_q;
  assign m_axi_wr_awprot  = aw_prot_q;
  assign m_axi_wr_awlock  = 1'b0;
  assign m_axi_wr_awqos   = aw_qos_q;

  // ----------------------------------------------------------- W order FIFO
  wire       wo_m_valid;
  wire       wo_pop;
  wire [3:0] wo_m_data;  // {record, len}
  wire       wo_rec = wo_m_data[3];
  wire [2:0] wo_len = wo_m_data[2:0];

  /* verilator lint_off PINCONNECTEMPTY */
  mw_fifo #(
      .WIDTH(4),
      .DEPTH(WO_DEPTH)
  ) u_wo_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(aw_load),
      .s_ready(wo_s_ready),
      .s_data ({rec_take, rec_take ? 3'd0 : s_wb_len}),
      .m_valid(wo_m_valid),
      .m_ready(wo_pop),
      .m_data (wo_m_data),
      .count  (),
      .flush  (1'b0)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------- W stage
  reg          w_valid_q;
  reg  [255:0] w_data_q;
  reg  [ 31:0] w_strb_q;
  reg          w_last_q;
  reg  [  2:0] w_beat_q;

  wire         w_free = !w_valid_q || m_axi_wr_wready;
  wire         wbd_take = wo_m_valid && !wo_rec && s_wbd_valid && w_free;
  wire         rec_w_take = wo_m_valid && wo_rec && s_rec_valid && w_free;
  wire         w_load = wbd_take || rec_w_take;
  wire         beat_last = (w_beat_q == wo_len);

  assign s_wbd_ready = wbd_take;
  assign s_rec_ready = rec_w_take;
  assign wo_pop      = rec_w_take || (wbd_take && beat_last);

  always @(posedge clk) begin
    if (!rst_n) begin
      w_valid_q <= 1'b0;
      w_last_q  <= 1'b0;
      w_beat_q  <= 3'd0;
      rec_aw_q  <= 1'b0;
    end else begin
      if (w_load) begin
        w_valid_q <= 1'b1;
        w_last_q  <= rec_w_take || beat_last;
      end else if (m_axi_wr_wready) w_valid_q <= 1'b0;
      if (wbd_take) w_beat_q <= beat_last ? 3'd0 : w_beat_q + 3'd1;
      if (rec_take) rec_aw_q <= 1'b1;
      else if (rec_w_take) rec_aw_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (w_load) begin
      w_data_q <= rec_w_take ? s_rec_data : s_wbd_data;
      w_strb_q <= rec_w_take ? {32{1'b1}} : s_wbd_strb;
    end
  end

  assign m_axi_wr_wvalid = w_valid_q && rst_n;
  assign m_axi_wr_wdata  = w_data_q;
  assign m_axi_wr_wstrb  = w_strb_q;
  assign m_axi_wr_wlast  = w_last_q;

  // ----------------------------------------------------- tracking and B
  reg bready_q;
  always @(posedge clk) begin
    if (!rst_n) bready_q <= 1'b0;
    else bready_q <= 1'b1;
  end
  assign m_axi_wr_bready = bready_q && rst_n;

  wire           b_fire = m_axi_wr_bvalid && m_axi_wr_bready;
  wire           trk_m_valid;
  wire [   44:0] trk_m_data;  // {record, slot, beat address}
  wire [OCW-1:0] trk_count;
  wire           b_rec = trk_m_data[44];
  wire           b_slot = trk_m_data[43];
  wire [   47:0] b_addr = {trk_m_data[42:0], 5'd0};
  wire           b_err = m_axi_wr_bresp[1];  // SLVERR or DECERR

  mw_fifo #(
      .WIDTH(45),
      .DEPTH(MAX_OUT)
  ) u_trk_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(aw_load),
      .s_ready(trk_s_ready),
      .s_data ({rec_take, wb_slot, s_wb_addr[47:5]}),
      .m_valid(trk_m_valid),
      .m_ready(b_fire),
      .m_data (trk_m_data),
      .count  (trk_count),
      .flush  (1'b0)
  );

  reg [OCW-1:0] busy_cnt_q   [0:1];
  reg [    1:0] err_q;
  reg [   47:0] err_addr_q   [0:1];
  reg           rec_bvalid_q;
  reg           rec_berr_q;

  genvar gs;
  generate
    for (gs = 0; gs < 2; gs = gs + 1) begin : g_slot
      wire inc = wb_take && (wb_slot == gs);
      wire dec = b_fire && trk_m_valid && !b_rec && (b_slot == gs);
      always @(posedge clk) begin
        if (!rst_n) begin
          busy_cnt_q[gs] <= {OCW{1'b0}};
          err_q[gs]      <= 1'b0;
        end else begin
          // Step the count with one sum of +1, -1 or 0. Written as two guarded steps, the count
          // was mapped so that its reset passed through its own bits, and a netlist simulated
          // from unknown flops never cleared it.
          busy_cnt_q[gs] <= busy_cnt_q[gs] + {{(OCW - 1) {dec && !inc}}, inc != dec};
          if (dec && b_err) err_q[gs] <= 1'b1;
          else if (wr_clear[gs]) err_q[gs] <= 1'b0;
        end
      end

      // Keep the address of the slot's first failed burst
      always @(posedge clk) begin
        if (dec && b_err && (!err_q[gs] || wr_clear[gs])) err_addr_q[gs] <= b_addr;
      end

      assign wr_busy[gs] = (busy_cnt_q[gs] != {OCW{1'b0}});
      assign wr_err_addr[gs*48+:48] = err_addr_q[gs];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_bvalid_q <= 1'b0;
      rec_berr_q   <= 1'b0;
    end else begin
      rec_bvalid_q <= b_fire && trk_m_valid && b_rec;
      rec_berr_q   <= b_fire && trk_m_valid && b_rec && b_err;
    end
  end

  assign wr_error     = err_q;
  assign head_record  = b_rec;
  assign head_slot    = b_slot;
  assign m_rec_bvalid = rec_bvalid_q;
  assign m_rec_berr   = rec_berr_q;

  // Idle: nothing staged and no write between AW load and B.
  assign idle         = (trk_count == {OCW{1'b0}}) && !w_valid_q && !aw_valid_q;

endmodule
