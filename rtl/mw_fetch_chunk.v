// Mweru-SpMV x load and y_old chunk client

`include "mw_defs.vh"

module mw_fetch_chunk #(
    parameter integer XLOAD = 1,
    parameter integer DEPTH = 32
) (
    input wire clk,
    input wire rst_n,
    /* verilator lint_off SYMRSVDWORD */
    input wire abort,
    /* verilator lint_on SYMRSVDWORD */
    input wire narrow,

    // Chunks dealt to this port
    input  wire                      s_chunk_valid,
    output wire                      s_chunk_ready,
    input  wire [`MW_AXI_ADDR_W-1:0] s_chunk_addr,
    input  wire [               3:0] s_chunk_beats,
    input  wire [   `MW_XADDR_W-1:0] s_chunk_entry,
    input  wire [               6:0] s_chunk_entries,

    // Burst request
    output wire                      m_req_valid,
    input  wire                      m_req_ready,
    output wire [`MW_AXI_ADDR_W-1:0] m_req_addr,
    output wire [               3:0] m_req_beats,

    // Returned beats
    input wire                      s_beat_valid,
    input wire [`MW_AXI_DATA_W-1:0] s_beat_data,
    input wire                      s_beat_err,
    input wire                      s_beat_last,

    // Staged beats
    output wire                      m_valid,
    input  wire                      m_ready,
    output wire [`MW_AXI_DATA_W-1:0] m_data,
    output wire [   `MW_XADDR_W-1:0] m_entry,
    output wire [               3:0] m_count,
    output wire                      m_err,
    output wire                      m_last,

    output wire pending,
    output wire empty
);

  localparam integer BEAT_ADDR_W = `MW_AXI_ADDR_W - 5;
  localparam integer CHUNK_W = BEAT_ADDR_W + 4 + `MW_XADDR_W + 7;
  localparam integer CHUNK_DEPTH = 2;
  localparam integer TRACK_W = `MW_XADDR_W + 7;
  // Track as many full chunks as the staging buffer has room for
  localparam integer TRACK_DEPTH = (DEPTH > 128) ? DEPTH / 8 : 16;
  localparam integer SIDE_W = (XLOAD != 0) ? `MW_XADDR_W + 4 : 2;
  localparam integer STAGE_W = `MW_AXI_DATA_W + SIDE_W;
  localparam integer ROOM_W = $clog2(DEPTH + 1);
  localparam [ROOM_W-1:0] DEPTH_ROOM = DEPTH[ROOM_W-1:0];

  wire                             chunk_valid;
  wire [              CHUNK_W-1:0] chunk_word;
  wire                             track_ready;
  wire                             track_valid;
  wire [              TRACK_W-1:0] track_word;
  wire                             stage_valid;
  wire [              STAGE_W-1:0] stage_word;
  wire [$clog2(CHUNK_DEPTH+1)-1:0] chunk_count;
  reg  [               ROOM_W-1:0] room_reg;
  wire                             grant = m_req_valid && m_req_ready;

  // Chunk queue
  mw_fifo #(
      .WIDTH(CHUNK_W),
      .DEPTH(CHUNK_DEPTH)
  ) u_chunk (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_chunk_valid && !abort),
      .s_ready(s_chunk_ready),
      .s_data ({s_chunk_addr[`MW_AXI_ADDR_W-1:5], s_chunk_beats, s_chunk_entry, s_chunk_entries}),
      .m_valid(chunk_valid),
      .m_ready(grant),
      .m_data (chunk_word),
      .count  (chunk_count),
      .flush  (abort)
  );

  wire [BEAT_ADDR_W-1:0] chunk_addr = chunk_word[CHUNK_W-1-:BEAT_ADDR_W];
  wire [3:0] chunk_beats = chunk_word[TRACK_W+:4];

  // Issue a chunk once its beats have room
  wire room_ok = room_reg >= {{(ROOM_W - 4) {1'b0}}, chunk_beats};
  wire stage_push = s_beat_valid && !abort;
  wire stage_pop = m_valid && m_ready;

  always @(posedge clk) begin
    if (!rst_n || abort) room_reg <= DEPTH_ROOM;
    else
      room_reg <= room_reg - (grant ? {{(ROOM_W - 4) {1'b0}}, chunk_beats} : {ROOM_W{1'b0}}) +
        {{(ROOM_W - 1) {1'b0}}, stage_pop};
  end

  // Entry bookkeeping per chunk in issue order
  /* verilator lint_off PINCONNECTEMPTY */
  mw_fifo #(
      .WIDTH(TRACK_W),
      .DEPTH(TRACK_DEPTH)
  ) u_track (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(grant),
      .s_ready(track_ready),
      .s_data (chunk_word[TRACK_W-1:0]),
      .m_valid(track_valid),
      .m_ready(stage_push && s_beat_last),
      .m_data (track_word),
      .count  (),
      .flush  (abort)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Entry and count of each beat
  reg                    first_reg;
  reg  [`MW_XADDR_W-1:0] entry_reg;
  reg  [            6:0] left_reg;
  wire [            3:0] epb = narrow ? 4'd8 : 4'd4;
  wire [`MW_XADDR_W-1:0] beat_entry = first_reg ? track_word[TRACK_W-1-:`MW_XADDR_W] : entry_reg;
  wire [            6:0] beat_left = first_reg ? track_word[6:0] : left_reg;
  wire [            3:0] beat_count = (beat_left > {3'd0, epb}) ? epb : beat_left[3:0];

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      first_reg <= 1'b1;
    end else if (stage_push) begin
      first_reg <= s_beat_last;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      entry_reg <= {`MW_XADDR_W{1'b0}};
      left_reg  <= 7'd0;
    end else if (stage_push) begin
      entry_reg <= beat_entry + {{(`MW_XADDR_W - 4) {1'b0}}, epb};
      left_reg  <= beat_left - {3'd0, beat_count};
    end
  end

  // Staging buffer
  wire [ SIDE_W-1:0] side_in;
  wire [ SIDE_W-1:0] side_out;
  wire [STAGE_W-1:0] stage_in = {side_in, s_beat_data};

  // x beats carry their entry, y_old beats their status
  generate
    if (XLOAD != 0) begin : g_x
      assign side_in = {beat_count, beat_entry};
      assign m_entry = side_out[`MW_XADDR_W-1:0];
      assign m_count = side_out[SIDE_W-1-:4];
      assign m_err   = 1'b0;
      assign m_last  = 1'b0;
    end else begin : g_y
      assign side_in = {s_beat_last, s_beat_err};
      assign m_entry = {`MW_XADDR_W{1'b0}};
      assign m_count = 4'd0;
      assign m_err   = side_out[0];
      assign m_last  = side_out[1];
    end
  endgenerate

  // Keep an x beat's entry and count known while the stage is empty, because
  // the x buffer decodes them into its ready before it checks the valid
  /* verilator lint_off PINCONNECTEMPTY */
  mw_fifo #(
      .WIDTH      (STAGE_W),
      .DEPTH      (DEPTH),
      .KNOWN_EMPTY(XLOAD)
  ) u_stage (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(stage_push),
      .s_ready(),
      .s_data (stage_in),
      .m_valid(stage_valid),
      .m_ready(m_ready),
      .m_data (stage_word),
      .count  (),
      .flush  (abort)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Chunks start on a beat, and x beats carry no status
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, s_chunk_addr[4:0], s_beat_err};
  /* verilator lint_on UNUSEDSIGNAL */

  assign m_req_valid = chunk_valid && room_ok && track_ready && !abort;
  assign pending = chunk_valid;
  assign m_req_addr = {chunk_addr, 5'd0};
  assign m_req_beats = chunk_beats;
  assign m_valid = stage_valid;
  assign m_data = stage_word[`MW_AXI_DATA_W-1:0];
  assign side_out = stage_word[STAGE_W-1-:SIDE_W];
  assign empty = (chunk_count == {$clog2(
      CHUNK_DEPTH + 1
  ) {1'b0}}) && !track_valid && (room_reg == DEPTH_ROOM);

endmodule
