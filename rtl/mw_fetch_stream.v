// Mweru-SpMV lane stream fetch

`include "mw_defs.vh"

module mw_fetch_stream #(
    parameter integer ELEM_W = 16,
    parameter integer WIN    = 1,
    parameter integer DEPTH  = 32
) (
    input wire clk,
    input wire rst_n,
    /* verilator lint_off SYMRSVDWORD */
    input wire abort,
    /* verilator lint_on SYMRSVDWORD */
    input wire narrow,

    // Stream base
    input wire                      base_valid,
    input wire [`MW_AXI_ADDR_W-1:0] base_addr,

    // Credits in elements
    input wire                 credit_valid,
    input wire [`MW_CNT_W-1:0] credit_count,
    input wire                 credit_last,

    // Burst request
    output wire                      m_req_valid,
    input  wire                      m_req_ready,
    output wire [`MW_AXI_ADDR_W-1:0] m_req_addr,
    output wire [               3:0] m_req_beats,

    // Returned beats
    input wire                      s_beat_valid,
    input wire [`MW_AXI_DATA_W-1:0] s_beat_data,

    // Element window
    output wire [$clog2(WIN+1)-1:0] out_count,
    output wire [   WIN*ELEM_W-1:0] out_data,
    input  wire [$clog2(WIN+1)-1:0] out_pop,

    output wire empty
);

  localparam integer WIN_W = $clog2(WIN + 1);
  localparam integer CREDIT_W = `MW_CNT_W + 8;
  localparam integer BEAT_ADDR_W = `MW_AXI_ADDR_W - 5;
  localparam integer ROOM_W = $clog2(DEPTH + 1);
  localparam [2:0] EPB_LOG_WIDE = (ELEM_W == 64) ? 3'd2 : 3'd4;
  localparam integer LOW_W = WIN_W + 1;
  localparam [WIN_W-1:0] WIN_MAX = WIN[WIN_W-1:0];
  localparam integer PENDING_W = $clog2((DEPTH + 2) * 16 + 1);
  // A stream that takes one element per cycle needs only one head beat
  localparam integer HEADS = (WIN == 1) ? 1 : 2;

  reg [BEAT_ADDR_W-1:0] addr_reg;
  reg [CREDIT_W-1:0] credit_reg;
  reg [PENDING_W-1:0] pending_reg;
  reg last_reg;
  reg [3:0] pos_reg;
  reg req_valid_reg;
  reg [BEAT_ADDR_W-1:0] req_addr_reg;
  reg [3:0] req_beats_reg;
  reg req_part_reg;
  reg grant_reg;
  reg [WIN_W-1:0] pop_reg;

  wire [ROOM_W-1:0] room;
  wire [1:0] head_count;
  wire [2*`MW_AXI_DATA_W-1:0] head_data;
  wire head_pop;
  wire stage_empty;

  // Elements per beat
  wire [2:0] epb_log = (ELEM_W == 64 && narrow) ? 3'd3 : EPB_LOG_WIDE;
  wire [4:0] epb = 5'd1 << epb_log;
  wire [CREDIT_W-1:0] elem_mask = {{(CREDIT_W - 5) {1'b0}}, epb - 1'b1};

  // Size the next burst from credit, boundary and room
  wire [CREDIT_W-1:0] full_beats = credit_reg >> epb_log;
  wire part = last_reg && ((credit_reg & elem_mask) != {CREDIT_W{1'b0}});
  wire full_many = |full_beats[CREDIT_W-1:3];
  wire [3:0] avail = full_many ? 4'd8 : {1'b0, full_beats[2:0]} + {3'd0, part};
  wire [3:0] to_boundary = 4'd8 - {1'b0, addr_reg[2:0]};
  wire [3:0] beats = (avail < to_boundary) ? avail : to_boundary;
  wire beats_part = part && !full_many && (avail <= to_boundary);
  wire room_ok = room >= {{(ROOM_W - 4) {1'b0}}, beats};
  wire issue = !abort && !req_valid_reg && !grant_reg && (avail != 4'd0) && room_ok;
  wire grant = req_valid_reg && m_req_ready;
  wire credit_in = credit_valid && !abort;

  // Register the request
  always @(posedge clk) begin
    if (!rst_n || abort) req_valid_reg <= 1'b0;
    else if (req_valid_reg) req_valid_reg <= !m_req_ready;
    else req_valid_reg <= issue;
  end

  // Reset the burst size, because the credit and address counters read it
  always @(posedge clk) begin
    if (!rst_n) begin
      req_beats_reg <= 4'd0;
      req_part_reg  <= 1'b0;
    end else if (issue) begin
      req_beats_reg <= beats;
      req_part_reg  <= beats_part;
    end
  end

  always @(posedge clk) begin
    if (issue) req_addr_reg <= addr_reg;
  end

  // Apply a grant one cycle late to keep the arbiter out of the counter paths
  always @(posedge clk) begin
    if (!rst_n || abort) grant_reg <= 1'b0;
    else grant_reg <= grant;
  end

  // Advance the address and take the credit
  wire [CREDIT_W-1:0] beat_elems = {{(CREDIT_W - 4) {1'b0}}, req_beats_reg} << epb_log;
  wire [CREDIT_W-1:0] grant_elems = req_part_reg ? credit_reg : beat_elems;
  wire [CREDIT_W-1:0] credit_used = grant_reg ? grant_elems : {CREDIT_W{1'b0}};
  wire [CREDIT_W-1:0] credit_add = credit_in ? {8'd0, credit_count} : {CREDIT_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) addr_reg <= {BEAT_ADDR_W{1'b0}};
    else if (base_valid) addr_reg <= base_addr[`MW_AXI_ADDR_W-1:5];
    else if (grant_reg) addr_reg <= addr_reg + {{(BEAT_ADDR_W - 4) {1'b0}}, req_beats_reg};
  end

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      credit_reg <= {CREDIT_W{1'b0}};
      last_reg   <= 1'b0;
    end else begin
      credit_reg <= credit_reg - credit_used + credit_add;
      if (base_valid) last_reg <= 1'b0;
      else if (credit_in && credit_last) last_reg <= 1'b1;
    end
  end

  // Read the next beat once the head has two elements or fewer left
  wire read_ahead = ({1'b0, pos_reg} + 5'd2) >= epb;

  // Beat buffer
  mw_fetch_stage #(
      .WIDTH(`MW_AXI_DATA_W),
      .DEPTH(DEPTH),
      .HEADS(HEADS)
  ) u_stage (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (abort),
      .reserve_valid(grant_reg),
      .reserve_beats(req_beats_reg),
      .room         (room),
      .in_valid     (s_beat_valid && !abort),
      .in_data      (s_beat_data),
      .head_count   (head_count),
      .head_data    (head_data),
      .head_pop     (head_pop),
      .read_ahead   (read_ahead),
      .empty        (stage_empty)
  );

  // Window over the two head beats
  reg [5:0] avail_elems;
  always @(*) begin
    case (head_count)
      2'd0: avail_elems = 6'd0;
      2'd1: avail_elems = {1'b0, epb} - {2'd0, pos_reg};
      default: avail_elems = {epb, 1'b0} - {2'd0, pos_reg};
    endcase
  end

  // Elements still to deliver, net of last cycle's pop. Count them as the
  // credit not yet requested plus the elements requested and not yet
  // delivered, because the second term is bounded by the buffer.
  wire [LOW_W:0] deliver_sum = {1'b0, credit_reg[LOW_W-1:0]} + {1'b0, pending_reg[LOW_W-1:0]};
  wire deliver_many = (|credit_reg[CREDIT_W-1:LOW_W]) || (|pending_reg[PENDING_W-1:LOW_W]) ||
      deliver_sum[LOW_W];
  wire [LOW_W-1:0] deliver_low = deliver_sum[LOW_W-1:0] - {1'b0, pop_reg};
  wire deliver_zero = !deliver_many && (deliver_low == {LOW_W{1'b0}});
  wire [WIN_W-1:0] deliver_small = (deliver_many || (deliver_low >= {1'b0, WIN_MAX})) ?
      WIN_MAX : deliver_low[WIN_W-1:0];
  wire avail_many = avail_elems >= {{(6 - WIN_W) {1'b0}}, WIN_MAX};
  wire [WIN_W-1:0] window_small = avail_many ? WIN_MAX : avail_elems[WIN_W-1:0];
  wire [WIN_W-1:0] window = (deliver_small < window_small) ? deliver_small : window_small;

  // Consume elements and retire beats
  wire [4:0] pos_sum = {1'b0, pos_reg} + {{(5 - WIN_W) {1'b0}}, out_pop};
  wire beat_done = pos_sum >= epb;
  // Drop the rest of the final beat once its credited elements are out
  wire discard = last_reg && deliver_zero && (head_count != 2'd0);
  wire [PENDING_W-1:0] pending_used = {{(PENDING_W - WIN_W) {1'b0}}, pop_reg};

  assign head_pop = beat_done || discard;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      pos_reg     <= 4'd0;
      pending_reg <= {PENDING_W{1'b0}};
      pop_reg     <= {WIN_W{1'b0}};
    end else begin
      pop_reg <= out_pop;
      if (discard) pos_reg <= 4'd0;
      else if (beat_done) pos_reg <= pos_sum[3:0] - epb[3:0];
      else pos_reg <= pos_sum[3:0];
      pending_reg <= pending_reg + credit_used[PENDING_W-1:0] - pending_used;
    end
  end

  generate
    if (ELEM_W == 64) begin : g_value
      wire [63:0] wide = head_data[pos_reg[1:0]*64+:64];
      wire [31:0] half = head_data[pos_reg[2:0]*32+:32];
      assign out_data = narrow ? {32'd0, half} : wide;
    end else begin : g_short
      assign out_data = head_data[pos_reg*ELEM_W+:WIN*ELEM_W];
    end
  endgenerate

  assign out_count = window;
  assign m_req_valid = req_valid_reg;
  assign m_req_addr = {req_addr_reg, 5'd0};
  assign m_req_beats = req_beats_reg;
  assign empty = stage_empty && !req_valid_reg && !grant_reg;

  // Streams start on a beat
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, base_addr[4:0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
