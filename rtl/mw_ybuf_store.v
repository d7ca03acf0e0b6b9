// y buffer banks and SECDED

`include "mw_defs.vh"

module mw_ybuf_store #(
    parameter TILE_ENTRIES = 16384,
    parameter Y_BANKS = 8,
    parameter UPD_RATE = 2,
    parameter WB_ROWS = 4
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          run,
    input  wire                          abort,
    // row tile
    input  wire                          tile_fire,
    input  wire                          tile_active,
    input  wire                          pipe_busy,
    output wire                          store_ready,
    output wire                          sweep,
    input  wire [         `MW_ROW_W-1:0] tile_rows_next,
    // bank sleep
    input  wire                          sleep_en,
    input  wire                          job_start,
    // sums to write
    input  wire [          UPD_RATE-1:0] write_valid,
    input  wire [UPD_RATE*`MW_ROW_W-1:0] write_row,
    input  wire [ UPD_RATE*`MW_FP_W-1:0] write_data,
    // writeback group reads
    input  wire                          group_issue,
    // The group is aligned, so its low row bits are zero
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [         `MW_ROW_W-1:0] group_row,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [           WB_ROWS-1:0] group_mask,
    // update reads
    input  wire [          UPD_RATE-1:0] read_valid,
    input  wire [UPD_RATE*`MW_ROW_W-1:0] read_row,
    // read data, two cycles after the read
    output wire [  Y_BANKS*`MW_FP_W-1:0] bank_data,
    output wire [           Y_BANKS-1:0] bank_used,
    output wire [           Y_BANKS-1:0] write_busy,
    // SECDED
    input  wire [                   1:0] ecc_inject,
    input  wire [     `MW_ECC_BIT_W-1:0] ecc_inject_bit0,
    input  wire [     `MW_ECC_BIT_W-1:0] ecc_inject_bit1,
    input  wire [         `MW_ROW_W-1:0] ecc_inject_entry,
    output reg                           m_inject_done,
    output reg  [     `MW_ECC_CNT_W-1:0] m_ecc_corr,
    output reg  [     `MW_ECC_CNT_W-1:0] m_ecc_uncorr,
    output reg                           m_ecc_err_valid,
    output reg  [         `MW_ROW_W-1:0] m_ecc_err_entry,
    output wire                          ecc_hold
);

  localparam FP_W = `MW_FP_W;
  localparam ROW_W = `MW_ROW_W;
  localparam ENTRY_W = $clog2(TILE_ENTRIES);
  localparam BANK_W = $clog2(Y_BANKS);
  localparam GROUP_W = $clog2(WB_ROWS);
  localparam BROW_W = ENTRY_W - BANK_W;
  localparam BANK_ROWS = TILE_ENTRIES / Y_BANKS;
  localparam ECC_W = `MW_ECC_W;
  localparam TAG_W = 8;
  localparam CODE_W = FP_W + TAG_W;
  localparam WORD_W = ECC_W + TAG_W;
  localparam PORT_W = (UPD_RATE > 1) ? $clog2(UPD_RATE) : 1;
  localparam [TAG_W-1:0] TAG_LAST = {TAG_W{1'b1}};
  localparam SLICE_ROWS = 256;
  localparam [BROW_W-1:0] SLICE_LAST = SLICE_ROWS - 1;
  localparam SLICES = BANK_ROWS / SLICE_ROWS;
  localparam SLICE_SPAN = SLICE_ROWS * Y_BANKS;

  integer                      u;
  integer                      j;

  wire    [       Y_BANKS-1:0] bank_valid;
  wire    [Y_BANKS*BROW_W-1:0] bank_row;
  wire    [       Y_BANKS-1:0] bank_corrected;
  wire    [       Y_BANKS-1:0] bank_failed;
  wire    [       Y_BANKS-1:0] cmd_load;
  wire    [       Y_BANKS-1:0] port_load;
  wire    [      UPD_RATE-1:0] word_load;
  reg     [         TAG_W-1:0] tag_reg;
  reg                          sweep_reg;

  // Tag the words of each row tile, and sweep the banks after reset and
  // before the tag wraps so that no stale word carries the current tag. The
  // sweep writes one row of every slice at once.
  // An uncorrectable word also calls for a sweep before the next row tile,
  // because its tag cannot be trusted and it would fail every later read.
  reg     [        BROW_W-1:0] sweep_row_reg;
  reg                          scrub_reg;
  reg                          failed_any;
  wire                         sweep_start;

  assign sweep_start = run && !sweep_reg && !tile_active && ((tag_reg == TAG_LAST) || scrub_reg) &&
      !pipe_busy && (write_busy == 0);

  always @(posedge clk) begin
    if (!rst_n) begin
      tag_reg       <= TAG_LAST;
      sweep_reg     <= 1'b0;
      sweep_row_reg <= {BROW_W{1'b0}};
      scrub_reg     <= 1'b0;
    end else begin
      if (failed_any) begin
        scrub_reg <= 1'b1;
      end else if (sweep_start) begin
        scrub_reg <= 1'b0;
      end
      if (sweep_start) begin
        sweep_reg     <= 1'b1;
        sweep_row_reg <= {BROW_W{1'b0}};
      end else if (sweep_reg) begin
        sweep_row_reg <= sweep_row_reg + 1'b1;
        if (sweep_row_reg == SLICE_LAST) begin
          sweep_reg <= 1'b0;
          tag_reg   <= {TAG_W{1'b0}};
        end
      end
      if (tile_fire) begin
        tag_reg <= tag_reg + 1'b1;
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

  // Keep the row tile's slices awake, and every slice for the sweep
  // A slice wakes in the cycle after the row tile is taken or the sweep
  // starts. It goes to sleep only in a cycle with no update in the pipeline
  // and no bank command, so that the writes an abort leaves draining still
  // find their slices awake.
  reg [ROW_W-1:0] rows_reg;
  reg [SLICES-1:0] sleep_reg;
  reg [SLICES-1:0] sleep_want;
  wire [ROW_W-1:0] rows_now = tile_fire ? tile_rows_next : rows_reg;
  wire [Y_BANKS-1:0] bank_busy;
  wire quiet = !pipe_busy && (bank_busy == 0);

  always @* begin
    for (j = 0; j < SLICES; j = j + 1) begin
      sleep_want[j] = sleep_job_reg && !sweep_start && !sweep_reg &&
          (j * SLICE_SPAN >= {{(32 - ROW_W) {1'b0}}, rows_now});
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rows_reg  <= {ROW_W{1'b0}};
      sleep_reg <= {SLICES{1'b0}};
    end else begin
      if (tile_fire) begin
        rows_reg <= tile_rows_next;
      end
      sleep_reg <= sleep_want & (sleep_reg | {SLICES{quiet}});
    end
  end

  // Arm an injection until its write is done and the command processor drops it
  reg                inject_armed_reg;
  reg                inject_sent_reg;
  reg [   ROW_W-1:0] inject_entry_reg;
  reg [  WORD_W-1:0] inject_mask_reg;
  reg [UPD_RATE-1:0] inject_hit;

  always @* begin
    for (u = 0; u < UPD_RATE; u = u + 1) begin
      inject_hit[u] = inject_armed_reg && write_valid[u] &&
          (write_row[u*ROW_W+:ROW_W] == inject_entry_reg);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      inject_armed_reg <= 1'b0;
      inject_sent_reg  <= 1'b0;
      m_inject_done    <= 1'b0;
    end else begin
      inject_armed_reg <= (ecc_inject != 2'b00) && !inject_sent_reg && (inject_hit == 0);
      if (inject_hit != 0) begin
        inject_sent_reg <= 1'b1;
      end else if (ecc_inject == 2'b00) begin
        inject_sent_reg <= 1'b0;
      end
      m_inject_done <= (inject_hit != 0);
    end
  end

  // Copy the injection entry and bits while an injection is requested
  // The entry is reset because the write compare reads it before the first
  // injection.
  always @(posedge clk) begin
    if (!rst_n) begin
      inject_entry_reg <= {ROW_W{1'b0}};
    end else if (ecc_inject != 2'b00) begin
      inject_entry_reg <= ecc_inject_entry;
    end
  end

  always @(posedge clk) begin
    if (ecc_inject != 2'b00) begin
      for (j = 0; j < WORD_W; j = j + 1) begin
        inject_mask_reg[j] <= (ecc_inject_bit0 == j[`MW_ECC_BIT_W-1:0]) ||
            (ecc_inject[1] && (ecc_inject_bit1 == j[`MW_ECC_BIT_W-1:0]));
      end
    end
  end

  // Encode each sum together with the row tile tag
  wire [UPD_RATE*WORD_W-1:0] write_word;

  genvar e;
  generate
    for (e = 0; e < UPD_RATE; e = e + 1) begin : g_enc
      wire [`MW_ECC_CHECK_W-1:0] check;

      mw_ecc_enc #(
          .DATA_W(CODE_W)
      ) u_enc (
          .data ({tag_reg, write_data[e*FP_W+:FP_W]}),
          .check(check)
      );

      assign write_word[e*WORD_W+:WORD_W] = {tag_reg, check, write_data[e*FP_W+:FP_W]} ^
          (inject_hit[e] ? inject_mask_reg : {WORD_W{1'b0}});
    end
  endgenerate

  // Register each port's write word once, and let every bank pick its port
  // At most UPD_RATE writes reach the banks in a cycle, so the words are held
  // per port rather than per bank. No sum is written during the sweep, so the
  // zero word loaded at its start stays in place until its last write.
  reg [WORD_W-1:0] word_reg[0:UPD_RATE-1];

  assign word_load = write_valid | {UPD_RATE{sweep_start}};

  always @(posedge clk) begin
    for (u = 0; u < UPD_RATE; u = u + 1) begin
      if (word_load[u]) begin
        word_reg[u] <= sweep_start ? {WORD_W{1'b0}} : write_word[u*WORD_W+:WORD_W];
      end
    end
  end

  genvar b;
  generate
    for (b = 0; b < Y_BANKS; b = b + 1) begin : g_bank
      reg               cmd_en_reg;
      reg               cmd_we_reg;
      reg               cmd_all_reg;
      reg [ BROW_W-1:0] cmd_row_reg;
      reg [ PORT_W-1:0] cmd_port_reg;
      reg               next_en;
      reg               next_we;
      reg [ BROW_W-1:0] next_row;
      reg [ PORT_W-1:0] next_port;
      reg [ENTRY_W-1:0] row_probe;

      // Sweep, then writes, then writeback reads, then update reads
      always @* begin
        next_en   = 1'b0;
        next_we   = 1'b0;
        next_row  = {BROW_W{1'b0}};
        next_port = {PORT_W{1'b0}};
        if (sweep_reg) begin
          next_en  = 1'b1;
          next_we  = 1'b1;
          next_row = sweep_row_reg;
        end
        for (u = 0; u < UPD_RATE; u = u + 1) begin
          row_probe = write_row[u*ROW_W+:ENTRY_W];
          if (write_valid[u] && row_probe[BANK_W-1:0] == b) begin
            next_en   = 1'b1;
            next_we   = 1'b1;
            next_row  = row_probe[ENTRY_W-1:BANK_W];
            next_port = u[PORT_W-1:0];
          end
        end
        if (!next_en && group_issue) begin
          for (j = 0; j < WB_ROWS; j = j + 1) begin
            row_probe = {group_row[ENTRY_W-1:GROUP_W], j[GROUP_W-1:0]};
            if (group_mask[j] && row_probe[BANK_W-1:0] == b) begin
              next_en  = 1'b1;
              next_row = row_probe[ENTRY_W-1:BANK_W];
            end
          end
        end
        if (!next_en) begin
          for (u = 0; u < UPD_RATE; u = u + 1) begin
            row_probe = read_row[u*ROW_W+:ENTRY_W];
            if (read_valid[u] && row_probe[BANK_W-1:0] == b) begin
              next_en  = 1'b1;
              next_row = row_probe[ENTRY_W-1:BANK_W];
            end
          end
        end
      end

      assign cmd_load[b]  = next_en;
      assign port_load[b] = next_we && !sweep_reg;

      // Reset the port select because the sweep after reset writes through it
      // before any sum does. An unknown select would write an undefined word,
      // and with one port its upper value has no word at all.
      always @(posedge clk) begin
        if (!rst_n) begin
          cmd_en_reg   <= 1'b0;
          cmd_we_reg   <= 1'b0;
          cmd_all_reg  <= 1'b0;
          cmd_port_reg <= {PORT_W{1'b0}};
        end else begin
          cmd_en_reg  <= next_en;
          cmd_we_reg  <= next_we;
          cmd_all_reg <= sweep_reg;
          if (port_load[b]) begin
            cmd_port_reg <= next_port;
          end
        end
      end

      always @(posedge clk) begin
        if (cmd_load[b]) begin
          cmd_row_reg <= next_row;
        end
      end

      assign write_busy[b] = cmd_en_reg && cmd_we_reg;
      assign bank_busy[b]  = cmd_en_reg;

      mw_ybuf_bank #(
          .ROWS      (BANK_ROWS),
          .SLICE_ROWS(SLICE_ROWS),
          .TAG_W     (TAG_W)
      ) u_bank (
          .clk          (clk),
          .rst_n        (rst_n),
          .en           (cmd_en_reg),
          .we           (cmd_we_reg),
          .all          (cmd_all_reg),
          .row          (cmd_row_reg),
          .wdata        (word_reg[cmd_port_reg]),
          .tag          (tag_reg),
          .sleep        (sleep_reg),
          .out_valid    (bank_valid[b]),
          .out_row      (bank_row[b*BROW_W+:BROW_W]),
          .out_data     (bank_data[b*FP_W+:FP_W]),
          .out_used     (bank_used[b]),
          .out_corrected(bank_corrected[b]),
          .out_failed   (bank_failed[b])
      );
    end
  endgenerate

  // Count corrected and failed words and report the first failed bank of a cycle
  reg [`MW_ECC_CNT_W-1:0] corr_count;
  reg [`MW_ECC_CNT_W-1:0] failed_count;
  reg [      ENTRY_W-1:0] failed_entry;
  reg                     ecc_hold_reg;

  always @* begin
    corr_count   = {`MW_ECC_CNT_W{1'b0}};
    failed_count = {`MW_ECC_CNT_W{1'b0}};
    failed_any   = 1'b0;
    failed_entry = {ENTRY_W{1'b0}};
    for (j = Y_BANKS - 1; j >= 0; j = j - 1) begin
      if (bank_valid[j] && bank_corrected[j]) begin
        corr_count = corr_count + 1'b1;
      end
      if (bank_valid[j] && bank_failed[j]) begin
        failed_count = failed_count + 1'b1;
        failed_any   = 1'b1;
        failed_entry = {bank_row[j*BROW_W+:BROW_W], j[BANK_W-1:0]};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      m_ecc_corr      <= {`MW_ECC_CNT_W{1'b0}};
      m_ecc_uncorr    <= {`MW_ECC_CNT_W{1'b0}};
      m_ecc_err_valid <= 1'b0;
      ecc_hold_reg    <= 1'b0;
    end else begin
      m_ecc_corr      <= corr_count;
      m_ecc_uncorr    <= failed_count;
      m_ecc_err_valid <= failed_any && !abort;
      if (abort) begin
        ecc_hold_reg <= 1'b0;
      end else if (failed_any) begin
        ecc_hold_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (failed_any) begin
      m_ecc_err_entry <= {{(ROW_W - ENTRY_W) {1'b0}}, failed_entry};
    end
  end

  assign store_ready = !sweep_reg && !scrub_reg && (tag_reg != TAG_LAST);
  assign sweep = sweep_reg;
  assign ecc_hold = ecc_hold_reg;

endmodule
