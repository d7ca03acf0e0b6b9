// x buffer

`include "mw_defs.vh"

module mw_xbuf #(
    parameter LANES = `MW_LARGE_LANES,
    parameter RD_PORTS = `MW_LARGE_RD_PORTS,
    parameter TILE_ENTRIES = `MW_LARGE_TILE
) (
    input  wire                               clk,
    input  wire                               rst_n,
    // x requests and returns
    input  wire [                  LANES-1:0] s_xreq_valid,
    output wire [                  LANES-1:0] s_xreq_ready,
    input  wire [      LANES*`MW_XADDR_W-1:0] s_xreq_addr,
    output wire [                  LANES-1:0] m_xrsp_valid,
    input  wire [                  LANES-1:0] m_xrsp_ready,
    output wire [         LANES*`MW_FP_W-1:0] m_xrsp_data,
    // x load request
    input  wire                               s_xload_fire,
    input  wire [            `MW_XADDR_W-1:0] s_xload_count,
    input  wire [            `MW_XADDR_W-1:0] s_xload_base,
    // bank sleep, with the extents of both halves
    input  wire                               sleep_en,
    input  wire                               job_start,
    input  wire [            `MW_XADDR_W-1:0] s_xext_lo,
    input  wire [            `MW_XADDR_W-1:0] s_xext_hi,
    // x load beats
    input  wire [               RD_PORTS-1:0] s_xld_valid,
    output wire [               RD_PORTS-1:0] s_xld_ready,
    input  wire [RD_PORTS*`MW_AXI_DATA_W-1:0] s_xld_data,
    input  wire [   RD_PORTS*`MW_XADDR_W-1:0] s_xld_entry,
    input  wire [             RD_PORTS*4-1:0] s_xld_count,
    output reg                                m_xload_done,
    // SECDED injection and results
    input  wire [                        1:0] ecc_inject,
    input  wire [          `MW_ECC_BIT_W-1:0] ecc_inject_bit0,
    input  wire [          `MW_ECC_BIT_W-1:0] ecc_inject_bit1,
    input  wire [            `MW_XADDR_W-1:0] ecc_inject_entry,
    output reg                                m_inject_done,
    output reg  [          `MW_ECC_CNT_W-1:0] m_ecc_corr,
    output reg  [          `MW_ECC_CNT_W-1:0] m_ecc_uncorr,
    output reg                                m_ecc_err_valid,
    output reg  [            `MW_XADDR_W-1:0] m_ecc_err_entry,
    input  wire                               job_prec,
    input  wire                               abort,
    output wire                               idle
);

  localparam X_REPLICAS = (LANES + 7) / 8;
  localparam REPLICA_LANES = LANES / X_REPLICAS;
  localparam X_BANKS = (TILE_ENTRIES > `MW_SMALL_TILE) ? 16 : 8;
  localparam ENTRY_W = $clog2(TILE_ENTRIES);
  localparam BANK_W = $clog2(X_BANKS);
  localparam ROW_W = ENTRY_W - BANK_W;
  localparam PORT_W = (RD_PORTS > 1) ? $clog2(RD_PORTS) : 1;
  localparam BEAT_ENTRIES = 8;
  localparam SUM_W = $clog2(RD_PORTS * BEAT_ENTRIES + 1);
  localparam ECC_BANKS = X_REPLICAS * X_BANKS;
  localparam SLICE_ROWS = 256;
  localparam BANK_ROWS = TILE_ENTRIES / X_BANKS;
  localparam X_SLICES = (BANK_ROWS > SLICE_ROWS) ? BANK_ROWS / SLICE_ROWS : 1;
  localparam SLICE_SPAN = TILE_ENTRIES / X_SLICES;
  localparam HALF = TILE_ENTRIES / 2;
  localparam HALVES = (X_SLICES > 1) ? 2 : 1;
  localparam PATHS = HALVES * X_BANKS;
  localparam XW = `MW_XADDR_W;
  localparam BEAT_W = `MW_AXI_DATA_W;
  localparam B32_W = 32;
  localparam ARRANGED_W = BEAT_ENTRIES * `MW_FP_W;
  localparam B64_ENTRIES = BEAT_W / `MW_FP_W;

  integer p;
  integer q;
  integer i;

  // Accept nothing in reset or in the cycle after it
  reg run_reg;
  wire run;

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg <= 1'b0;
    end else begin
      run_reg <= 1'b1;
    end
  end

  assign run = run_reg && rst_n;

  // Load state
  reg                         load_active_reg;
  reg  [     `MW_XADDR_W-1:0] load_count_reg;
  reg  [     `MW_XADDR_W-1:0] load_base_reg;
  reg  [     `MW_XADDR_W-1:0] load_written_reg;
  reg                         wait_valid_reg;
  reg  [     `MW_XADDR_W-1:0] wait_count_reg;
  reg  [     `MW_XADDR_W-1:0] wait_base_reg;
  reg  [           SUM_W-1:0] beat_sum_reg;
  reg  [          PORT_W-1:0] port_pointer_reg;

  // Map each beat onto banks
  reg  [         ENTRY_W-1:0] beat_start       [0:RD_PORTS-1];
  reg  [         X_BANKS-1:0] beat_mask        [0:RD_PORTS-1];
  reg  [   X_BANKS*ROW_W-1:0] beat_row         [0:RD_PORTS-1];
  reg  [X_BANKS*`MW_FP_W-1:0] beat_value       [0:RD_PORTS-1];
  reg  [          BEAT_W-1:0] beat_turned;
  reg  [      ARRANGED_W-1:0] beat_word;
  reg  [                 2:0] turn;
  reg  [         X_BANKS-1:0] higher_mask      [0:RD_PORTS-1];
  reg  [        RD_PORTS-1:0] beat_held;
  reg  [        RD_PORTS-1:0] beat_half;
  reg  [         X_BANKS-1:0] half_room        [0:RD_PORTS-1];
  reg  [        RD_PORTS-1:0] beat_accept;
  reg  [           PATHS-1:0] load_push;
  reg  [     PATHS*ROW_W-1:0] load_row;
  reg  [  PATHS*`MW_FP_W-1:0] load_data;
  reg  [           SUM_W-1:0] beat_sum;
  reg  [          BANK_W-1:0] offset;
  reg  [          PORT_W-1:0] rank_p;
  reg  [          PORT_W-1:0] rank_q;

  reg  [         X_BANKS-1:0] beat_hit         [0:RD_PORTS-1];
  reg  [           PATHS-1:0] load_inject;
  wire [           PATHS-1:0] load_room_all;
  wire [X_REPLICAS*PATHS-1:0] load_room;
  wire [      X_REPLICAS-1:0] load_empty;
  wire [      X_REPLICAS-1:0] replica_busy;
  wire [       ECC_BANKS-1:0] ecc_corrected;
  wire [       ECC_BANKS-1:0] ecc_bad;
  wire [ ECC_BANKS*ROW_W-1:0] ecc_row;

  // Register the injection request
  reg  [                 1:0] inject_mode_reg;
  reg                         inject_wait_reg;
  reg  [   `MW_ECC_BIT_W-1:0] inject_bit0_reg;
  reg  [   `MW_ECC_BIT_W-1:0] inject_bit1_reg;
  reg  [     `MW_XADDR_W-1:0] inject_entry_reg;
  reg  [         X_BANKS-1:0] inject_bank;
  wire                        inject_armed;

  always @(posedge clk) begin
    if (!rst_n) begin
      inject_mode_reg  <= 2'b00;
      inject_bit0_reg  <= {`MW_ECC_BIT_W{1'b0}};
      inject_bit1_reg  <= {`MW_ECC_BIT_W{1'b0}};
      inject_entry_reg <= {`MW_XADDR_W{1'b0}};
    end else begin
      inject_mode_reg <= ecc_inject;
      if (ecc_inject != 2'b00) begin
        inject_bit0_reg  <= ecc_inject_bit0;
        inject_bit1_reg  <= ecc_inject_bit1;
        inject_entry_reg <= ecc_inject_entry;
      end
    end
  end

  // Wait after an injection until the request is seen cleared, because the
  // registered copy lags the command processor by a cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      inject_wait_reg <= 1'b0;
      m_inject_done   <= 1'b0;
    end else begin
      m_inject_done <= (load_inject != 0);
      if (load_inject != 0) begin
        inject_wait_reg <= 1'b1;
      end else if (inject_mode_reg == 2'b00) begin
        inject_wait_reg <= 1'b0;
      end
    end
  end

  assign inject_armed = (inject_mode_reg != 2'b00) && !inject_wait_reg &&
      (inject_entry_reg[`MW_XADDR_W-1:ENTRY_W] == 0);

  always @* begin
    for (i = 0; i < X_BANKS; i = i + 1) begin
      inject_bank[i] = inject_armed && (inject_entry_reg[BANK_W-1:0] == i[BANK_W-1:0]);
    end
  end

  always @* begin
    for (p = 0; p < RD_PORTS; p = p + 1) begin
      beat_start[p] = s_xld_entry[p*`MW_XADDR_W+:ENTRY_W];
      beat_mask[p]  = {X_BANKS{1'b0}};
      beat_row[p]   = {X_BANKS * ROW_W{1'b0}};
      beat_value[p] = {X_BANKS * `MW_FP_W{1'b0}};
      beat_hit[p]   = {X_BANKS{1'b0}};
      for (i = 0; i < X_BANKS; i = i + 1) begin
        offset = i[BANK_W-1:0] - beat_start[p][BANK_W-1:0];
        beat_mask[p][i] = ({{(4 - BANK_W + 1) {1'b0}}, offset} < {1'b0, s_xld_count[p*4+:4]});
        beat_row[p][i*ROW_W+:ROW_W] = beat_start[p][ENTRY_W-1:BANK_W] +
            {{(ROW_W - 1) {1'b0}}, (i[BANK_W-1:0] < beat_start[p][BANK_W-1:0])};
        beat_hit[p][i] = inject_bank[i] && beat_mask[p][i] &&
            (beat_row[p][i*ROW_W+:ROW_W] == inject_entry_reg[ENTRY_W-1:BANK_W]);
      end

      // Turn the beat so that bank i finds its word at position i mod 8
      // A binary64 word spans two 32-bit positions, so its turn is twice the
      // start entry.
      if (job_prec == `MW_PREC_B32) begin
        turn = beat_start[p][2:0];
      end else begin
        turn = {beat_start[p][1:0], 1'b0};
      end
      beat_turned = s_xld_data[p*BEAT_W+:BEAT_W];
      if (turn[0]) begin
        beat_turned = {beat_turned[0+:BEAT_W-B32_W], beat_turned[BEAT_W-B32_W+:B32_W]};
      end
      if (turn[1]) begin
        beat_turned = {beat_turned[0+:BEAT_W-2*B32_W], beat_turned[BEAT_W-2*B32_W+:2*B32_W]};
      end
      if (turn[2]) begin
        beat_turned = {beat_turned[0+:BEAT_W-4*B32_W], beat_turned[BEAT_W-4*B32_W+:4*B32_W]};
      end

      // Arrange the turned beat into words of the job precision
      for (i = 0; i < BEAT_ENTRIES; i = i + 1) begin
        if (job_prec == `MW_PREC_B32) begin
          beat_word[i*`MW_FP_W+:`MW_FP_W] = {32'h0, beat_turned[i*B32_W+:B32_W]};
        end else begin
          beat_word[i*`MW_FP_W+:`MW_FP_W] = beat_turned[(i%B64_ENTRIES)*`MW_FP_W+:`MW_FP_W];
        end
      end

      // Give each bank its word
      for (i = 0; i < X_BANKS; i = i + 1) begin
        beat_value[p][i*`MW_FP_W+:`MW_FP_W] = beat_word[(i%BEAT_ENTRIES)*`MW_FP_W+:`MW_FP_W];
      end
    end
  end

  // Hold the beats of a waiting load
  // A load waits only with halves, in the half that the running load does not
  // write, so the top entry bit tells its beats apart.
  always @* begin
    for (p = 0; p < RD_PORTS; p = p + 1) begin
      beat_held[p] = wait_valid_reg &&
          (s_xld_entry[p*`MW_XADDR_W+ENTRY_W-1] == wait_base_reg[ENTRY_W-1]);
    end
  end

  // Find the half of each beat
  // Each bank has a write FIFO per half, so beats of different halves never
  // compete for a bank.
  always @* begin
    for (p = 0; p < RD_PORTS; p = p + 1) begin
      if (HALVES > 1) begin
        beat_half[p] = s_xld_entry[p*`MW_XADDR_W+ENTRY_W-1];
      end else begin
        beat_half[p] = 1'b0;
      end
      half_room[p] = beat_half[p] ? load_room_all[PATHS-1-:X_BANKS] : load_room_all[X_BANKS-1:0];
    end
  end

  // Accept beats whose banks in their half are free of higher-priority beats
  always @* begin
    for (p = 0; p < RD_PORTS; p = p + 1) begin
      higher_mask[p] = {X_BANKS{1'b0}};
      rank_p = p[PORT_W-1:0] - port_pointer_reg;
      for (q = 0; q < RD_PORTS; q = q + 1) begin
        rank_q = q[PORT_W-1:0] - port_pointer_reg;
        if (q != p && s_xld_valid[q] && !beat_held[q] && (beat_half[q] == beat_half[p]) &&
            rank_q < rank_p) begin
          higher_mask[p] = higher_mask[p] | beat_mask[q];
        end
      end
      beat_accept[p] = ((beat_mask[p] & ~half_room[p]) == 0) && !beat_held[p] &&
          ((beat_mask[p] & higher_mask[p]) == 0);
    end
  end

  assign s_xld_ready = !run ? {RD_PORTS{1'b0}} : abort ? {RD_PORTS{1'b1}} :
      load_active_reg ? beat_accept : {RD_PORTS{1'b0}};

  // Merge accepted beats per bank and half
  always @* begin
    load_push = {PATHS{1'b0}};
    load_inject = {PATHS{1'b0}};
    load_row = {PATHS * ROW_W{1'b0}};
    load_data = {PATHS * `MW_FP_W{1'b0}};
    beat_sum = {SUM_W{1'b0}};
    for (p = 0; p < RD_PORTS; p = p + 1) begin
      if (s_xld_valid[p] && beat_accept[p] && load_active_reg && run) begin
        beat_sum = beat_sum + {{(SUM_W - 4) {1'b0}}, s_xld_count[p*4+:4]};
      end
      if (s_xld_valid[p] && s_xld_ready[p] && !abort) begin
        for (i = 0; i < PATHS; i = i + 1) begin
          if (beat_mask[p][i%X_BANKS] && (beat_half[p] == (i >= X_BANKS))) begin
            load_push[i] = 1'b1;
            load_inject[i] = load_inject[i] | beat_hit[p][i%X_BANKS];
            load_row[i*ROW_W+:ROW_W] = load_row[i*ROW_W+:ROW_W] |
                beat_row[p][(i%X_BANKS)*ROW_W+:ROW_W];
            load_data[i*`MW_FP_W+:`MW_FP_W] = load_data[i*`MW_FP_W+:`MW_FP_W] |
                beat_value[p][(i%X_BANKS)*`MW_FP_W+:`MW_FP_W];
          end
        end
      end
    end
  end

  // Combine room over replicas
  genvar g;
  genvar rep;
  generate
    for (g = 0; g < PATHS; g = g + 1) begin : g_room
      wire [X_REPLICAS-1:0] column;
      for (rep = 0; rep < X_REPLICAS; rep = rep + 1) begin : g_rep
        assign column[rep] = load_room[rep*PATHS+g];
      end
      assign load_room_all[g] = &column;
    end
  endgenerate

  // Count written entries
  // A load requested while another runs waits. It starts on the done edge of
  // the running one, whose writes have then all reached their banks.
  wire load_finish = load_active_reg && (load_written_reg == load_count_reg) &&
      (beat_sum_reg == 0) && (&load_empty);

  always @(posedge clk) begin
    if (!rst_n) begin
      load_active_reg  <= 1'b0;
      wait_valid_reg   <= 1'b0;
      load_written_reg <= {`MW_XADDR_W{1'b0}};
      beat_sum_reg     <= {SUM_W{1'b0}};
      port_pointer_reg <= {PORT_W{1'b0}};
      m_xload_done     <= 1'b0;
    end else begin
      beat_sum_reg <= abort ? {SUM_W{1'b0}} : beat_sum;
      m_xload_done <= 1'b0;
      if (s_xld_valid != 0) begin
        port_pointer_reg <= port_pointer_reg + 1'b1;
      end
      if (abort) begin
        load_active_reg <= 1'b0;
        wait_valid_reg  <= 1'b0;
      end else if (load_finish) begin
        m_xload_done     <= 1'b1;
        load_active_reg  <= wait_valid_reg || s_xload_fire;
        wait_valid_reg   <= 1'b0;
        load_written_reg <= {`MW_XADDR_W{1'b0}};
      end else begin
        if (s_xload_fire) begin
          load_active_reg <= 1'b1;
          wait_valid_reg  <= load_active_reg;
        end
        if (load_active_reg) begin
          load_written_reg <= load_written_reg + {{(`MW_XADDR_W - SUM_W) {1'b0}}, beat_sum_reg};
        end else if (s_xload_fire) begin
          load_written_reg <= {`MW_XADDR_W{1'b0}};
        end
      end
    end
  end

  // Take the parameters of a load that starts, or park them while one runs
  wire load_take = s_xload_fire && (!load_active_reg || (load_finish && !wait_valid_reg));
  wire wait_take = load_finish && wait_valid_reg;

  // Reset the load extents, which the load finish, the beat hold and the slice
  // sleep compare
  always @(posedge clk) begin
    if (!rst_n) begin
      load_count_reg <= {`MW_XADDR_W{1'b0}};
      load_base_reg  <= {`MW_XADDR_W{1'b0}};
      wait_count_reg <= {`MW_XADDR_W{1'b0}};
      wait_base_reg  <= {`MW_XADDR_W{1'b0}};
    end else begin
      if (load_take) begin
        load_count_reg <= s_xload_count;
        load_base_reg  <= s_xload_base;
      end else if (wait_take) begin
        load_count_reg <= wait_count_reg;
        load_base_reg  <= wait_base_reg;
      end
      if (s_xload_fire && load_active_reg && !load_finish) begin
        wait_count_reg <= s_xload_count;
        wait_base_reg  <= s_xload_base;
      end
    end
  end

  // Sample the sleep enable when a job starts
  reg sleep_job_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sleep_job_reg <= 1'b0;
    end else if (job_start) begin
      sleep_job_reg <= sleep_en;
    end
  end

  // Keep awake every slice with an entry in either half's extent or in a load
  // that is requested, running or waiting
  // The load terms wake a slice in the cycle after the load request, before
  // its first beat can be written, whatever the extents show by then.
  wire [XW:0] fire_end = {1'b0, s_xload_base} + {1'b0, s_xload_count};
  wire [XW:0] load_end = {1'b0, load_base_reg} + {1'b0, load_count_reg};
  wire [XW:0] wait_end = {1'b0, wait_base_reg} + {1'b0, wait_count_reg};
  wire [X_SLICES-1:0] slice_used;
  reg [X_SLICES-1:0] sleep_reg;

  genvar sl;
  generate
    for (sl = 0; sl < X_SLICES; sl = sl + 1) begin : g_slice
      localparam [XW:0] FIRST = sl * SLICE_SPAN;
      localparam [XW:0] NEXT = (sl + 1) * SLICE_SPAN;
      wire in_lo = ({1'b0, s_xext_lo} > FIRST);
      wire in_hi;
      wire in_fire = s_xload_fire && (fire_end > FIRST) && ({1'b0, s_xload_base} < NEXT);
      wire in_load = load_active_reg && (load_end > FIRST) && ({1'b0, load_base_reg} < NEXT);
      wire in_wait = wait_valid_reg && (wait_end > FIRST) && ({1'b0, wait_base_reg} < NEXT);

      if (sl * SLICE_SPAN >= HALF) begin : g_upper
        localparam [XW:0] HALF_FIRST = sl * SLICE_SPAN - HALF;
        assign in_hi = ({1'b0, s_xext_hi} > HALF_FIRST);
      end else begin : g_lower
        assign in_hi = 1'b0;
      end

      assign slice_used[sl] = in_lo || in_hi || in_fire || in_load || in_wait;
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      sleep_reg <= {X_SLICES{1'b0}};
    end else begin
      sleep_reg <= {X_SLICES{sleep_job_reg}} & ~slice_used;
    end
  end

  // Replicas
  generate
    for (rep = 0; rep < X_REPLICAS; rep = rep + 1) begin : g_replica
      localparam FIRST = rep * REPLICA_LANES;

      mw_xbuf_replica #(
          .LANES  (REPLICA_LANES),
          .BANKS  (X_BANKS),
          .ENTRY_W(ENTRY_W),
          .HALVES (HALVES)
      ) u_replica (
          .clk          (clk),
          .rst_n        (rst_n),
          .run          (run),
          .abort        (abort),
          .s_xreq_valid (s_xreq_valid[FIRST+:REPLICA_LANES]),
          .s_xreq_ready (s_xreq_ready[FIRST+:REPLICA_LANES]),
          .s_xreq_addr  (s_xreq_addr[FIRST*`MW_XADDR_W+:REPLICA_LANES*`MW_XADDR_W]),
          .m_xrsp_valid (m_xrsp_valid[FIRST+:REPLICA_LANES]),
          .m_xrsp_ready (m_xrsp_ready[FIRST+:REPLICA_LANES]),
          .m_xrsp_data  (m_xrsp_data[FIRST*`MW_FP_W+:REPLICA_LANES*`MW_FP_W]),
          .load_push    (load_push),
          .load_row     (load_row),
          .load_data    (load_data),
          .load_inject  (load_inject),
          .inject_double(inject_mode_reg[`MW_INJ_X_DOUBLE]),
          .inject_bit0  (inject_bit0_reg),
          .inject_bit1  (inject_bit1_reg),
          .load_room    (load_room[rep*PATHS+:PATHS]),
          .load_empty   (load_empty[rep]),
          .sleep        (sleep_reg),
          .ecc_corrected(ecc_corrected[rep*X_BANKS+:X_BANKS]),
          .ecc_bad      (ecc_bad[rep*X_BANKS+:X_BANKS]),
          .ecc_row      (ecc_row[rep*X_BANKS*ROW_W+:X_BANKS*ROW_W]),
          .busy         (replica_busy[rep])
      );
    end
  endgenerate

  // Count corrected and uncorrectable reads and report the first uncorrectable one
  reg [`MW_ECC_CNT_W-1:0] corrected_sum;
  reg [`MW_ECC_CNT_W-1:0] bad_sum;
  reg [      ENTRY_W-1:0] bad_entry;
  reg                     reported_reg;

  always @* begin
    corrected_sum = {`MW_ECC_CNT_W{1'b0}};
    bad_sum       = {`MW_ECC_CNT_W{1'b0}};
    bad_entry     = {ENTRY_W{1'b0}};
    for (i = ECC_BANKS - 1; i >= 0; i = i - 1) begin
      corrected_sum = corrected_sum + {{(`MW_ECC_CNT_W - 1) {1'b0}}, ecc_corrected[i]};
      bad_sum       = bad_sum + {{(`MW_ECC_CNT_W - 1) {1'b0}}, ecc_bad[i]};
      if (ecc_bad[i]) begin
        bad_entry = {ecc_row[i*ROW_W+:ROW_W], i[BANK_W-1:0]};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      m_ecc_corr      <= {`MW_ECC_CNT_W{1'b0}};
      m_ecc_uncorr    <= {`MW_ECC_CNT_W{1'b0}};
      m_ecc_err_valid <= 1'b0;
      reported_reg    <= 1'b0;
    end else begin
      m_ecc_corr      <= corrected_sum;
      m_ecc_uncorr    <= bad_sum;
      m_ecc_err_valid <= (ecc_bad != 0) && !reported_reg && !abort;
      if (abort) begin
        reported_reg <= 1'b0;
      end else if (ecc_bad != 0) begin
        reported_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if ((ecc_bad != 0) && !reported_reg) begin
      m_ecc_err_entry <= {{(`MW_XADDR_W - ENTRY_W) {1'b0}}, bad_entry};
    end
  end

  assign idle = !load_active_reg && (beat_sum_reg == 0) && (&load_empty) && (replica_busy == 0);

endmodule
