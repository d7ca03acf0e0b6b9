// Mweru-SpMV descriptor and table read client

`include "mw_defs.vh"

module mw_fetch_block (
    input wire clk,
    input wire rst_n,
    /* verilator lint_off SYMRSVDWORD */
    input wire abort,
    /* verilator lint_on SYMRSVDWORD */

    // Read request, 1 to 8 beats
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
  localparam integer RSP_DEPTH = `MW_MAX_BURST;

  reg busy_reg;
  reg [BEAT_ADDR_W-1:0] addr_reg;
  reg [3:0] issue_left_reg;
  reg [3:0] total_reg;
  reg [3:0] received_reg;

  wire [$clog2(RSP_DEPTH+1)-1:0] rsp_count;
  wire [RSP_W-1:0] rsp_word;

  // Take a request once the previous one has drained
  wire idle_now = !busy_reg && (rsp_count == {$clog2(RSP_DEPTH + 1) {1'b0}});
  wire accept = s_req_valid && idle_now && !abort;

  // Split at the 256-byte boundary
  wire [3:0] to_boundary = 4'd8 - {1'b0, addr_reg[2:0]};
  wire [3:0] beats = (issue_left_reg < to_boundary) ? issue_left_reg : to_boundary;
  wire grant = m_req_valid && m_req_ready;
  wire beat_in = s_beat_valid && !abort;
  wire beat_last = (received_reg + 1'b1) == total_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      busy_reg       <= 1'b0;
      issue_left_reg <= 4'd0;
      received_reg   <= 4'd0;
    end else if (accept) begin
      busy_reg       <= 1'b1;
      issue_left_reg <= s_req_beats;
      received_reg   <= 4'd0;
    end else begin
      if (grant) issue_left_reg <= issue_left_reg - beats;
      if (beat_in) begin
        received_reg <= received_reg + 1'b1;
        if (beat_last) busy_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      addr_reg  <= {BEAT_ADDR_W{1'b0}};
      total_reg <= 4'd0;
    end else if (accept) begin
      addr_reg  <= s_req_addr[`MW_AXI_ADDR_W-1:5];
      total_reg <= s_req_beats;
    end else if (grant) begin
      addr_reg <= addr_reg + {{(BEAT_ADDR_W - 4) {1'b0}}, beats};
    end
  end

  // Return buffer holds a whole request
  /* verilator lint_off PINCONNECTEMPTY */
  mw_fifo #(
      .WIDTH(RSP_W),
      .DEPTH(RSP_DEPTH)
  ) u_rsp (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(beat_in),
      .s_ready(),
      .s_data ({beat_last, s_beat_err, s_beat_err ? {`MW_AXI_DATA_W{1'b0}} : s_beat_data}),
      .m_valid(m_rsp_valid),
      .m_ready(m_rsp_ready),
      .m_data (rsp_word),
      .count  (rsp_count),
      .flush  (abort)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign s_req_ready = rst_n && (idle_now || abort);
  assign m_req_valid = busy_reg && (issue_left_reg != 4'd0) && !abort;
  assign m_req_addr = {addr_reg, 5'd0};
  assign m_req_beats = beats;
  assign m_rsp_data = rsp_word[`MW_AXI_DATA_W-1:0];
  assign m_rsp_err = rsp_word[`MW_AXI_DATA_W];
  assign m_rsp_last = rsp_word[`MW_AXI_DATA_W+1];
  assign empty = idle_now;

  // Requests start on a beat
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, s_req_addr[4:0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
