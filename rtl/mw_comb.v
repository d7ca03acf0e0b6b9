// Cross-lane combiner

`include "mw_defs.vh"

module mw_comb #(
    parameter LANES        = 16,
    parameter CONTEXTS     = (LANES > 4) ? 64 : 16,
    parameter VALUE_DEPTH  = 8,
    parameter TICKET_DEPTH = (LANES > 4) ? 32 : 16,
    parameter WINDOW       = (LANES > 4) ? 4 : 8,
    parameter ORDER_DEPTH  = 64
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire [          LANES-1:0] s_upd_valid,
    output wire [          LANES-1:0] s_upd_ready,
    input  wire [ LANES*`MW_FP_W-1:0] s_upd_data,
    input  wire [LANES*`MW_ROW_W-1:0] s_upd_row,
    input  wire [          LANES-1:0] s_upd_tile_end,
    input  wire                       s_order_valid,
    output wire                       s_order_ready,
    input  wire [          LANES-1:0] s_order_mask,
    input  wire [          LANES-1:0] s_order_start,
    input  wire [          LANES-1:0] s_order_phase,
    input  wire [LANES*`MW_ROW_W-1:0] s_order_row,
    input  wire                       s_order_tile_end,
    output wire [          LANES-1:0] m_upd_valid,
    input  wire [          LANES-1:0] m_upd_ready,
    output wire [ LANES*`MW_FP_W-1:0] m_upd_data,
    output wire [LANES*`MW_ROW_W-1:0] m_upd_row,
    output wire [          LANES-1:0] m_upd_tile_end,
    input  wire                       job_fmt,
    input  wire                       job_prec,
    /* verilator lint_off SYMRSVDWORD */
    input  wire                       abort,
    /* verilator lint_on SYMRSVDWORD */
    output wire                       idle
);
  localparam FP_W = `MW_FP_W;
  localparam ROW_W = `MW_ROW_W;
  localparam ADD_LAT = `MW_FP_ADD_LAT;
  localparam UPD_RATE = (LANES > 4) ? 2 : 1;
  localparam ADDERS = UPD_RATE;
  localparam LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam CTX_W = $clog2(CONTEXTS);
  localparam CTX_CNT_W = $clog2(CONTEXTS + 1);
  localparam CNT_W = $clog2(LANES + 1);
  localparam SLOT_W = $clog2(WINDOW);

  genvar l;
  genvar a;
  integer i;
  integer j;

  wire block;

  assign block = (job_fmt == `MW_FMT_BLOCK);

  // Lane inputs: segment sums, tickets and the window where they meet
  wire [             LANES-1:0] value_room;
  wire [             LANES-1:0] tile_end_head;
  wire [             LANES-1:0] lane_held;
  wire [             LANES-1:0] ticket_room;
  wire [             LANES-1:0] ticket_push;
  wire [       LANES*CTX_W-1:0] ticket_push_ctx;
  wire [       LANES*CNT_W-1:0] ticket_push_pos;
  wire [             LANES-1:0] remove;
  reg  [      LANES*SLOT_W-1:0] remove_slot;
  wire [      LANES*WINDOW-1:0] win_valid;
  wire [LANES*WINDOW*CTX_W-1:0] win_ctx;
  wire [LANES*WINDOW*CNT_W-1:0] win_pos;
  wire [LANES*WINDOW*ROW_W-1:0] win_row;
  wire [ LANES*WINDOW*FP_W-1:0] win_data;
  wire                          token_launch;

  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      mw_comb_lane #(
          .VALUE_DEPTH (VALUE_DEPTH),
          .TICKET_DEPTH(TICKET_DEPTH),
          .WINDOW      (WINDOW),
          .CTX_W       (CTX_W),
          .CNT_W       (CNT_W)
      ) u_lane (
          .clk           (clk),
          .rst_n         (rst_n),
          .flush         (abort),
          .s_upd_valid   (block & s_upd_valid[l] & ~abort),
          .s_upd_ready   (value_room[l]),
          .s_upd_data    (s_upd_data[l*FP_W+:FP_W]),
          .s_upd_row     (s_upd_row[l*ROW_W+:ROW_W]),
          .s_upd_tile_end(s_upd_tile_end[l]),
          .ticket_push   (ticket_push[l]),
          .ticket_room   (ticket_room[l]),
          .ticket_ctx    (ticket_push_ctx[l*CTX_W+:CTX_W]),
          .ticket_pos    (ticket_push_pos[l*CNT_W+:CNT_W]),
          .tile_end_head (tile_end_head[l]),
          .tile_end_pop  (token_launch),
          .remove        (remove[l]),
          .remove_slot   (remove_slot[l*SLOT_W+:SLOT_W]),
          .entry_valid   (win_valid[l*WINDOW+:WINDOW]),
          .entry_ctx     (win_ctx[l*WINDOW*CTX_W+:WINDOW*CTX_W]),
          .entry_pos     (win_pos[l*WINDOW*CNT_W+:WINDOW*CNT_W]),
          .entry_row     (win_row[l*WINDOW*ROW_W+:WINDOW*ROW_W]),
          .entry_data    (win_data[l*WINDOW*FP_W+:WINDOW*FP_W]),
          .held          (lane_held[l])
      );
    end
  endgenerate

  // Free contexts
  wire [     CTX_CNT_W-1:0] free_count;
  wire [         CTX_W-1:0] free_first;
  wire [         CTX_W-1:0] free_second;
  wire [               1:0] free_take;
  reg  [      UPD_RATE-1:0] send;
  reg  [UPD_RATE*CTX_W-1:0] send_ctx;

  mw_comb_free #(
      .CONTEXTS(CONTEXTS),
      .RETIRES (UPD_RATE)
  ) u_free (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (abort),
      .count       (free_count),
      .first       (free_first),
      .second      (free_second),
      .take        (free_take),
      .retire_valid(send),
      .retire_ctx  (send_ctx)
  );

  // Tiles between the expander and the output
  reg  [      1:0] ahead_reg;
  reg              expand_parity_reg;
  reg              out_parity_reg;
  wire             tile_end_seen;

  // Order expander
  wire             new_first;
  wire [ROW_W-1:0] new_first_row;
  wire             new_first_closed;
  wire [CNT_W-1:0] new_first_count;
  wire             new_second;
  wire [ROW_W-1:0] new_second_row;
  wire             close_valid;
  wire [CTX_W-1:0] close_ctx;
  wire [CNT_W-1:0] close_count;
  // The checker watches for continuations without an open row
  /* verilator lint_off UNUSEDSIGNAL */
  wire             orphan;
  /* verilator lint_on UNUSEDSIGNAL */
  wire             order_empty;

  mw_comb_order #(
      .LANES      (LANES),
      .CONTEXTS   (CONTEXTS),
      .ORDER_DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_order_valid   (s_order_valid),
      .s_order_ready   (s_order_ready),
      .s_order_mask    (s_order_mask),
      .s_order_start   (s_order_start),
      .s_order_phase   (s_order_phase),
      .s_order_row     (s_order_row),
      .s_order_tile_end(s_order_tile_end),
      .ticket_room     (ticket_room),
      .free_count      (free_count),
      .free_first      (free_first),
      .free_second     (free_second),
      .tile_hold       (ahead_reg == 2'd2),
      .ticket_push     (ticket_push),
      .ticket_ctx      (ticket_push_ctx),
      .ticket_pos      (ticket_push_pos),
      .free_take       (free_take),
      .new_first       (new_first),
      .new_first_row   (new_first_row),
      .new_first_closed(new_first_closed),
      .new_first_count (new_first_count),
      .new_second      (new_second),
      .new_second_row  (new_second_row),
      .close_valid     (close_valid),
      .close_ctx       (close_ctx),
      .close_count     (close_count),
      .tile_end_seen   (tile_end_seen),
      .orphan          (orphan),
      .empty           (order_empty),
      .abort           (abort)
  );

  // Row contexts
  reg [    CONTEXTS-1:0] ctx_alloc_reg;
  reg [    CONTEXTS-1:0] ctx_closed_reg;
  reg [    CONTEXTS-1:0] ctx_busy_reg;
  reg [    CONTEXTS-1:0] ctx_parity_reg;
  reg [       CNT_W-1:0] ctx_count_reg  [0:CONTEXTS-1];
  reg [       CNT_W-1:0] ctx_next_reg   [0:CONTEXTS-1];
  reg [       ROW_W-1:0] ctx_row_reg    [0:CONTEXTS-1];
  reg [        FP_W-1:0] ctx_sum_reg    [0:CONTEXTS-1];

  // A sum that lands this cycle can be read by a merge picked now
  reg [    CONTEXTS-1:0] sum_ready;

  // Oldest window entry of each lane that its row expects next
  reg [       LANES-1:0] s2_lane_reg;
  reg [       LANES-1:0] merge_want;
  reg [       LANES-1:0] load_want;
  reg [LANES*SLOT_W-1:0] lane_slot;
  reg [ LANES*CTX_W-1:0] lane_ctx;
  reg [       CTX_W-1:0] entry_ctx;
  reg [       CNT_W-1:0] entry_pos;
  reg                    entry_fit;
  reg                    lane_found;
  reg                    lane_first;

  always @(*) begin
    for (i = 0; i < LANES; i = i + 1) begin
      lane_found = 1'b0;
      lane_first = 1'b0;
      lane_slot[i*SLOT_W+:SLOT_W] = {SLOT_W{1'b0}};
      lane_ctx[i*CTX_W+:CTX_W] = {CTX_W{1'b0}};
      for (j = WINDOW - 1; j >= 0; j = j - 1) begin
        entry_ctx = win_ctx[(i*WINDOW+j)*CTX_W+:CTX_W];
        entry_pos = win_pos[(i*WINDOW+j)*CNT_W+:CNT_W];
        entry_fit = win_valid[i*WINDOW+j] & ctx_alloc_reg[entry_ctx] & sum_ready[entry_ctx] &
            (ctx_next_reg[entry_ctx] == entry_pos);
        if (entry_fit) begin
          lane_found = 1'b1;
          lane_first = (entry_pos == {CNT_W{1'b0}});
          lane_slot[i*SLOT_W+:SLOT_W] = j[SLOT_W-1:0];
          lane_ctx[i*CTX_W+:CTX_W] = entry_ctx;
        end
      end
      merge_want[i] = lane_found & ~lane_first & ~s2_lane_reg[i];
      load_want[i]  = lane_found & lane_first & ~s2_lane_reg[i];
    end
  end

  // Pick merges and loads, rotating over the lanes
  reg  [  LANE_W-1:0] pick_pointer_reg;
  wire [ 2*LANES-1:0] merge_onehot;
  wire [ 2*LANES-1:0] load_onehot;
  // The small build issues only the first pick of each kind
  /* verilator lint_off UNUSEDSIGNAL */
  wire [         1:0] merge_found;
  wire [2*LANE_W-1:0] merge_lane;
  wire [         1:0] load_found;
  wire [2*LANE_W-1:0] load_lane;
  /* verilator lint_on UNUSEDSIGNAL */

  mw_comb_pick #(
      .WIDTH  (LANES),
      .INDEX_W(LANE_W)
  ) u_merge_pick (
      .want       (merge_want),
      .pointer    (pick_pointer_reg),
      .first      (merge_onehot[0+:LANES]),
      .first_valid(merge_found[0]),
      .first_index(merge_lane[0+:LANE_W]),
      .last       (merge_onehot[LANES+:LANES]),
      .last_valid (merge_found[1]),
      .last_index (merge_lane[LANE_W+:LANE_W])
  );

  mw_comb_pick #(
      .WIDTH  (LANES),
      .INDEX_W(LANE_W)
  ) u_load_pick (
      .want       (load_want),
      .pointer    (pick_pointer_reg),
      .first      (load_onehot[0+:LANES]),
      .first_valid(load_found[0]),
      .first_index(load_lane[0+:LANE_W]),
      .last       (load_onehot[LANES+:LANES]),
      .last_valid (load_found[1]),
      .last_index (load_lane[LANE_W+:LANE_W])
  );

  // Issue slots, ADDERS merges and as many loads
  wire [       ADDERS-1:0] merge_pick;
  wire [       ADDERS-1:0] load_pick;
  wire [ ADDERS*CTX_W-1:0] merge_pick_ctx;
  wire [ ADDERS*CTX_W-1:0] load_pick_ctx;
  wire [ADDERS*SLOT_W-1:0] merge_pick_slot;
  wire [ADDERS*SLOT_W-1:0] load_pick_slot;
  reg  [        LANES-1:0] picked_lanes;

  generate
    for (a = 0; a < ADDERS; a = a + 1) begin : g_slot
      assign merge_pick[a] = merge_found[a];
      assign load_pick[a] = load_found[a];
      assign merge_pick_ctx[a*CTX_W+:CTX_W] = lane_ctx[merge_lane[a*LANE_W+:LANE_W]*CTX_W+:CTX_W];
      assign load_pick_ctx[a*CTX_W+:CTX_W] = lane_ctx[load_lane[a*LANE_W+:LANE_W]*CTX_W+:CTX_W];
      assign merge_pick_slot[a*SLOT_W+:SLOT_W] =
          lane_slot[merge_lane[a*LANE_W+:LANE_W]*SLOT_W+:SLOT_W];
      assign load_pick_slot[a*SLOT_W+:SLOT_W] =
          lane_slot[load_lane[a*LANE_W+:LANE_W]*SLOT_W+:SLOT_W];
    end
  endgenerate

  // Contexts that take a segment this cycle, at most one segment each
  reg [CONTEXTS-1:0] advance;

  always @(*) begin
    advance = {CONTEXTS{1'b0}};
    for (i = 0; i < ADDERS; i = i + 1) begin
      if (merge_pick[i]) begin
        advance[merge_pick_ctx[i*CTX_W+:CTX_W]] = 1'b1;
      end
      if (load_pick[i]) begin
        advance[load_pick_ctx[i*CTX_W+:CTX_W]] = 1'b1;
      end
    end
  end

  always @(*) begin
    picked_lanes = {LANES{1'b0}};
    for (i = 0; i < ADDERS; i = i + 1) begin
      if (merge_pick[i]) begin
        picked_lanes = picked_lanes | merge_onehot[i*LANES+:LANES];
      end
      if (load_pick[i]) begin
        picked_lanes = picked_lanes | load_onehot[i*LANES+:LANES];
      end
    end
  end

  // Second stage: read the operands and remove the window entries
  reg [       ADDERS-1:0] s2_merge_reg;
  reg [       ADDERS-1:0] s2_load_reg;
  reg [ADDERS*LANE_W-1:0] s2_merge_lane_reg;
  reg [ADDERS*LANE_W-1:0] s2_load_lane_reg;
  reg [ ADDERS*CTX_W-1:0] s2_merge_ctx_reg;
  reg [ ADDERS*CTX_W-1:0] s2_load_ctx_reg;
  reg [ADDERS*SLOT_W-1:0] s2_merge_slot_reg;
  reg [ADDERS*SLOT_W-1:0] s2_load_slot_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      s2_merge_reg <= {ADDERS{1'b0}};
      s2_load_reg <= {ADDERS{1'b0}};
      s2_lane_reg <= {LANES{1'b0}};
      pick_pointer_reg <= {LANE_W{1'b0}};
    end else begin
      s2_merge_reg <= merge_pick;
      s2_load_reg  <= load_pick;
      s2_lane_reg  <= picked_lanes;
      if ((merge_pick != {ADDERS{1'b0}}) || (load_pick != {ADDERS{1'b0}})) begin
        pick_pointer_reg <= pick_pointer_reg + 1'b1;
      end
    end
  end

  // Load each slot only with a pick, so that the operand reads hold between merges
  // The lane, context and slot are reset because they index the context and
  // window arrays whether or not the slot is valid.
  generate
    for (a = 0; a < ADDERS; a = a + 1) begin : g_s2
      always @(posedge clk) begin
        if (!rst_n) begin
          s2_merge_lane_reg[a*LANE_W+:LANE_W] <= {LANE_W{1'b0}};
          s2_merge_ctx_reg[a*CTX_W+:CTX_W] <= {CTX_W{1'b0}};
          s2_merge_slot_reg[a*SLOT_W+:SLOT_W] <= {SLOT_W{1'b0}};
        end else if (merge_pick[a]) begin
          s2_merge_lane_reg[a*LANE_W+:LANE_W] <= merge_lane[a*LANE_W+:LANE_W];
          s2_merge_ctx_reg[a*CTX_W+:CTX_W] <= merge_pick_ctx[a*CTX_W+:CTX_W];
          s2_merge_slot_reg[a*SLOT_W+:SLOT_W] <= merge_pick_slot[a*SLOT_W+:SLOT_W];
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          s2_load_lane_reg[a*LANE_W+:LANE_W] <= {LANE_W{1'b0}};
          s2_load_ctx_reg[a*CTX_W+:CTX_W] <= {CTX_W{1'b0}};
          s2_load_slot_reg[a*SLOT_W+:SLOT_W] <= {SLOT_W{1'b0}};
        end else if (load_pick[a]) begin
          s2_load_lane_reg[a*LANE_W+:LANE_W] <= load_lane[a*LANE_W+:LANE_W];
          s2_load_ctx_reg[a*CTX_W+:CTX_W] <= load_pick_ctx[a*CTX_W+:CTX_W];
          s2_load_slot_reg[a*SLOT_W+:SLOT_W] <= load_pick_slot[a*SLOT_W+:SLOT_W];
        end
      end
    end
  endgenerate

  assign remove = s2_lane_reg;

  // Slot of the entry that each lane gives up
  always @(*) begin
    remove_slot = {(LANES * SLOT_W) {1'b0}};
    for (i = 0; i < ADDERS; i = i + 1) begin
      if (s2_merge_reg[i]) begin
        remove_slot[s2_merge_lane_reg[i*LANE_W+:LANE_W]*SLOT_W+:SLOT_W] =
            s2_merge_slot_reg[i*SLOT_W+:SLOT_W];
      end
      if (s2_load_reg[i]) begin
        remove_slot[s2_load_lane_reg[i*LANE_W+:LANE_W]*SLOT_W+:SLOT_W] =
            s2_load_slot_reg[i*SLOT_W+:SLOT_W];
      end
    end
  end

  // Adders, one per merge slot
  wire [        ADDERS-1:0] add_done;
  wire [  ADDERS*CTX_W-1:0] add_done_ctx;
  wire [   ADDERS*FP_W-1:0] add_result;
  wire [ADDERS*ADD_LAT-1:0] tag_load;
  wire [   ADDERS*FP_W-1:0] load_value;
  // The checker compares the rows of the consumed segments with their contexts
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  ADDERS*ROW_W-1:0] merge_value_row;
  wire [  ADDERS*ROW_W-1:0] load_value_row;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (a = 0; a < ADDERS; a = a + 1) begin : g_adder
      wire [       LANE_W-1:0] merge_lane_sel;
      wire [LANE_W+SLOT_W-1:0] merge_entry;
      wire [LANE_W+SLOT_W-1:0] load_entry;
      wire [        CTX_W-1:0] merge_ctx_sel;
      wire                     out_valid;
      reg  [      ADD_LAT-1:0] tag_valid_reg;
      reg  [ADD_LAT*CTX_W-1:0] tag_ctx_reg;

      assign merge_lane_sel = s2_merge_lane_reg[a*LANE_W+:LANE_W];
      assign merge_ctx_sel = s2_merge_ctx_reg[a*CTX_W+:CTX_W];
      assign load_entry = {s2_load_lane_reg[a*LANE_W+:LANE_W], s2_load_slot_reg[a*SLOT_W+:SLOT_W]};
      assign merge_entry = {merge_lane_sel, s2_merge_slot_reg[a*SLOT_W+:SLOT_W]};
      assign load_value[a*FP_W+:FP_W] = win_data[load_entry*FP_W+:FP_W];
      assign load_value_row[a*ROW_W+:ROW_W] = win_row[load_entry*ROW_W+:ROW_W];
      assign merge_value_row[a*ROW_W+:ROW_W] = win_row[merge_entry*ROW_W+:ROW_W];

      mw_fp_add u_add (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (s2_merge_reg[a]),
          .prec     (job_prec),
          .a        (ctx_sum_reg[merge_ctx_sel]),
          .b        (win_data[merge_entry*FP_W+:FP_W]),
          .out_valid(out_valid),
          .out_data (add_result[a*FP_W+:FP_W])
      );

      always @(posedge clk) begin
        if (!rst_n || abort) begin
          tag_valid_reg <= {ADD_LAT{1'b0}};
        end else begin
          tag_valid_reg <= {tag_valid_reg[ADD_LAT-2:0], s2_merge_reg[a]};
        end
      end

      // Move each tag stage only when it carries a merge
      assign tag_load[a*ADD_LAT+:ADD_LAT] = {tag_valid_reg[ADD_LAT-2:0], s2_merge_reg[a]};

      // Reset the context tags, which index the context state
      always @(posedge clk) begin : p_tag
        integer stage;
        if (!rst_n) begin
          tag_ctx_reg <= {(ADD_LAT * CTX_W) {1'b0}};
        end else begin
          if (tag_load[a*ADD_LAT]) begin
            tag_ctx_reg[0+:CTX_W] <= merge_ctx_sel;
          end
          for (stage = 1; stage < ADD_LAT; stage = stage + 1) begin
            if (tag_load[a*ADD_LAT+stage]) begin
              tag_ctx_reg[stage*CTX_W+:CTX_W] <= tag_ctx_reg[(stage-1)*CTX_W+:CTX_W];
            end
          end
        end
      end

      assign add_done[a] = out_valid & tag_valid_reg[ADD_LAT-1];
      assign add_done_ctx[a*CTX_W+:CTX_W] = tag_ctx_reg[(ADD_LAT-1)*CTX_W+:CTX_W];
    end
  endgenerate

  always @(*) begin
    sum_ready = ~ctx_busy_reg;
    for (i = 0; i < ADDERS; i = i + 1) begin
      if (s2_load_reg[i]) begin
        sum_ready[s2_load_ctx_reg[i*CTX_W+:CTX_W]] = 1'b1;
      end
      if (add_done[i]) begin
        sum_ready[add_done_ctx[i*CTX_W+:CTX_W]] = 1'b1;
      end
    end
  end

  // Finished rows of the output tile
  reg  [      CONTEXTS-1:0] ctx_done;
  wire                      token_pending;
  wire                      row_enable;
  reg  [         LANES-1:0] out_valid_reg;
  reg  [         LANES-1:0] out_tile_end_reg;
  reg  [ UPD_RATE*FP_W-1:0] out_data_reg;
  reg  [UPD_RATE*ROW_W-1:0] out_row_reg;
  wire [      UPD_RATE-1:0] port_room;

  always @(*) begin
    for (i = 0; i < CONTEXTS; i = i + 1) begin
      ctx_done[i] = ctx_alloc_reg[i] & ctx_closed_reg[i] & ~ctx_busy_reg[i] &
          (ctx_next_reg[i] == ctx_count_reg[i]) & (ctx_parity_reg[i] == out_parity_reg);
    end
  end

  // Hold the next tile's rows until every end token has gone
  assign token_pending = |(out_valid_reg & out_tile_end_reg);
  assign row_enable = block & ~abort & ~token_pending;

  // Allocated contexts, oldest first
  localparam AGE_SLOTS = 1 << CTX_W;

  reg  [    CTX_W-1:0] age_ctx_reg   [0:AGE_SLOTS-1];
  reg  [    CTX_W-1:0] age_head_reg;
  reg  [    CTX_W-1:0] age_tail_reg;
  reg  [CTX_CNT_W-1:0] age_count_reg;
  wire [    CTX_W-1:0] age_head_next;
  wire [    CTX_W-1:0] age_tail_next;
  wire [    CTX_W-1:0] oldest_ctx;
  wire [    CTX_W-1:0] second_ctx;
  wire                 oldest_done;
  wire                 second_done;
  wire [          1:0] age_pop;
  reg                  port_turn_reg;

  assign age_head_next = age_head_reg + 1'b1;
  assign age_tail_next = age_tail_reg + 1'b1;
  assign oldest_ctx = age_ctx_reg[age_head_reg];
  assign second_ctx = age_ctx_reg[age_head_next];
  assign oldest_done = row_enable & (age_count_reg != {CTX_CNT_W{1'b0}}) & ctx_done[oldest_ctx];
  assign second_done = row_enable & (age_count_reg > {{(CTX_CNT_W - 1) {1'b0}}, 1'b1}) &
      ctx_done[second_ctx];

  assign port_room = ~out_valid_reg[UPD_RATE-1:0] | m_upd_ready[UPD_RATE-1:0];

  // Send the oldest rows in turn over the row ports. The y buffer's frontier
  // needs rising rows on every port, so a finished row waits behind an older one.
  always @(*) begin
    send = {UPD_RATE{1'b0}};
    send_ctx = {(UPD_RATE * CTX_W) {1'b0}};
    if (UPD_RATE == 1) begin
      send[0] = oldest_done & port_room[0];
      send_ctx[0+:CTX_W] = oldest_ctx;
    end else if (port_turn_reg) begin
      send[UPD_RATE-1] = oldest_done & port_room[UPD_RATE-1];
      send_ctx[(UPD_RATE-1)*CTX_W+:CTX_W] = oldest_ctx;
      send[0] = send[UPD_RATE-1] & second_done & port_room[0];
      send_ctx[0+:CTX_W] = second_ctx;
    end else begin
      send[0] = oldest_done & port_room[0];
      send_ctx[0+:CTX_W] = oldest_ctx;
      send[UPD_RATE-1] = send[0] & second_done & port_room[UPD_RATE-1];
      send_ctx[(UPD_RATE-1)*CTX_W+:CTX_W] = second_ctx;
    end
  end

  assign age_pop = {1'b0, send[0]} + {1'b0, send[UPD_RATE-1] & (UPD_RATE > 1)};

  // Queue new contexts at the tail, retire sent ones from the head
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      age_head_reg  <= {CTX_W{1'b0}};
      age_tail_reg  <= {CTX_W{1'b0}};
      age_count_reg <= {CTX_CNT_W{1'b0}};
      port_turn_reg <= 1'b0;
    end else begin
      age_head_reg <= age_head_reg + {{(CTX_W - 2) {1'b0}}, age_pop};
      age_tail_reg <= age_tail_reg + {{(CTX_W - 2) {1'b0}}, free_take};
      age_count_reg <= age_count_reg + {{(CTX_CNT_W - 2) {1'b0}}, free_take} -
          {{(CTX_CNT_W - 2) {1'b0}}, age_pop};
      if (token_launch) begin
        port_turn_reg <= 1'b0;
      end else if (UPD_RATE > 1 && age_pop == 2'd1) begin
        port_turn_reg <= ~port_turn_reg;
      end
    end
  end

  // Reset the age list, because its entries index the context state
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < AGE_SLOTS; i = i + 1) begin
        age_ctx_reg[i] <= {CTX_W{1'b0}};
      end
    end else begin
      if (new_first) begin
        age_ctx_reg[age_tail_reg] <= free_first;
      end
      if (new_second) begin
        age_ctx_reg[age_tail_next] <= free_second;
      end
    end
  end

  // Send the end tokens once the tile's rows are out and every lane is at its tile end
  reg tile_open;

  always @(*) begin
    tile_open = 1'b0;
    for (i = 0; i < CONTEXTS; i = i + 1) begin
      tile_open = tile_open | (ctx_alloc_reg[i] & (ctx_parity_reg[i] == out_parity_reg));
    end
  end

  assign token_launch = block & ~abort & (ahead_reg != 2'd0) & ~tile_open &
      (&tile_end_head) & ~|out_valid_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      ahead_reg <= 2'd0;
      expand_parity_reg <= 1'b0;
      out_parity_reg <= 1'b0;
    end else begin
      ahead_reg <= ahead_reg + {1'b0, tile_end_seen} - {1'b0, token_launch};
      if (tile_end_seen) begin
        expand_parity_reg <= ~expand_parity_reg;
      end
      if (token_launch) begin
        out_parity_reg <= ~out_parity_reg;
      end
    end
  end

  // Output ports
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      out_valid_reg <= {LANES{1'b0}};
      out_tile_end_reg <= {LANES{1'b0}};
    end else if (token_launch) begin
      out_valid_reg <= {LANES{1'b1}};
      out_tile_end_reg <= {LANES{1'b1}};
    end else begin
      for (i = 0; i < LANES; i = i + 1) begin
        if (i < UPD_RATE && send[i]) begin
          out_valid_reg[i] <= 1'b1;
          out_tile_end_reg[i] <= 1'b0;
        end else if (m_upd_ready[i]) begin
          out_valid_reg[i] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < UPD_RATE; i = i + 1) begin
      if (send[i]) begin
        out_data_reg[i*FP_W+:FP_W]  <= ctx_sum_reg[send_ctx[i*CTX_W+:CTX_W]];
        out_row_reg[i*ROW_W+:ROW_W] <= ctx_row_reg[send_ctx[i*CTX_W+:CTX_W]];
      end
    end
  end

  // Pass every port straight through in the row format
  wire [ LANES*FP_W-1:0] block_data;
  wire [LANES*ROW_W-1:0] block_row;

  assign block_data = {{((LANES - UPD_RATE) * FP_W) {1'b0}}, out_data_reg};
  assign block_row = {{((LANES - UPD_RATE) * ROW_W) {1'b0}}, out_row_reg};
  assign m_upd_valid = block ? (out_valid_reg & {LANES{rst_n & ~abort}}) : s_upd_valid;
  assign m_upd_data = block ? block_data : s_upd_data;
  assign m_upd_row = block ? block_row : s_upd_row;
  assign m_upd_tile_end = block ? out_tile_end_reg : s_upd_tile_end;
  assign s_upd_ready = block ? (value_room | {LANES{abort}}) & {LANES{rst_n}} : m_upd_ready;

  // Context control
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      ctx_alloc_reg  <= {CONTEXTS{1'b0}};
      ctx_closed_reg <= {CONTEXTS{1'b0}};
      ctx_busy_reg   <= {CONTEXTS{1'b0}};
      ctx_parity_reg <= {CONTEXTS{1'b0}};
      for (i = 0; i < CONTEXTS; i = i + 1) begin
        ctx_count_reg[i] <= {CNT_W{1'b0}};
        ctx_next_reg[i]  <= {CNT_W{1'b0}};
      end
    end else begin
      // Clear the loads and merges that have written their sum
      for (i = 0; i < ADDERS; i = i + 1) begin
        if (s2_load_reg[i]) begin
          ctx_busy_reg[s2_load_ctx_reg[i*CTX_W+:CTX_W]] <= 1'b0;
        end
        if (add_done[i]) begin
          ctx_busy_reg[add_done_ctx[i*CTX_W+:CTX_W]] <= 1'b0;
        end
      end

      // Claim the sum of every picked row and advance its position
      for (i = 0; i < CONTEXTS; i = i + 1) begin
        if (advance[i]) begin
          ctx_busy_reg[i] <= 1'b1;
          ctx_next_reg[i] <= ctx_next_reg[i] + 1'b1;
        end
      end

      // Free the rows that were sent
      for (i = 0; i < UPD_RATE; i = i + 1) begin
        if (send[i]) begin
          ctx_alloc_reg[send_ctx[i*CTX_W+:CTX_W]] <= 1'b0;
        end
      end

      // Close the open row
      if (close_valid) begin
        ctx_closed_reg[close_ctx] <= 1'b1;
        ctx_count_reg[close_ctx]  <= close_count;
      end

      // Open new rows
      if (new_first) begin
        ctx_alloc_reg[free_first]  <= 1'b1;
        ctx_closed_reg[free_first] <= new_first_closed;
        ctx_busy_reg[free_first]   <= 1'b0;
        ctx_parity_reg[free_first] <= expand_parity_reg;
        ctx_count_reg[free_first]  <= new_first_count;
        ctx_next_reg[free_first]   <= {CNT_W{1'b0}};
      end
      if (new_second) begin
        ctx_alloc_reg[free_second]  <= 1'b1;
        ctx_closed_reg[free_second] <= 1'b0;
        ctx_busy_reg[free_second]   <= 1'b0;
        ctx_parity_reg[free_second] <= expand_parity_reg;
        ctx_next_reg[free_second]   <= {CNT_W{1'b0}};
      end
    end
  end

  // Context rows and sums
  always @(posedge clk) begin
    if (new_first) begin
      ctx_row_reg[free_first] <= new_first_row;
    end
    if (new_second) begin
      ctx_row_reg[free_second] <= new_second_row;
    end
    for (i = 0; i < ADDERS; i = i + 1) begin
      if (s2_load_reg[i]) begin
        ctx_sum_reg[s2_load_ctx_reg[i*CTX_W+:CTX_W]] <= load_value[i*FP_W+:FP_W];
      end
      if (add_done[i]) begin
        ctx_sum_reg[add_done_ctx[i*CTX_W+:CTX_W]] <= add_result[i*FP_W+:FP_W];
      end
    end
  end

  assign idle = ~|lane_held & order_empty & ~|ctx_alloc_reg & ~|out_valid_reg &
      (ahead_reg == 2'd0) & ~|s2_merge_reg & ~|s2_load_reg;

endmodule
