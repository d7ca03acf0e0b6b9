// Combiner order expander

`include "mw_defs.vh"

module mw_comb_order #(
    parameter LANES       = 16,
    parameter CONTEXTS    = 64,
    parameter ORDER_DEPTH = 64
) (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire                              s_order_valid,
    output wire                              s_order_ready,
    input  wire [                 LANES-1:0] s_order_mask,
    input  wire [                 LANES-1:0] s_order_start,
    input  wire [                 LANES-1:0] s_order_phase,
    input  wire [       LANES*`MW_ROW_W-1:0] s_order_row,
    input  wire                              s_order_tile_end,
    input  wire [                 LANES-1:0] ticket_room,
    input  wire [    $clog2(CONTEXTS+1)-1:0] free_count,
    input  wire [      $clog2(CONTEXTS)-1:0] free_first,
    input  wire [      $clog2(CONTEXTS)-1:0] free_second,
    input  wire                              tile_hold,
    output wire [                 LANES-1:0] ticket_push,
    output reg  [LANES*$clog2(CONTEXTS)-1:0] ticket_ctx,
    output reg  [ LANES*$clog2(LANES+1)-1:0] ticket_pos,
    output wire [                       1:0] free_take,
    output wire                              new_first,
    output reg  [             `MW_ROW_W-1:0] new_first_row,
    output wire                              new_first_closed,
    output reg  [       $clog2(LANES+1)-1:0] new_first_count,
    output wire                              new_second,
    output reg  [             `MW_ROW_W-1:0] new_second_row,
    output wire                              close_valid,
    output wire [      $clog2(CONTEXTS)-1:0] close_ctx,
    output wire [       $clog2(LANES+1)-1:0] close_count,
    output wire                              tile_end_seen,
    output wire                              orphan,
    output wire                              empty,
    /* verilator lint_off SYMRSVDWORD */
    input  wire                              abort
    /* verilator lint_on SYMRSVDWORD */
);
  localparam ROW_W = `MW_ROW_W;
  localparam CTX_W = $clog2(CONTEXTS);
  localparam CNT_W = $clog2(LANES + 1);
  localparam ENTRY_W = LANES * (ROW_W + 3) + 1;
  localparam QUEUE_W = $clog2(ORDER_DEPTH + 1);

  integer               l;
  integer               j;

  // Entry queue
  wire                  queue_ready;
  wire                  queue_valid;
  wire                  queue_pop;
  wire    [ENTRY_W-1:0] queue_data;
  wire    [QUEUE_W-1:0] queue_count;

  mw_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(ORDER_DEPTH)
  ) u_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_order_valid & ~abort),
      .s_ready(queue_ready),
      .s_data ({s_order_tile_end, s_order_row, s_order_phase, s_order_start, s_order_mask}),
      .m_valid(queue_valid),
      .m_ready(queue_pop),
      .m_data (queue_data),
      .count  (queue_count),
      .flush  (abort)
  );

  // Drop entries of an aborted job
  assign s_order_ready = rst_n & (abort | queue_ready);

  // Unpack the queue head
  wire [      LANES-1:0] raw_mask;
  wire [      LANES-1:0] raw_start;
  wire [      LANES-1:0] raw_phase;
  wire [LANES*ROW_W-1:0] raw_row;
  wire                   raw_tile_end;

  assign raw_mask = queue_data[LANES-1:0];
  assign raw_start = queue_data[2*LANES-1:LANES] & raw_mask;
  assign raw_phase = queue_data[3*LANES-1:2*LANES] & raw_mask;
  assign raw_row = queue_data[3*LANES+:LANES*ROW_W];
  assign raw_tile_end = queue_data[ENTRY_W-1];

  // Count starts and segments of each phase up to every lane
  wire [LANES*CNT_W-1:0] early_start_upto;
  wire [LANES*CNT_W-1:0] late_start_upto;
  wire [LANES*CNT_W-1:0] early_mask_upto;
  wire [LANES*CNT_W-1:0] late_mask_upto;

  mw_comb_scan #(
      .WIDTH  (LANES),
      .COUNT_W(CNT_W)
  ) u_early_start_scan (
      .bits (raw_start & ~raw_phase),
      .count(early_start_upto)
  );

  mw_comb_scan #(
      .WIDTH  (LANES),
      .COUNT_W(CNT_W)
  ) u_late_start_scan (
      .bits (raw_start & raw_phase),
      .count(late_start_upto)
  );

  mw_comb_scan #(
      .WIDTH  (LANES),
      .COUNT_W(CNT_W)
  ) u_early_mask_scan (
      .bits (raw_mask & ~raw_phase),
      .count(early_mask_upto)
  );

  mw_comb_scan #(
      .WIDTH  (LANES),
      .COUNT_W(CNT_W)
  ) u_late_mask_scan (
      .bits (raw_mask & raw_phase),
      .count(late_mask_upto)
  );

  // Count in global order, where phase 1 follows every segment of phase 0
  reg [LANES*CNT_W-1:0] start_upto;
  reg [LANES*CNT_W-1:0] mask_upto;

  always @(*) begin
    for (l = 0; l < LANES; l = l + 1) begin
      if (raw_phase[l]) begin
        start_upto[l*CNT_W+:CNT_W] = early_start_upto[(LANES-1)*CNT_W+:CNT_W] +
            late_start_upto[l*CNT_W+:CNT_W];
        mask_upto[l*CNT_W+:CNT_W] = early_mask_upto[(LANES-1)*CNT_W+:CNT_W] +
            late_mask_upto[l*CNT_W+:CNT_W];
      end else begin
        start_upto[l*CNT_W+:CNT_W] = early_start_upto[l*CNT_W+:CNT_W];
        mask_upto[l*CNT_W+:CNT_W]  = early_mask_upto[l*CNT_W+:CNT_W];
      end
    end
  end

  // Place every segment relative to the start that owns it
  reg [      LANES-1:0] prep_owned;
  reg [LANES*CNT_W-1:0] prep_ordinal;
  reg [LANES*CNT_W-1:0] prep_pos;
  reg [LANES*CNT_W-1:0] prep_prev;
  reg [LANES*CNT_W-1:0] mask_before;
  reg [      CNT_W-1:0] owner_before;
  reg [      CNT_W-1:0] prev_before;
  reg [      CNT_W-1:0] first_before;
  reg [      CNT_W-1:0] last_before;
  reg [      CNT_W-1:0] prep_nstarts;
  reg [      CNT_W-1:0] prep_total;
  reg [      CNT_W-1:0] prep_lead;
  reg [      CNT_W-1:0] prep_tail;

  always @(*) begin
    for (l = 0; l < LANES; l = l + 1) begin
      mask_before[l*CNT_W+:CNT_W] = mask_upto[l*CNT_W+:CNT_W] - {{(CNT_W - 1) {1'b0}}, raw_mask[l]};
    end
    prep_nstarts = early_start_upto[(LANES-1)*CNT_W+:CNT_W] + late_start_upto[(LANES-1)*CNT_W+:CNT_W];
    prep_total = early_mask_upto[(LANES-1)*CNT_W+:CNT_W] + late_mask_upto[(LANES-1)*CNT_W+:CNT_W];
    first_before = {CNT_W{1'b0}};
    last_before = {CNT_W{1'b0}};
    for (l = 0; l < LANES; l = l + 1) begin
      prep_owned[l] = (start_upto[l*CNT_W+:CNT_W] != {CNT_W{1'b0}});
      prep_ordinal[l*CNT_W+:CNT_W] = start_upto[l*CNT_W+:CNT_W] - {{(CNT_W - 1) {1'b0}}, prep_owned[l]};
      owner_before = {CNT_W{1'b0}};
      prev_before = {CNT_W{1'b0}};
      for (j = 0; j < LANES; j = j + 1) begin
        if (raw_start[j] && (start_upto[j*CNT_W+:CNT_W] == start_upto[l*CNT_W+:CNT_W])) begin
          owner_before = owner_before | mask_before[j*CNT_W+:CNT_W];
        end
        if (raw_start[j] && (start_upto[j*CNT_W+:CNT_W] + 1'b1 == start_upto[l*CNT_W+:CNT_W])) begin
          prev_before = prev_before | mask_before[j*CNT_W+:CNT_W];
        end
      end
      prep_pos[l*CNT_W+:CNT_W]  = mask_before[l*CNT_W+:CNT_W] - owner_before;
      prep_prev[l*CNT_W+:CNT_W] = mask_before[l*CNT_W+:CNT_W] - prev_before;
      if (raw_start[l] && (start_upto[l*CNT_W+:CNT_W] == {{(CNT_W - 1) {1'b0}}, 1'b1})) begin
        first_before = first_before | mask_before[l*CNT_W+:CNT_W];
      end
      if (raw_start[l] && (start_upto[l*CNT_W+:CNT_W] == prep_nstarts)) begin
        last_before = last_before | mask_before[l*CNT_W+:CNT_W];
      end
    end
    prep_lead = (prep_nstarts == {CNT_W{1'b0}}) ? prep_total : first_before;
    prep_tail = prep_total - last_before;
  end

  // Head entry
  reg                    head_valid_reg;
  reg  [      LANES-1:0] head_mask_reg;
  reg  [      LANES-1:0] head_start_reg;
  reg  [LANES*ROW_W-1:0] head_row_reg;
  reg                    head_tile_end_reg;
  reg  [      LANES-1:0] head_owned_reg;
  reg  [LANES*CNT_W-1:0] head_ordinal_reg;
  reg  [LANES*CNT_W-1:0] head_pos_reg;
  reg  [LANES*CNT_W-1:0] head_prev_reg;
  reg  [      CNT_W-1:0] head_nstarts_reg;
  reg  [      CNT_W-1:0] head_lead_reg;
  reg  [      CNT_W-1:0] head_tail_reg;
  reg  [      CNT_W-1:0] started_reg;
  reg                    lead_done_reg;

  // Open row
  reg                    open_valid_reg;
  reg  [      CTX_W-1:0] open_ctx_reg;
  reg  [      CNT_W-1:0] open_count_reg;

  // Take as many starts as there are free contexts, two at most
  reg  [            1:0] room_starts;
  reg  [            1:0] new_count;
  reg  [        CNT_W:0] limit;
  reg  [        CNT_W:0] bound;
  reg  [      LANES-1:0] pending;
  reg  [      LANES-1:0] window;
  reg  [      CNT_W-1:0] lane_ordinal;
  reg  [      CNT_W-1:0] second_prev;
  reg  [      CNT_W-1:0] bound_prev;
  wire [      CNT_W-1:0] starts_left;
  wire                   go;
  wire                   finish;
  wire                   head_load;

  assign starts_left = head_nstarts_reg - started_reg;

  always @(*) begin
    if (free_count >= 2) begin
      room_starts = 2'd2;
    end else begin
      room_starts = free_count[1:0];
    end
    if ({{(CNT_W - 2) {1'b0}}, room_starts} > starts_left) begin
      new_count = starts_left[1:0];
    end else begin
      new_count = room_starts;
    end
    limit = {1'b0, started_reg} + {{(CNT_W - 1) {1'b0}}, room_starts};
    bound = {1'b0, started_reg} + {{(CNT_W - 1) {1'b0}}, new_count};
    new_first_row = {ROW_W{1'b0}};
    new_second_row = {ROW_W{1'b0}};
    second_prev = {CNT_W{1'b0}};
    bound_prev = {CNT_W{1'b0}};
    for (l = 0; l < LANES; l = l + 1) begin
      lane_ordinal = head_ordinal_reg[l*CNT_W+:CNT_W];
      pending[l] = head_mask_reg[l] &
          (head_owned_reg[l] ? (lane_ordinal >= started_reg) : !lead_done_reg);
      window[l] = pending[l] & (!head_owned_reg[l] | ({1'b0, lane_ordinal} < limit));
      if (head_start_reg[l] && (lane_ordinal == started_reg)) begin
        new_first_row = new_first_row | head_row_reg[l*ROW_W+:ROW_W];
      end
      if (head_start_reg[l] && (lane_ordinal == started_reg + 1'b1)) begin
        new_second_row = new_second_row | head_row_reg[l*ROW_W+:ROW_W];
        second_prev = second_prev | head_prev_reg[l*CNT_W+:CNT_W];
      end
      if (head_start_reg[l] && ({1'b0, lane_ordinal} == bound)) begin
        bound_prev = bound_prev | head_prev_reg[l*CNT_W+:CNT_W];
      end
    end
  end

  // Expand the window when every ticket queue in it has room
  assign go = head_valid_reg & ~tile_hold & ~abort & ~|(window & ~ticket_room);
  assign finish = go & (bound == {1'b0, head_nstarts_reg});
  assign head_load = queue_valid & (~head_valid_reg | finish);
  assign queue_pop = head_load;

  // Tickets: context and position of every segment in the window
  assign ticket_push = {LANES{go}} & window;

  always @(*) begin
    for (l = 0; l < LANES; l = l + 1) begin
      if (!head_owned_reg[l]) begin
        ticket_ctx[l*CTX_W+:CTX_W] = open_ctx_reg;
        ticket_pos[l*CNT_W+:CNT_W] = open_count_reg + head_pos_reg[l*CNT_W+:CNT_W];
      end else begin
        if (head_ordinal_reg[l*CNT_W+:CNT_W] == started_reg) begin
          ticket_ctx[l*CTX_W+:CTX_W] = free_first;
        end else begin
          ticket_ctx[l*CTX_W+:CTX_W] = free_second;
        end
        ticket_pos[l*CNT_W+:CNT_W] = head_pos_reg[l*CNT_W+:CNT_W];
      end
    end
  end

  // New rows, and the row that a start or tile end closes
  assign free_take = go ? new_count : 2'd0;
  assign new_first = go & (new_count != 2'd0);
  assign new_second = go & (new_count == 2'd2);
  assign new_first_closed = (new_count == 2'd2);

  always @(*) begin
    new_first_count = second_prev;
  end

  assign close_valid = go & open_valid_reg & ((new_count != 2'd0) | head_tile_end_reg);
  assign close_ctx = open_ctx_reg;
  assign close_count = open_count_reg + (lead_done_reg ? {CNT_W{1'b0}} : head_lead_reg);
  assign tile_end_seen = go & head_tile_end_reg;
  assign orphan = go & ~open_valid_reg & |(window & ~head_owned_reg);
  assign empty = (queue_count == {QUEUE_W{1'b0}}) & ~head_valid_reg;

  // Head entry and expansion progress
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      head_valid_reg <= 1'b0;
      started_reg <= {CNT_W{1'b0}};
      lead_done_reg <= 1'b0;
      open_valid_reg <= 1'b0;
      open_ctx_reg <= {CTX_W{1'b0}};
      open_count_reg <= {CNT_W{1'b0}};
    end else begin
      if (head_load) begin
        head_valid_reg <= 1'b1;
      end else if (finish) begin
        head_valid_reg <= 1'b0;
      end

      if (finish) begin
        started_reg   <= {CNT_W{1'b0}};
        lead_done_reg <= 1'b0;
      end else if (go) begin
        started_reg   <= bound[CNT_W-1:0];
        lead_done_reg <= 1'b1;
      end

      if (go && head_tile_end_reg) begin
        open_valid_reg <= 1'b0;
      end else if (go && (new_count != 2'd0)) begin
        open_valid_reg <= 1'b1;
        open_ctx_reg   <= (new_count == 2'd2) ? free_second : free_first;
        open_count_reg <= finish ? head_tail_reg : bound_prev;
      end else if (go && !lead_done_reg) begin
        open_count_reg <= open_count_reg + head_lead_reg;
      end
    end
  end

  // Reset the head fields that the window and ticket logic compares, because
  // that logic runs whether or not the head is valid
  always @(posedge clk) begin
    if (!rst_n) begin
      head_mask_reg <= {LANES{1'b0}};
      head_start_reg <= {LANES{1'b0}};
      head_tile_end_reg <= 1'b0;
      head_owned_reg <= {LANES{1'b0}};
      head_ordinal_reg <= {(LANES * CNT_W) {1'b0}};
      head_pos_reg <= {(LANES * CNT_W) {1'b0}};
      head_prev_reg <= {(LANES * CNT_W) {1'b0}};
      head_nstarts_reg <= {CNT_W{1'b0}};
      head_lead_reg <= {CNT_W{1'b0}};
      head_tail_reg <= {CNT_W{1'b0}};
    end else if (head_load) begin
      head_mask_reg <= raw_mask;
      head_start_reg <= raw_start;
      head_tile_end_reg <= raw_tile_end;
      head_owned_reg <= prep_owned;
      head_ordinal_reg <= prep_ordinal;
      head_pos_reg <= prep_pos;
      head_prev_reg <= prep_prev;
      head_nstarts_reg <= prep_nstarts;
      head_lead_reg <= prep_lead;
      head_tail_reg <= prep_tail;
    end
  end

  always @(posedge clk) begin
    if (head_load) begin
      head_row_reg <= raw_row;
    end
  end

endmodule
