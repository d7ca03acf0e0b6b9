// Mweru-SpMV descriptor and table read client

`include "mw_defs.vh"

module mw_fetch_block #(
    parameter integer BURSTS    = 1,
    parameter integer MAX_BEATS = `MW_MAX_BURST
) (
    input wire clk,
    input wire rst_n,
    /* verilator lint_off SYMRSVDWORD */
    input wire abort,
    /* verilator lint_on SYMRSVDWORD */

    // Read request, 1 to MAX_BEATS beats
    input  wire                      s_req_valid,
    output wire                      s_req_ready,
    input  wire [`MW_AXI_ADDR_W-1:0] s_req_addr,
    input  wire [               3:0] s_req_beats,

    // Response beats
    output wire                      m_rsp_valid,
    input  wire                      m_rsp_ready,
    output wire [`MW_AXI_DATA_W-1:0] m_rsp_data,
    output wire                      m_rsp_err,
    output wire                      m_rsp_last,

    // Burst request
    output wire                      m_req_valid,
    input  wire                      m_req_ready,
    output wire [`MW_AXI_ADDR_W-1:0] m_req_addr,
    output wire [               3:0] m_req_beats,

    // Returned beats
    input wire                      s_beat_valid,
    input wire [`MW_AXI_DATA_W-1:0] s_beat_data,
    input wire                      s_beat_err,

    output wire empty
);

  localparam integer BEAT_ADDR_W = `MW_AXI_ADDR_W - 5;
  localparam integer RSP_W = `MW_AXI_DATA_W + 2;
  localparam integer RSP_DEPTH = BURSTS * MAX_BEATS;
  localparam integer RSP_COUNT_W = $clog2(RSP_DEPTH + 1);
  localparam [31:0] ROOM_LIMIT_32 = RSP_DEPTH - MAX_BEATS;
  localparam [RSP_COUNT_W-1:0] ROOM_LIMIT = ROOM_LIMIT_32[RSP_COUNT_W-1:0];

  reg [BEAT_ADDR_W-1:0] addr_reg;
  reg [3:0] issue_left_reg;
  reg [3:0] received_reg;
  reg [RSP_COUNT_W-1:0] reserved_reg;
  wire [RSP_COUNT_W-1:0] rsp_count;
  wire [RSP_W-1:0] rsp_word;
  wire length_ready;
  wire length_valid;
  wire [3:0] length_head;

  // Take a request once the previous one is issued and its beats have room
  wire can_accept = (issue_left_reg == 4'd0) && (reserved_reg <= ROOM_LIMIT) && length_ready;
  wire accept = s_req_valid && can_accept && !abort;
  wire rsp_pop = m_rsp_valid && m_rsp_ready;
  wire [RSP_COUNT_W+3:0] accept_wide = {{RSP_COUNT_W{1'b0}}, s_req_beats};
  wire [RSP_COUNT_W-1:0] accept_beats = accept_wide[RSP_COUNT_W-1:0];

  // Split at the 256-byte boundary
  wire [3:0] to_boundary = 4'd8 - {1'b0, addr_reg[2:0]};
  wire [3:0] beats = (issue_left_reg < to_boundary) ? issue_left_reg : to_boundary;
  wire grant = m_req_valid && m_req_ready;
  wire beat_in = s_beat_valid && !abort;
  wire beat_last = (received_reg + 1'b1) == length_head;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      issue_left_reg <= 4'd0;
      received_reg   <= 4'd0;
    end else begin
      if (accept) issue_left_reg <= s_req_beats;
      else if (grant) issue_left_reg <= issue_left_reg - beats;
      if (beat_in) received_reg <= beat_last ? 4'd0 : received_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      addr_reg <= {BEAT_ADDR_W{1'b0}};
    end else if (accept) begin
      addr_reg <= s_req_addr[`MW_AXI_ADDR_W-1:5];
    end else if (grant) begin
      addr_reg <= addr_reg + {{(BEAT_ADDR_W - 4) {1'b0}}, beats};
    end
  end

  // Count beats requested and not yet taken
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      reserved_reg <= {RSP_COUNT_W{1'b0}};
    end else if (accept) begin
      reserved_reg <= reserved_reg + accept_beats - {{(RSP_COUNT_W - 1) {1'b0}}, rsp_pop};
    end else if (rsp_pop) begin
      reserved_reg <= reserved_reg - 1'b1;
    end
  end

  // Lengths of requests still returning, oldest first
  /* verilator lint_off PINCONNECTEMPTY */
  mw_fifo #(
      .WIDTH(4),
      .DEPTH(BURSTS)
  ) u_length (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(accept),
      .s_ready(length_ready),
      .s_data (s_req_beats),
      .m_valid(length_valid),
      .m_ready(beat_in && beat_last),
      .m_data (length_head),
      .count  (),
      .flush  (abort)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Return buffer holds every reserved beat
  /* verilator lint_off PINCONNECTEMPTY */
  mw_fifo #(
      .WIDTH(RSP_W),
      .DEPTH(RSP_DEPTH)
  ) u_rsp (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(beat_in),
      .s_ready(),
      .s_data ({beat_last, s_beat_err, s_beat_data}),
      .m_valid(m_rsp_valid),
      .m_ready(m_rsp_ready),
      .m_data (rsp_word),
      .count  (rsp_count),
      .flush  (abort)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign s_req_ready = rst_n && (can_accept || abort);
  assign m_req_valid = (issue_left_reg != 4'd0) && !abort;
  assign m_req_addr = {addr_reg, 5'd0};
  assign m_req_beats = beats;
  assign m_rsp_data = rsp_word[`MW_AXI_DATA_W-1:0];
  assign m_rsp_err = rsp_word[`MW_AXI_DATA_W];
  assign m_rsp_last = rsp_word[`MW_AXI_DATA_W+1];
  assign empty = (reserved_reg == {RSP_COUNT_W{1'b0}});

  // Requests start on a beat
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, s_req_addr[4:0], length_valid, rsp_count, accept_wide[RSP_COUNT_W+3:RSP_COUNT_W]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
