// x buffer replica

`include "mw_defs.vh"

module mw_xbuf_replica #(
    parameter LANES = 8,
    parameter BANKS = 16,
    parameter ENTRY_W = 14,
    parameter SLICE_ROWS = 256,
    parameter HALVES = 2,
    parameter BANK_W = $clog2(BANKS),
    parameter ROW_W = ENTRY_W - BANK_W,
    parameter SLICES = ((1 << ROW_W) > SLICE_ROWS) ? (1 << ROW_W) / SLICE_ROWS : 1
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             run,
    input  wire                             abort,
    // lanes
    input  wire [                LANES-1:0] s_xreq_valid,
    output wire [                LANES-1:0] s_xreq_ready,
    input  wire [    LANES*`MW_XADDR_W-1:0] s_xreq_addr,
    output wire [                LANES-1:0] m_xrsp_valid,
    input  wire [                LANES-1:0] m_xrsp_ready,
    output wire [       LANES*`MW_FP_W-1:0] m_xrsp_data,
    // load writes, one per bank and half, half 1 in the upper bits
    input  wire [         HALVES*BANKS-1:0] load_push,
    input  wire [   HALVES*BANKS*ROW_W-1:0] load_row,
    input  wire [HALVES*BANKS*`MW_FP_W-1:0] load_data,
    input  wire [         HALVES*BANKS-1:0] load_inject,
    input  wire                             inject_double,
    input  wire [        `MW_ECC_BIT_W-1:0] inject_bit0,
    input  wire [        `MW_ECC_BIT_W-1:0] inject_bit1,
    output wire [         HALVES*BANKS-1:0] load_room,
    output wire                             load_empty,
    // macro slices asleep, the same in every bank
    input  wire [               SLICES-1:0] sleep,
    // SECDED flags of the checked bank words
    output wire [                BANKS-1:0] ecc_corrected,
    output wire [                BANKS-1:0] ecc_bad,
    output wire [          BANKS*ROW_W-1:0] ecc_row,
    output wire                             busy
);

  localparam REQUESTS = 2 * LANES;
  localparam REQ_W = $clog2(REQUESTS);
  localparam ROWS = 1 << ROW_W;
  localparam SLICE_DEPTH = (ROWS > SLICE_ROWS) ? SLICE_ROWS : ROWS;
  localparam SLICE_ROW_W = $clog2(SLICE_DEPTH);
  localparam WIDTH = `MW_ECC_W;
  localparam FLIP_W = 2 + 2 * `MW_ECC_BIT_W;
  localparam LOAD_W = ROW_W + FLIP_W + `MW_FP_W;
  localparam FIFO_DEPTH = 2;
  localparam FCOUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam [FCOUNT_W-1:0] FIFO_FULL = FIFO_DEPTH;
  localparam PATHS = HALVES * BANKS;

  integer                       r;
  integer                       position;

  wire    [       REQUESTS-1:0] cand_valid;
  wire    [REQUESTS*BANK_W-1:0] cand_bank;
  wire    [ REQUESTS*ROW_W-1:0] cand_row;
  wire    [       REQUESTS-1:0] grant;
  wire    [ BANKS*`MW_FP_W-1:0] bank_data;
  wire    [          BANKS-1:0] bank_bad;
  wire    [       REQUESTS-1:0] winner;
  wire    [          LANES-1:0] lane_busy;
  wire    [          BANKS-1:0] bank_grant_any;
  wire    [          PATHS-1:0] bank_write_busy;
  wire    [          PATHS-1:0] fifo_push;
  // The load room comes from the count, so the FIFOs' ready goes to the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [          PATHS-1:0] fifo_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [          PATHS-1:0] fifo_valid;
  wire    [          PATHS-1:0] fifo_empty;
  wire    [          PATHS-1:0] fifo_pop;
  wire    [          BANKS-1:0] check_load;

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
          .bank_bad    (bank_bad),
          .busy        (lane_busy[l])
      );
    end
  endgenerate

  // Allocate banks
  wire [REQUESTS*BANKS-1:0] grant_matrix;

  genvar b;
  genvar h;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      reg  [    REQUESTS-1:0] request_vec;
      reg  [    REQUESTS-1:0] grant_vec;
      reg  [    REQUESTS-1:0] above_mask;
      reg  [       REQ_W-1:0] pointer_reg;
      reg  [       REQ_W-1:0] grant_index;
      reg  [       ROW_W-1:0] grant_row;
      reg                     read_en_reg;
      reg  [       ROW_W-1:0] read_row_reg;
      reg  [             1:0] read_valid_reg;
      reg  [    `MW_FP_W-1:0] check_data_reg;
      reg                     check_corrected_reg;
      reg                     check_bad_reg;
      reg  [       ROW_W-1:0] check_row_reg;
      wire [    REQUESTS-1:0] masked;
      wire [    REQUESTS-1:0] first_masked;
      wire [    REQUESTS-1:0] first_any;
      wire [      HALVES-1:0] write_en;
      wire [HALVES*ROW_W-1:0] write_row;
      wire [HALVES*WIDTH-1:0] write_data;
      wire [       WIDTH-1:0] rdata;
      wire [       ROW_W-1:0] rrow;
      wire [    `MW_FP_W-1:0] read_value;
      wire                    read_corrected;
      wire                    read_bad;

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

      // Write paths, one per half
      // The halves lie in different slices, so each half has its own FIFO,
      // encoder and write command register, and a bank takes a write into
      // each half in the same cycle.
      for (h = 0; h < HALVES; h = h + 1) begin : g_path
        localparam PATH = h * BANKS + b;

        reg                        slice_taken;
        reg                        write_en_reg;
        reg  [          ROW_W-1:0] write_row_reg;
        reg  [          WIDTH-1:0] write_data_reg;
        reg  [          WIDTH-1:0] flip;
        wire [         LOAD_W-1:0] load_word;
        wire [         LOAD_W-1:0] fifo_data;
        wire [       FCOUNT_W-1:0] fifo_count;
        wire [       `MW_FP_W-1:0] write_value;
        wire [`MW_ECC_CHECK_W-1:0] write_check;
        wire                       write_inject;
        wire                       write_double;
        wire [  `MW_ECC_BIT_W-1:0] write_bit0;
        wire [  `MW_ECC_BIT_W-1:0] write_bit1;

        // Queue load writes until the slice is free
        assign load_word = {
          load_row[PATH*ROW_W+:ROW_W],
          load_inject[PATH],
          inject_double,
          inject_bit1,
          inject_bit0,
          load_data[PATH*`MW_FP_W+:`MW_FP_W]
        };

        assign fifo_push[PATH] = load_push[PATH] && !abort;

        mw_fifo #(
            .WIDTH(LOAD_W),
            .DEPTH(FIFO_DEPTH)
        ) u_load_fifo (
            .clk    (clk),
            .rst_n  (rst_n),
            .s_valid(fifo_push[PATH]),
            .s_ready(fifo_ready[PATH]),
            .s_data (load_word),
            .m_valid(fifo_valid[PATH]),
            .m_ready(fifo_pop[PATH]),
            .m_data (fifo_data),
            .count  (fifo_count),
            .flush  (abort)
        );

        // Write in any cycle in which no request of the bank addresses the
        // write's slice
        // Each slice is a macro of its own, so a load into one half goes on
        // while the lanes read the other. The test is taken over the requests
        // rather than the grant to keep the arbiter out of the path.
        if (SLICES > 1) begin : g_slice_test
          always @* begin
            slice_taken = 1'b0;
            for (r = 0; r < REQUESTS; r = r + 1) begin
              if (request_vec[r] && (cand_row[r*ROW_W+SLICE_ROW_W+:ROW_W-SLICE_ROW_W] ==
                                     fifo_data[LOAD_W-1-:ROW_W-SLICE_ROW_W])) begin
                slice_taken = 1'b1;
              end
            end
          end
        end else begin : g_bank_test
          always @* slice_taken = bank_grant_any[b];
        end

        assign fifo_pop[PATH] = fifo_valid[PATH] && !slice_taken && !abort;
        // Take the room from the count, not from s_ready, to keep the abort
        // flush out of the load acceptance path
        assign load_room[PATH] = (fifo_count != FIFO_FULL);
        assign fifo_empty[PATH] = (fifo_count == 0);

        // Encode the load word and flip the injected bits
        assign {write_inject, write_double, write_bit1, write_bit0, write_value} =
            fifo_data[LOAD_W-ROW_W-1:0];

        mw_ecc_enc u_enc (
            .data (write_value),
            .check(write_check)
        );

        always @* begin
          for (position = 0; position < WIDTH; position = position + 1) begin
            flip[position] = write_inject &&
                ((position[`MW_ECC_BIT_W-1:0] == write_bit0) ||
                 (write_double && (position[`MW_ECC_BIT_W-1:0] == write_bit1)));
          end
        end

        // Register the write command
        always @(posedge clk) begin
          if (!rst_n) begin
            write_en_reg <= 1'b0;
          end else begin
            write_en_reg <= fifo_pop[PATH];
          end
        end

        always @(posedge clk) begin
          if (fifo_pop[PATH]) begin
            write_row_reg  <= fifo_data[LOAD_W-1:LOAD_W-ROW_W];
            write_data_reg <= {write_check, write_value} ^ flip;
          end
        end

        assign bank_write_busy[PATH] = write_en_reg;
        assign write_en[h] = write_en_reg;
        assign write_row[h*ROW_W+:ROW_W] = write_row_reg;
        assign write_data[h*WIDTH+:WIDTH] = write_data_reg;
      end

      // Register the read command
      always @(posedge clk) begin
        if (!rst_n) begin
          read_en_reg <= 1'b0;
        end else begin
          read_en_reg <= bank_grant_any[b];
        end
      end

      always @(posedge clk) begin
        if (bank_grant_any[b]) begin
          read_row_reg <= grant_row;
        end
      end

      // Bank macros
      mw_xbuf_bank #(
          .WIDTH     (WIDTH),
          .ROWS      (ROWS),
          .SLICE_ROWS(SLICE_DEPTH),
          .HALVES    (HALVES)
      ) u_bank (
          .clk      (clk),
          .rst_n    (rst_n),
          .read_en  (read_en_reg),
          .read_row (read_row_reg),
          .write_en (write_en),
          .write_row(write_row),
          .wdata    (write_data),
          .sleep    (sleep),
          .rdata    (rdata),
          .rrow     (rrow)
      );

      // Follow each read to the registered bank output
      always @(posedge clk) begin
        if (!rst_n) begin
          read_valid_reg <= 2'b00;
        end else begin
          read_valid_reg <= {read_valid_reg[0], read_en_reg};
        end
      end

      assign check_load[b] = read_valid_reg[1];

      // Check the word in a stage of its own, ahead of the lane crossbar
      mw_ecc_dec u_dec (
          .data         (rdata[`MW_FP_W-1:0]),
          .check        (rdata[WIDTH-1:`MW_FP_W]),
          .data_out     (read_value),
          .corrected    (read_corrected),
          .uncorrectable(read_bad)
      );

      always @(posedge clk) begin
        if (!rst_n) begin
          check_corrected_reg <= 1'b0;
          check_bad_reg       <= 1'b0;
        end else begin
          check_corrected_reg <= read_valid_reg[1] && read_corrected;
          check_bad_reg       <= read_valid_reg[1] && read_bad;
        end
      end

      always @(posedge clk) begin
        if (check_load[b]) begin
          check_data_reg <= read_value;
          check_row_reg  <= rrow;
        end
      end

      assign bank_data[b*`MW_FP_W+:`MW_FP_W] = check_data_reg;
      assign bank_bad[b] = check_bad_reg;
      assign ecc_corrected[b] = check_corrected_reg;
      assign ecc_bad[b] = check_bad_reg;
      assign ecc_row[b*ROW_W+:ROW_W] = check_row_reg;
    end
  endgenerate

  // Find the winner of each request's bank
  genvar q;
  generate
    for (q = 0; q < REQUESTS; q = q + 1) begin : g_grant
      wire [BANKS-1:0] column;
      genvar bb;
      for (bb = 0; bb < BANKS; bb = bb + 1) begin : g_col
        assign column[bb] = grant_matrix[bb*REQUESTS+q];
      end
      assign winner[q] = |column;
    end
  endgenerate

  // Serve every request for a winner's entry with the same read
  generate
    for (q = 0; q < REQUESTS; q = q + 1) begin : g_merge
      reg [REQUESTS-1:0] same_entry;
      always @* begin
        for (r = 0; r < REQUESTS; r = r + 1) begin
          same_entry[r] = cand_valid[r] &&
              (cand_bank[r*BANK_W+:BANK_W] == cand_bank[q*BANK_W+:BANK_W]) &&
              (cand_row[r*ROW_W+:ROW_W] == cand_row[q*ROW_W+:ROW_W]);
        end
      end
      assign grant[q] = cand_valid[q] && ((same_entry & winner) != 0);
    end
  endgenerate

  assign load_empty = (&fifo_empty) && (bank_write_busy == 0);
  assign busy = (lane_busy != 0);

endmodule
