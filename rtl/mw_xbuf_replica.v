// x buffer replica

`include "mw_defs.vh"

module mw_xbuf_replica #(
    parameter LANES = 8,
    parameter BANKS = 16,
    parameter ENTRY_W = 14,
    parameter SLICE_ROWS = 256,
    parameter BANK_W = $clog2(BANKS),
    parameter ROW_W = ENTRY_W - BANK_W
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         run,
    input  wire                         abort,
    // lanes
    input  wire [            LANES-1:0] s_xreq_valid,
    output wire [            LANES-1:0] s_xreq_ready,
    input  wire [LANES*`MW_XADDR_W-1:0] s_xreq_addr,
    output wire [            LANES-1:0] m_xrsp_valid,
    input  wire [            LANES-1:0] m_xrsp_ready,
    output wire [   LANES*`MW_FP_W-1:0] m_xrsp_data,
    // load writes, one per bank
    input  wire [            BANKS-1:0] load_push,
    input  wire [      BANKS*ROW_W-1:0] load_row,
    input  wire [   BANKS*`MW_FP_W-1:0] load_data,
    output wire [            BANKS-1:0] load_room,
    output wire                         load_empty,
    output wire                         busy
);

  localparam REQUESTS = 2 * LANES;
  localparam REQ_W = $clog2(REQUESTS);
  localparam ROWS = 1 << ROW_W;
  localparam SLICES = (ROWS > SLICE_ROWS) ? ROWS / SLICE_ROWS : 1;
  localparam SLICE_DEPTH = (ROWS > SLICE_ROWS) ? SLICE_ROWS : ROWS;
  localparam WIDTH = 72;
  localparam CHECK_W = WIDTH - `MW_FP_W;
  localparam LOAD_W = ROW_W + `MW_FP_W;
  localparam FIFO_DEPTH = 2;
  localparam FCOUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam [FCOUNT_W-1:0] FIFO_FULL = FIFO_DEPTH;

  integer                       r;

  wire    [       REQUESTS-1:0] cand_valid;
  wire    [REQUESTS*BANK_W-1:0] cand_bank;
  wire    [ REQUESTS*ROW_W-1:0] cand_row;
  wire    [       REQUESTS-1:0] grant;
  wire    [ BANKS*`MW_FP_W-1:0] bank_data;
  wire    [          LANES-1:0] lane_busy;
  wire    [          BANKS-1:0] bank_grant_any;
  wire    [          BANKS-1:0] bank_write_busy;
  wire    [          BANKS-1:0] fifo_valid;
  wire    [          BANKS-1:0] fifo_empty;

  // Lane queues
  genvar l;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      mw_xbuf_lane #(
          .BANKS  (BANKS),
          .ENTRY_W(ENTRY_W)
      ) u_lane (
          .clk         (clk),
          .rst_n       (rst_n),
          .run         (run),
          .abort       (abort),
          .s_xreq_valid(s_xreq_valid[l]),
          .s_xreq_ready(s_xreq_ready[l]),
          .s_xreq_addr (s_xreq_addr[l*`MW_XADDR_W+:`MW_XADDR_W]),
          .m_xrsp_valid(m_xrsp_valid[l]),
          .m_xrsp_ready(m_xrsp_ready[l]),
          .m_xrsp_data (m_xrsp_data[l*`MW_FP_W+:`MW_FP_W]),
          .cand_valid  (cand_valid[2*l+:2]),
          .cand_bank   (cand_bank[2*l*BANK_W+:2*BANK_W]),
          .cand_row    (cand_row[2*l*ROW_W+:2*ROW_W]),
          .grant       (grant[2*l+:2]),
          .bank_data   (bank_data),
          .busy        (lane_busy[l])
      );
    end
  endgenerate

  // Allocate banks
  wire [REQUESTS*BANKS-1:0] grant_matrix;

  genvar b;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      reg  [REQUESTS-1:0] request_vec;
      reg  [REQUESTS-1:0] grant_vec;
      reg  [REQUESTS-1:0] above_mask;
      reg  [   REQ_W-1:0] pointer_reg;
      reg  [   REQ_W-1:0] grant_index;
      reg  [   ROW_W-1:0] grant_row;
      reg                 cmd_en_reg;
      reg                 cmd_we_reg;
      reg  [   ROW_W-1:0] cmd_row_reg;
      reg  [   WIDTH-1:0] cmd_wdata_reg;
      wire [REQUESTS-1:0] masked;
      wire [REQUESTS-1:0] first_masked;
      wire [REQUESTS-1:0] first_any;
      wire [  LOAD_W-1:0] fifo_data;
      wire [FCOUNT_W-1:0] fifo_count;
      wire                fifo_pop;
      // The load room comes from the count, so the FIFO's ready is unused
      /* verilator lint_off UNUSEDSIGNAL */
      wire                fifo_ready;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [  SLICES-1:0] slice_sleep;
      // Check bits stay zero until SECDED is added
      /* verilator lint_off UNUSEDSIGNAL */
      wire [   WIDTH-1:0] rdata;
      /* verilator lint_on UNUSEDSIGNAL */

      // Collect requests for this bank
      always @* begin
        for (r = 0; r < REQUESTS; r = r + 1) begin
          request_vec[r] = cand_valid[r] && (cand_bank[r*BANK_W+:BANK_W] == b);
          above_mask[r]  = (r >= pointer_reg);
        end
      end

      // Rotate priority from the pointer
      assign masked = request_vec & above_mask;
      assign first_masked = masked & (~masked + 1'b1);
      assign first_any = request_vec & (~request_vec + 1'b1);

      always @* begin
        grant_vec   = (masked != 0) ? first_masked : first_any;
        grant_index = {REQ_W{1'b0}};
        grant_row   = {ROW_W{1'b0}};
        for (r = 0; r < REQUESTS; r = r + 1) begin
          if (grant_vec[r]) begin
            grant_index = grant_index | r[REQ_W-1:0];
            grant_row   = grant_row | cand_row[r*ROW_W+:ROW_W];
          end
        end
      end

      assign grant_matrix[b*REQUESTS+:REQUESTS] = grant_vec;
      assign bank_grant_any[b] = (request_vec != 0);

      always @(posedge clk) begin
        if (!rst_n) begin
          pointer_reg <= {REQ_W{1'b0}};
        end else if (request_vec != 0) begin
          pointer_reg <= grant_index + 1'b1;
        end
      end

      // Queue load writes until the bank is free
      mw_fifo #(
          .WIDTH(LOAD_W),
          .DEPTH(FIFO_DEPTH)
      ) u_load_fifo (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(load_push[b] && !abort),
          .s_ready(fifo_ready),
          .s_data ({load_row[b*ROW_W+:ROW_W], load_data[b*`MW_FP_W+:`MW_FP_W]}),
          .m_valid(fifo_valid[b]),
          .m_ready(fifo_pop),
          .m_data (fifo_data),
          .count  (fifo_count),
          .flush  (abort)
      );

      assign fifo_pop = fifo_valid[b] && !bank_grant_any[b] && !abort;
      // Take the room from the count, not from s_ready, to keep the abort
      // flush out of the load acceptance path
      assign load_room[b] = (fifo_count != FIFO_FULL);
      assign fifo_empty[b] = (fifo_count == 0);

      // Register the bank command
      always @(posedge clk) begin
        if (!rst_n) begin
          cmd_en_reg <= 1'b0;
          cmd_we_reg <= 1'b0;
        end else begin
          cmd_en_reg <= bank_grant_any[b] || fifo_pop;
          cmd_we_reg <= !bank_grant_any[b] && fifo_pop;
        end
      end

      always @(posedge clk) begin
        if (bank_grant_any[b]) begin
          cmd_row_reg <= grant_row;
        end else if (fifo_pop) begin
          cmd_row_reg   <= fifo_data[LOAD_W-1:`MW_FP_W];
          cmd_wdata_reg <= {{CHECK_W{1'b0}}, fifo_data[`MW_FP_W-1:0]};
        end
      end

      assign bank_write_busy[b] = cmd_en_reg && cmd_we_reg;

      // Bank macros, awake until sleep control is added
      assign slice_sleep = {SLICES{1'b0}};

      mw_xbuf_bank #(
          .WIDTH     (WIDTH),
          .ROWS      (ROWS),
          .SLICE_ROWS(SLICE_DEPTH)
      ) u_bank (
          .clk  (clk),
          .rst_n(rst_n),
          .en   (cmd_en_reg),
          .we   (cmd_we_reg),
          .row  (cmd_row_reg),
          .wdata(cmd_wdata_reg),
          .sleep(slice_sleep),
          .rdata(rdata)
      );

      assign bank_data[b*`MW_FP_W+:`MW_FP_W] = rdata[`MW_FP_W-1:0];
    end
  endgenerate

  // Gather grants per request
  genvar q;
  generate
    for (q = 0; q < REQUESTS; q = q + 1) begin : g_grant
      wire [BANKS-1:0] column;
      genvar bb;
      for (bb = 0; bb < BANKS; bb = bb + 1) begin : g_col
        assign column[bb] = grant_matrix[bb*REQUESTS+q];
      end
      assign grant[q] = |column;
    end
  endgenerate

  assign load_empty = (&fifo_empty) && (bank_write_busy == 0);
  assign busy = (lane_busy != 0);

endmodule
