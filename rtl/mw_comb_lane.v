// Combiner lane input

`include "mw_defs.vh"

module mw_comb_lane #(
    parameter CONTEXTS     = 48,
    parameter VALUE_DEPTH  = 8,
    parameter TICKET_DEPTH = 32,
    parameter WINDOW       = 4,
    parameter CTX_W        = 6,
    parameter POS_W        = 4
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      flush,
    input  wire                      s_upd_valid,
    output wire                      s_upd_ready,
    input  wire [      `MW_FP_W-1:0] s_upd_data,
    input  wire [     `MW_ROW_W-1:0] s_upd_row,
    input  wire                      s_upd_tile_end,
    input  wire                      ticket_push,
    output wire                      ticket_room,
    input  wire [         CTX_W-1:0] ticket_ctx,
    input  wire [         POS_W-1:0] ticket_pos,
    output wire                      tile_end_head,
    input  wire                      tile_end_pop,
    input  wire [      CONTEXTS-1:0] ctx_sum_ready,
    input  wire [CONTEXTS*POS_W-1:0] ctx_next,
    output wire                      want,
    output wire                      want_first,
    output wire [         CTX_W-1:0] want_ctx,
    input  wire                      take,
    output wire [     `MW_ROW_W-1:0] taken_row,
    output wire [      `MW_FP_W-1:0] taken_data,
    output wire                      held
);
  localparam FP_W = `MW_FP_W;
  localparam ROW_W = `MW_ROW_W;
  localparam VALUE_W = FP_W + ROW_W + 1;
  localparam TICKET_W = CTX_W + POS_W;
  localparam VALUE_CNT_W = $clog2(VALUE_DEPTH + 1);
  localparam TICKET_CNT_W = $clog2(TICKET_DEPTH + 1);
  localparam COUNT_W = $clog2(WINDOW + 1);
  localparam SLOT_W = $clog2(WINDOW);
  localparam [COUNT_W-1:0] FULL = WINDOW;

  integer                   e;

  // Segment sums and tile ends in lane order
  wire                      value_valid;
  wire                      value_pop;
  wire    [    VALUE_W-1:0] value_head;
  wire    [VALUE_CNT_W-1:0] value_count;
  wire                      pair;

  mw_fifo #(
      .WIDTH(VALUE_W),
      .DEPTH(VALUE_DEPTH)
  ) u_value (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_upd_valid),
      .s_ready(s_upd_ready),
      .s_data ({s_upd_tile_end, s_upd_row, s_upd_data}),
      .m_valid(value_valid),
      .m_ready(value_pop),
      .m_data (value_head),
      .count  (value_count),
      .flush  (flush)
  );

  assign tile_end_head = value_valid & value_head[VALUE_W-1];
  assign value_pop = pair | tile_end_pop;

  // Tickets in lane order
  wire                    ticket_valid;
  wire [    TICKET_W-1:0] ticket_head;
  wire [TICKET_CNT_W-1:0] ticket_count;

  mw_fifo #(
      .WIDTH(TICKET_W),
      .DEPTH(TICKET_DEPTH)
  ) u_ticket (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(ticket_push),
      .s_ready(ticket_room),
      .s_data ({ticket_ctx, ticket_pos}),
      .m_valid(ticket_valid),
      .m_ready(pair),
      .m_data (ticket_head),
      .count  (ticket_count),
      .flush  (flush)
  );

  // Window of paired segments
  reg  [COUNT_W-1:0] count_reg;
  reg  [  CTX_W-1:0] ctx_reg     [0:WINDOW-1];
  reg  [  POS_W-1:0] pos_reg     [0:WINDOW-1];
  reg  [  ROW_W-1:0] row_reg     [0:WINDOW-1];
  reg  [   FP_W-1:0] data_reg    [0:WINDOW-1];
  wire [COUNT_W-1:0] kept;
  wire               remove;
  wire [ SLOT_W-1:0] remove_slot;

  // Pair the next segment sum with its ticket while there is room
  assign pair = value_valid & ~value_head[VALUE_W-1] & ticket_valid & (count_reg != FULL) & ~flush;
  assign kept = count_reg - {{(COUNT_W - 1) {1'b0}}, remove};

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      count_reg <= kept + {{(COUNT_W - 1) {1'b0}}, pair};
    end
  end

  // Close the gap of a removed entry, moving only occupied entries, then append the new one
  reg [WINDOW-1:0] shift_load;
  reg [WINDOW-1:0] append_load;

  always @(*) begin
    for (e = 0; e < WINDOW; e = e + 1) begin
      shift_load[e]  = remove && (e >= remove_slot) && (e + 1 < count_reg);
      append_load[e] = pair && (kept == e[COUNT_W-1:0]);
    end
  end

  always @(posedge clk) begin
    for (e = 0; e < WINDOW; e = e + 1) begin
      if (shift_load[e]) begin
        ctx_reg[e]  <= ctx_reg[e+1];
        pos_reg[e]  <= pos_reg[e+1];
        row_reg[e]  <= row_reg[e+1];
        data_reg[e] <= data_reg[e+1];
      end
      if (append_load[e]) begin
        ctx_reg[e]  <= ticket_head[POS_W+:CTX_W];
        pos_reg[e]  <= ticket_head[POS_W-1:0];
        row_reg[e]  <= value_head[FP_W+:ROW_W];
        data_reg[e] <= value_head[FP_W-1:0];
      end
    end
  end

  wire [WINDOW-1:0] entry_valid;

  genvar g;
  generate
    for (g = 0; g < WINDOW; g = g + 1) begin : g_entry
      assign entry_valid[g] = (g < count_reg);
    end
  endgenerate

  // Find the oldest entry that its row expects next. The entry's context needs no
  // allocation check, because a context is freed only after its last segment is taken.
  reg              found;
  reg              found_first;
  reg [SLOT_W-1:0] found_slot;
  reg [ CTX_W-1:0] found_ctx;

  always @(*) begin : p_find
    reg fit;
    found = 1'b0;
    found_first = 1'b0;
    found_slot = {SLOT_W{1'b0}};
    found_ctx = {CTX_W{1'b0}};
    for (e = WINDOW - 1; e >= 0; e = e - 1) begin
      fit = entry_valid[e] & ctx_sum_ready[ctx_reg[e]] &
          (ctx_next[ctx_reg[e]*POS_W+:POS_W] == pos_reg[e]);
      if (fit) begin
        found = 1'b1;
        found_first = (pos_reg[e] == {POS_W{1'b0}});
        found_slot = e[SLOT_W-1:0];
        found_ctx = ctx_reg[e];
      end
    end
  end

  // Remember a taken entry, which is read and removed in the next cycle
  reg              taken_reg;
  reg [SLOT_W-1:0] taken_slot_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      taken_reg <= 1'b0;
    end else begin
      taken_reg <= take;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      taken_slot_reg <= found_slot;
    end
  end

  assign remove = taken_reg;
  assign remove_slot = taken_slot_reg;

  // A lane is not offered in the cycle after a take, because its window is changing
  assign want = found & ~taken_reg;
  assign want_first = found_first;
  assign want_ctx = found_ctx;
  assign taken_row = row_reg[taken_slot_reg];
  assign taken_data = data_reg[taken_slot_reg];

  assign held = (value_count != {VALUE_CNT_W{1'b0}}) | (ticket_count != {TICKET_CNT_W{1'b0}}) |
      (count_reg != {COUNT_W{1'b0}});

endmodule
