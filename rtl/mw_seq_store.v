// Mweru-SpMV tile entry store

`include "mw_defs.vh"

module mw_seq_store #(
    parameter LANES = 16,
    parameter DEPTH = 4
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // Table beats, reader 0 credits and reader 1 the walk
    input wire [               1:0] s_valid,
    input wire [`MW_AXI_DATA_W-1:0] s_data,
    input wire [               1:0] s_complete,
    input wire [               1:0] s_last,

    // Whole entries, one register per reader
    output wire [           1:0] m_valid,
    input  wire [           1:0] m_pop,
    output wire [2*LANES*64-1:0] m_data,
    output wire [           1:0] m_last
);

  localparam DATA_W = `MW_AXI_DATA_W;
  localparam TILE_BEATS = LANES / 4;
  localparam TILE_W = LANES * 64;
  localparam BEAT_W = (TILE_BEATS > 1) ? $clog2(TILE_BEATS) : 1;
  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam CNT_W = $clog2(DEPTH + 1);
  localparam RAM_DEPTH = 2 * DEPTH * TILE_BEATS;
  localparam USE_RAM = (RAM_DEPTH * DATA_W > 4096) ? 1 : 0;
  localparam [31:0] LAST_BEAT_32 = TILE_BEATS - 1;
  localparam [BEAT_W-1:0] LAST_BEAT = LAST_BEAT_32[BEAT_W-1:0];
  localparam [31:0] LAST_SLOT_32 = DEPTH - 1;
  localparam [PTR_W-1:0] LAST_SLOT = LAST_SLOT_32[PTR_W-1:0];

  // Room for one more entry per reader, read by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] room;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar reader;

  generate
    if (USE_RAM != 0) begin : g_ram
      // Both readers share one RAM of beats, and each reads its oldest entry into
      // its own register one beat at a time.
      reg [2*PTR_W-1:0] write_slot_reg;
      reg [2*BEAT_W-1:0] write_beat_reg;
      reg [2*PTR_W-1:0] read_slot_reg;
      reg [2*BEAT_W-1:0] read_beat_reg;
      reg [2*CNT_W-1:0] complete_reg;
      reg [1:0] closing_reg;
      reg [1:0] out_valid_reg;
      reg [1:0] out_last_reg;
      reg turn_reg;
      reg land_valid_reg;
      reg land_reader_reg;
      reg [BEAT_W-1:0] land_beat_reg;
      wire [DATA_W-1:0] ram_rdata;
      wire [1:0] want;
      wire [1:0] grant;
      wire [1:0] grant_last;

      // Write each beat at its reader, slot and beat
      wire write_reader = s_valid[1];
      wire [PTR_W-1:0] write_slot = write_reader ? write_slot_reg[PTR_W+:PTR_W] :
          write_slot_reg[0+:PTR_W];
      wire [BEAT_W-1:0] write_beat = write_reader ? write_beat_reg[BEAT_W+:BEAT_W] :
          write_beat_reg[0+:BEAT_W];
      wire [PTR_W+BEAT_W:0] write_addr = {write_reader, write_slot, write_beat};

      // Alternate the read port between the readers
      assign grant[0] = want[0] && (!want[1] || !turn_reg);
      assign grant[1] = want[1] && !grant[0];

      wire read_reader = grant[1];
      wire [PTR_W-1:0] read_slot = read_reader ? read_slot_reg[PTR_W+:PTR_W] :
          read_slot_reg[0+:PTR_W];
      wire [BEAT_W-1:0] read_beat = read_reader ? read_beat_reg[BEAT_W+:BEAT_W] :
          read_beat_reg[0+:BEAT_W];
      wire [PTR_W+BEAT_W:0] read_addr = {read_reader, read_slot, read_beat};

      mw_ram_1r1w #(
          .WIDTH(DATA_W),
          .DEPTH(RAM_DEPTH)
      ) u_ram (
          .clk  (clk),
          .wen  (s_valid != 2'b00),
          .waddr(write_addr),
          .wdata(s_data),
          .ren  (grant != 2'b00),
          .raddr(read_addr),
          .rdata(ram_rdata),
          .sleep(1'b0)
      );

      for (reader = 0; reader < 2; reader = reader + 1) begin : g_reader
        wire [PTR_W-1:0] slot_in = write_slot_reg[reader*PTR_W+:PTR_W];
        wire [BEAT_W-1:0] beat_in = write_beat_reg[reader*BEAT_W+:BEAT_W];
        wire [PTR_W-1:0] slot_out = read_slot_reg[reader*PTR_W+:PTR_W];
        wire [BEAT_W-1:0] beat_out = read_beat_reg[reader*BEAT_W+:BEAT_W];
        wire [CNT_W-1:0] complete = complete_reg[reader*CNT_W+:CNT_W];
        wire entry_in = s_valid[reader] && s_complete[reader];
        reg [DEPTH-1:0] last_flags_reg;
        reg [TILE_W-1:0] out_data_reg;

        // Read only into an empty register, and not while its last beat lands
        assign want[reader] = !out_valid_reg[reader] && !closing_reg[reader] &&
            (complete != {CNT_W{1'b0}});
        assign grant_last[reader] = grant[reader] && (beat_out == LAST_BEAT);
        assign room[reader] = ({1'b0, complete} + {{CNT_W{1'b0}}, closing_reg[reader]} +
            {{CNT_W{1'b0}}, out_valid_reg[reader]}) < DEPTH;

        // Count beats and entries written
        always @(posedge clk) begin
          if (!rst_n || flush) begin
            write_slot_reg[reader*PTR_W+:PTR_W]   <= {PTR_W{1'b0}};
            write_beat_reg[reader*BEAT_W+:BEAT_W] <= {BEAT_W{1'b0}};
          end else if (s_valid[reader]) begin
            write_beat_reg[reader*BEAT_W+:BEAT_W] <= s_complete[reader] ? {BEAT_W{1'b0}} :
                beat_in + 1'b1;
            if (s_complete[reader]) begin
              write_slot_reg[reader*PTR_W+:PTR_W] <= (slot_in == LAST_SLOT) ? {PTR_W{1'b0}} :
                  slot_in + 1'b1;
            end
          end
        end

        always @(posedge clk) begin
          if (entry_in) last_flags_reg[slot_in] <= s_last[reader];
        end

        // Count entries complete and not yet read
        always @(posedge clk) begin
          if (!rst_n || flush) begin
            complete_reg[reader*CNT_W+:CNT_W] <= {CNT_W{1'b0}};
          end else begin
            complete_reg[reader*CNT_W+:CNT_W] <= complete +
                {{(CNT_W - 1) {1'b0}}, entry_in} - {{(CNT_W - 1) {1'b0}}, grant_last[reader]};
          end
        end

        // Step through the beats of the oldest entry
        always @(posedge clk) begin
          if (!rst_n || flush) begin
            read_slot_reg[reader*PTR_W+:PTR_W]   <= {PTR_W{1'b0}};
            read_beat_reg[reader*BEAT_W+:BEAT_W] <= {BEAT_W{1'b0}};
            closing_reg[reader]                  <= 1'b0;
            out_valid_reg[reader]                <= 1'b0;
          end else begin
            closing_reg[reader] <= grant_last[reader];
            if (grant[reader]) begin
              read_beat_reg[reader*BEAT_W+:BEAT_W] <= grant_last[reader] ? {BEAT_W{1'b0}} :
                  beat_out + 1'b1;
            end
            if (grant_last[reader]) begin
              read_slot_reg[reader*PTR_W+:PTR_W] <= (slot_out == LAST_SLOT) ? {PTR_W{1'b0}} :
                  slot_out + 1'b1;
            end
            if (closing_reg[reader]) out_valid_reg[reader] <= 1'b1;
            else if (m_pop[reader]) out_valid_reg[reader] <= 1'b0;
          end
        end

        always @(posedge clk) begin
          if (!rst_n) out_last_reg[reader] <= 1'b0;
          else if (grant_last[reader]) out_last_reg[reader] <= last_flags_reg[slot_out];
        end

        // Land each beat in its place
        always @(posedge clk) begin
          if (land_valid_reg && (land_reader_reg == reader)) begin
            out_data_reg[land_beat_reg*DATA_W+:DATA_W] <= ram_rdata;
          end
        end

        assign m_valid[reader] = out_valid_reg[reader];
        assign m_data[reader*TILE_W+:TILE_W] = out_data_reg;
        assign m_last[reader] = out_last_reg[reader];
      end

      always @(posedge clk) begin
        if (!rst_n || flush) begin
          turn_reg       <= 1'b0;
          land_valid_reg <= 1'b0;
        end else begin
          land_valid_reg <= (grant != 2'b00);
          if (grant[0]) turn_reg <= 1'b1;
          else if (grant[1]) turn_reg <= 1'b0;
        end
      end

      // Reset the landing index, because it decodes the write enables of the
      // output registers
      always @(posedge clk) begin
        if (!rst_n) begin
          land_reader_reg <= 1'b0;
          land_beat_reg   <= {BEAT_W{1'b0}};
        end else if (grant != 2'b00) begin
          land_reader_reg <= read_reader;
          land_beat_reg   <= read_beat;
        end
      end
    end else begin : g_fifo
      // A small store keeps each reader's entries in a register FIFO
      for (reader = 0; reader < 2; reader = reader + 1) begin : g_reader
        wire [TILE_W-1:0] entry_in;
        wire push_ready;
        wire last_push_ready;
        wire last_valid;
        wire [CNT_W-1:0] entry_count;
        wire [CNT_W-1:0] last_count;

        if (TILE_BEATS == 1) begin : g_one_beat
          assign entry_in = s_data[TILE_W-1:0];
        end else begin : g_beats
          reg [TILE_W-DATA_W-1:0] entry_buf_reg;

          always @(posedge clk) begin
            if (s_valid[reader]) entry_buf_reg <= {s_data, entry_buf_reg[TILE_W-DATA_W-1:DATA_W]};
          end

          assign entry_in = {s_data, entry_buf_reg};
        end

        mw_fifo #(
            .WIDTH(TILE_W),
            .DEPTH(DEPTH)
        ) u_entries (
            .clk    (clk),
            .rst_n  (rst_n),
            .s_valid(s_valid[reader] && s_complete[reader]),
            .s_ready(push_ready),
            .s_data (entry_in),
            .m_valid(m_valid[reader]),
            .m_ready(m_pop[reader]),
            .m_data (m_data[reader*TILE_W+:TILE_W]),
            .count  (entry_count),
            .flush  (flush)
        );

        // Keep the last flags beside the entries, so the entry array stays a
        // register file.
        mw_fifo #(
            .WIDTH(1),
            .DEPTH(DEPTH)
        ) u_last_flags (
            .clk    (clk),
            .rst_n  (rst_n),
            .s_valid(s_valid[reader] && s_complete[reader]),
            .s_ready(last_push_ready),
            .s_data (s_last[reader]),
            .m_valid(last_valid),
            .m_ready(m_pop[reader]),
            .m_data (m_last[reader]),
            .count  (last_count),
            .flush  (flush)
        );

        assign room[reader] = push_ready;

        // Tie off unused outputs
        /* verilator lint_off UNUSEDSIGNAL */
        wire unused_ok = &{1'b0, entry_count, last_push_ready, last_valid, last_count};
        /* verilator lint_on UNUSEDSIGNAL */
      end
    end
  endgenerate

endmodule
