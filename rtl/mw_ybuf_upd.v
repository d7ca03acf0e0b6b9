// y buffer update path

`include "mw_defs.vh"

module mw_ybuf_upd #(
    parameter LANES = 16,
    parameter UPD_RATE = 2,
    parameter Y_BANKS = 8,
    parameter SUM_AGE = 3,
    parameter LAST_AGE = SUM_AGE + `MW_FP_ADD_LAT,
    parameter BUSY_N = (3 + LAST_AGE) * UPD_RATE
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          run,
    input  wire                          abort,
    input  wire                          job_prec,
    // column tile
    input  wire                          open,
    input  wire                          rmw,
    input  wire                          col_end,
    // updates
    input  wire [             LANES-1:0] s_upd_valid,
    output wire [             LANES-1:0] s_upd_ready,
    input  wire [    LANES*`MW_FP_W-1:0] s_upd_data,
    input  wire [   LANES*`MW_ROW_W-1:0] s_upd_row,
    input  wire [             LANES-1:0] s_upd_tile_end,
    output reg  [             LANES-1:0] take,
    output wire [   LANES*`MW_ROW_W-1:0] take_row,
    output reg  [             LANES-1:0] token,
    // updates still held
    output reg  [            BUSY_N-1:0] busy_valid,
    output reg  [  BUSY_N*`MW_ROW_W-1:0] busy_row,
    output wire                          empty,
    output reg                           pipe_busy,
    // writeback group reads
    input  wire                          group_issue,
    input  wire [           Y_BANKS-1:0] group_banks,
    output reg  [           Y_BANKS-1:0] write_banks,
    // bank reads and read data
    output reg  [          UPD_RATE-1:0] read_valid,
    output reg  [UPD_RATE*`MW_ROW_W-1:0] read_row,
    input  wire [  Y_BANKS*`MW_FP_W-1:0] bank_data,
    input  wire [           Y_BANKS-1:0] bank_used,
    // sums to write
    output wire [          UPD_RATE-1:0] write_valid,
    output wire [UPD_RATE*`MW_ROW_W-1:0] write_row,
    output wire [ UPD_RATE*`MW_FP_W-1:0] write_data
);

  localparam FP_W = `MW_FP_W;
  localparam ROW_W = `MW_ROW_W;
  localparam BANK_W = $clog2(Y_BANKS);
  localparam LANE_W = $clog2(LANES);
  localparam [FP_W-1:0] NEG_ZERO_B64 = 64'h8000_0000_0000_0000;
  localparam [FP_W-1:0] NEG_ZERO_B32 = 64'h0000_0000_8000_0000;

  integer                      l;
  integer                      u;
  integer                      j;
  integer                      a;

  // Port skid buffers, a front and a back entry per lane
  reg     [         LANES-1:0] port_ready_reg;
  reg     [         LANES-1:0] closed_reg;
  reg     [         LANES-1:0] closed_next;
  reg     [         LANES-1:0] accept;
  reg     [         LANES-1:0] port_pop;
  reg     [         LANES-1:0] front_held_reg;
  reg     [         LANES-1:0] front_end_reg;
  reg     [   LANES*ROW_W-1:0] front_row_reg;
  reg     [    LANES*FP_W-1:0] front_data_reg;
  reg     [         LANES-1:0] front_next;
  reg     [         LANES-1:0] front_fill;
  reg     [         LANES-1:0] front_move;
  reg     [         LANES-1:0] back_held_reg;
  reg     [         LANES-1:0] back_end_reg;
  reg     [   LANES*ROW_W-1:0] back_row_reg;
  reg     [    LANES*FP_W-1:0] back_data_reg;
  reg     [         LANES-1:0] back_next;
  reg     [         LANES-1:0] back_fill;

  // Update selection
  reg     [         LANES-1:0] want;
  reg     [        LANE_W-1:0] pointer_reg;
  reg     [         LANES-1:0] above;
  reg     [         LANES-1:0] below;
  reg     [         LANES-1:0] pick           [  0:UPD_RATE-1];
  reg     [      UPD_RATE-1:0] pick_valid;
  reg     [         ROW_W-1:0] pick_row       [  0:UPD_RATE-1];
  reg     [          FP_W-1:0] pick_data      [  0:UPD_RATE-1];
  reg     [      UPD_RATE-1:0] push;
  reg     [         ROW_W-1:0] push_row       [  0:UPD_RATE-1];
  reg     [          FP_W-1:0] push_data      [  0:UPD_RATE-1];
  reg                          next_pick;

  // Slot queues and lookup stage
  reg     [         ROW_W-1:0] queue_row_reg  [0:2*UPD_RATE-1];
  reg     [          FP_W-1:0] queue_data_reg [0:2*UPD_RATE-1];
  reg     [               1:0] queue_count_reg[  0:UPD_RATE-1];
  reg     [      UPD_RATE-1:0] queue_pop;
  reg     [      UPD_RATE-1:0] slot_valid_reg;
  reg     [      UPD_RATE-1:0] slot_rmw_reg;
  reg     [         ROW_W-1:0] slot_row_reg   [  0:UPD_RATE-1];
  reg     [          FP_W-1:0] slot_data_reg  [  0:UPD_RATE-1];
  reg     [      UPD_RATE-1:0] issue;
  reg     [       Y_BANKS-1:0] read_banks;
  reg                          queues_empty;

  // Update pipeline, indexed by age in cycles since issue
  reg     [      UPD_RATE-1:0] age_valid_reg  [    1:LAST_AGE];
  reg     [UPD_RATE*ROW_W-1:0] age_row_reg    [    1:LAST_AGE];
  reg     [      UPD_RATE-1:0] age_rmw_reg    [     1:SUM_AGE];
  reg     [ UPD_RATE*FP_W-1:0] age_data_reg   [     1:SUM_AGE];

  // Accept while the skid has room and the port has not ended its column tile
  // Ready is a register loaded from the next skid and port state, which keeps
  // the selection off the s_upd_ready path. A port takes nothing after its tile
  // end until the column tile ends, so every held entry belongs to the open
  // column tile.
  always @* begin
    for (l = 0; l < LANES; l = l + 1) begin
      accept[l] = open && port_ready_reg[l] && s_upd_valid[l];
      port_pop[l] = take[l] || token[l];
      front_fill[l] = accept[l] && (!front_held_reg[l] || (port_pop[l] && !back_held_reg[l]));
      front_move[l] = port_pop[l] && back_held_reg[l];
      back_fill[l] = accept[l] && front_held_reg[l] && !port_pop[l];
      front_next[l] = (front_held_reg[l] && !port_pop[l]) || back_held_reg[l] || accept[l];
      back_next[l] = (back_held_reg[l] && !port_pop[l]) || back_fill[l];
      closed_next[l] = !col_end && (closed_reg[l] || (accept[l] && s_upd_tile_end[l]));
    end
  end

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      front_held_reg <= {LANES{1'b0}};
      back_held_reg  <= {LANES{1'b0}};
      closed_reg     <= {LANES{1'b0}};
      port_ready_reg <= {LANES{1'b1}};
    end else begin
      front_held_reg <= front_next;
      back_held_reg  <= back_next;
      closed_reg     <= closed_next;
      port_ready_reg <= ~closed_next & ~back_next;
    end
  end

  // Reset the tile end flags, which split the held entries into picks and tokens
  always @(posedge clk) begin
    if (!rst_n) begin
      front_end_reg <= {LANES{1'b0}};
      back_end_reg  <= {LANES{1'b0}};
    end else begin
      for (l = 0; l < LANES; l = l + 1) begin
        if (front_move[l]) begin
          front_end_reg[l] <= back_end_reg[l];
        end else if (front_fill[l]) begin
          front_end_reg[l] <= s_upd_tile_end[l];
        end
        if (back_fill[l]) begin
          back_end_reg[l] <= s_upd_tile_end[l];
        end
      end
    end
  end

  // Load the row and data only with an update, since a tile end carries neither
  always @(posedge clk) begin
    for (l = 0; l < LANES; l = l + 1) begin
      if (front_move[l]) begin
        if (!back_end_reg[l]) begin
          front_row_reg[l*ROW_W+:ROW_W] <= back_row_reg[l*ROW_W+:ROW_W];
          front_data_reg[l*FP_W+:FP_W]  <= back_data_reg[l*FP_W+:FP_W];
        end
      end else if (front_fill[l]) begin
        if (!s_upd_tile_end[l]) begin
          front_row_reg[l*ROW_W+:ROW_W] <= s_upd_row[l*ROW_W+:ROW_W];
          front_data_reg[l*FP_W+:FP_W]  <= s_upd_data[l*FP_W+:FP_W];
        end
      end
      if (back_fill[l]) begin
        if (!s_upd_tile_end[l]) begin
          back_row_reg[l*ROW_W+:ROW_W] <= s_upd_row[l*ROW_W+:ROW_W];
          back_data_reg[l*FP_W+:FP_W]  <= s_upd_data[l*FP_W+:FP_W];
        end
      end
    end
  end

  assign take_row = front_row_reg;

  // Offer the front entries to the selection
  always @* begin
    for (l = 0; l < LANES; l = l + 1) begin
      want[l]  = front_held_reg[l] && !front_end_reg[l];
      token[l] = front_held_reg[l] && front_end_reg[l];
      above[l] = (l >= pointer_reg);
    end
  end

  // Take the first and the last lane in rotated order, found side by side
  reg [LANES-1:0] ahead;
  reg [LANES-1:0] last_pool;
  reg [LANES-1:0] reversed;
  reg [LANES-1:0] reversed_first;

  always @* begin
    ahead = want & above;
    below = want & ~above;
    pick[0] = (ahead != 0) ? (ahead & (~ahead + 1'b1)) : (want & (~want + 1'b1));
    pick_valid[0] = (want != 0);
    last_pool = (below != 0) ? below : want;
    for (l = 0; l < LANES; l = l + 1) begin
      reversed[l] = last_pool[LANES-1-l];
    end
    reversed_first = reversed & (~reversed + 1'b1);
    if (UPD_RATE > 1) begin
      for (l = 0; l < LANES; l = l + 1) begin
        pick[UPD_RATE-1][l] = reversed_first[LANES-1-l];
      end
      pick_valid[UPD_RATE-1] = (want != 0) && (pick[UPD_RATE-1] != pick[0]);
    end
    for (u = 0; u < UPD_RATE; u = u + 1) begin
      pick_row[u]  = {ROW_W{1'b0}};
      pick_data[u] = {FP_W{1'b0}};
      for (l = 0; l < LANES; l = l + 1) begin
        if (pick[u][l]) begin
          pick_row[u]  = pick_row[u] | front_row_reg[l*ROW_W+:ROW_W];
          pick_data[u] = pick_data[u] | front_data_reg[l*FP_W+:FP_W];
        end
      end
    end
  end

  // Fill the slot queues with room
  always @* begin
    next_pick = 1'b0;
    for (u = 0; u < UPD_RATE; u = u + 1) begin
      push[u] = 1'b0;
      push_row[u] = pick_row[0];
      push_data[u] = pick_data[0];
      if (queue_count_reg[u] != 2'd2) begin
        if (pick_valid[next_pick]) begin
          push[u] = 1'b1;
          push_row[u] = pick_row[next_pick];
          push_data[u] = pick_data[next_pick];
        end
        next_pick = 1'b1;
      end
    end
  end

  // Take the picks that the queues have room for
  // A single wanted lane is both the first and the last pick, so the last pick
  // is taken without the check that it differs from the first. That keeps the
  // comparison off the path from the front entries back to the skids.
  reg [UPD_RATE-1:0] room;

  always @* begin
    for (u = 0; u < UPD_RATE; u = u + 1) begin
      room[u] = (queue_count_reg[u] != 2'd2);
    end
    take = (room != 0) ? pick[0] : {LANES{1'b0}};
    if (UPD_RATE > 1 && (&room)) begin
      take = take | pick[UPD_RATE-1];
    end
  end

  // Drop updates of an aborted job
  assign s_upd_ready = !run ? {LANES{1'b0}} : abort ? {LANES{1'b1}} :
      ({LANES{open}} & port_ready_reg);

  // Rotate the first pick
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      pointer_reg <= {LANE_W{1'b0}};
    end else if (want != 0) begin
      pointer_reg <= pointer_reg + 1'b1;
    end
  end

  // Writes issued LAST_AGE cycles ago own their banks next cycle
  always @* begin
    write_banks = {Y_BANKS{1'b0}};
    for (u = 0; u < UPD_RATE; u = u + 1) begin
      if (age_valid_reg[LAST_AGE][u]) begin
        write_banks[age_row_reg[LAST_AGE][u*ROW_W+:BANK_W]] = 1'b1;
      end
    end
  end

  // List the updates held, which keep the frontier off their group
  always @* begin
    for (u = 0; u < UPD_RATE; u = u + 1) begin
      busy_valid[3*u]                = (queue_count_reg[u] != 2'd0);
      busy_valid[3*u+1]              = (queue_count_reg[u] == 2'd2);
      busy_valid[3*u+2]              = slot_valid_reg[u];
      busy_row[3*u*ROW_W+:ROW_W]     = queue_row_reg[2*u];
      busy_row[(3*u+1)*ROW_W+:ROW_W] = queue_row_reg[2*u+1];
      busy_row[(3*u+2)*ROW_W+:ROW_W] = slot_row_reg[u];
      for (a = 1; a <= LAST_AGE; a = a + 1) begin
        busy_valid[3*UPD_RATE+(a-1)*UPD_RATE+u] = age_valid_reg[a][u];
        busy_row[(3*UPD_RATE+(a-1)*UPD_RATE+u)*ROW_W+:ROW_W] = age_row_reg[a][u*ROW_W+:ROW_W];
      end
    end
  end

  // Every update of a later column tile reads its row, and the stored tag tells
  // whether the row was written in this row tile. The row-interleaved format
  // and the combiner give one update per row and tile, so an update of the
  // first column tile is always the row's first write.
  always @* begin
    for (u = 0; u < UPD_RATE; u = u + 1) begin
      queue_pop[u] = (queue_count_reg[u] != 2'd0) && (!slot_valid_reg[u] || issue[u]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      for (u = 0; u < UPD_RATE; u = u + 1) begin
        queue_count_reg[u] <= 2'd0;
      end
      slot_valid_reg <= {UPD_RATE{1'b0}};
    end else begin
      for (u = 0; u < UPD_RATE; u = u + 1) begin
        queue_count_reg[u] <= queue_count_reg[u] + {1'b0, push[u]} - {1'b0, queue_pop[u]};
        if (queue_pop[u]) begin
          slot_valid_reg[u] <= 1'b1;
        end else if (issue[u]) begin
          slot_valid_reg[u] <= 1'b0;
        end
      end
    end
  end

  // Load a queue entry only with an update
  reg [UPD_RATE-1:0] head_push;
  reg [UPD_RATE-1:0] head_load;
  reg [UPD_RATE-1:0] tail_load;

  always @* begin
    for (u = 0; u < UPD_RATE; u = u + 1) begin
      head_push[u] = push[u] && (queue_count_reg[u] == {1'b0, queue_pop[u]});
      head_load[u] = head_push[u] || (queue_pop[u] && (queue_count_reg[u] == 2'd2));
      tail_load[u] = push[u] && !head_push[u];
    end
  end

  // Reset the queued and slot rows and the read flag, which the hazard and bank
  // checks and the frontier's busy list compare
  always @(posedge clk) begin
    for (u = 0; u < UPD_RATE; u = u + 1) begin
      if (!rst_n) begin
        slot_row_reg[u] <= {ROW_W{1'b0}};
        slot_rmw_reg[u] <= 1'b0;
        queue_row_reg[2*u] <= {ROW_W{1'b0}};
        queue_row_reg[2*u+1] <= {ROW_W{1'b0}};
      end else begin
        if (queue_pop[u]) begin
          slot_row_reg[u] <= queue_row_reg[2*u];
          slot_rmw_reg[u] <= rmw;
        end
        if (head_load[u]) begin
          queue_row_reg[2*u] <= head_push[u] ? push_row[u] : queue_row_reg[2*u+1];
        end
        if (tail_load[u]) begin
          queue_row_reg[2*u+1] <= push_row[u];
        end
      end
    end
  end

  always @(posedge clk) begin
    for (u = 0; u < UPD_RATE; u = u + 1) begin
      if (queue_pop[u]) begin
        slot_data_reg[u] <= queue_data_reg[2*u];
      end
      if (head_load[u]) begin
        queue_data_reg[2*u] <= head_push[u] ? push_data[u] : queue_data_reg[2*u+1];
      end
      if (tail_load[u]) begin
        queue_data_reg[2*u+1] <= push_data[u];
      end
    end
  end

  // Hold an update whose row is in flight or whose bank is taken
  // Two slots that need one bank take turns. A fixed order let a stream of
  // updates in slot 0 hold slot 1, and the frontier behind its row, for as long
  // as the stream lasted.
  reg                hazard;
  reg [UPD_RATE-1:0] ready;
  reg                share;
  reg                slot_turn_reg;

  always @* begin
    read_banks = write_banks | (group_issue ? group_banks : {Y_BANKS{1'b0}});
    for (u = 0; u < UPD_RATE; u = u + 1) begin
      hazard = 1'b0;
      for (a = 1; a <= LAST_AGE; a = a + 1) begin
        for (j = 0; j < UPD_RATE; j = j + 1) begin
          if (age_valid_reg[a][j] && age_row_reg[a][j*ROW_W+:ROW_W] == slot_row_reg[u]) begin
            hazard = 1'b1;
          end
        end
      end
      ready[u] = slot_valid_reg[u] && !abort && !hazard &&
          !(slot_rmw_reg[u] && read_banks[slot_row_reg[u][BANK_W-1:0]]);
    end
    share = (UPD_RATE > 1) && (&ready) &&
        (slot_row_reg[0][BANK_W-1:0] == slot_row_reg[UPD_RATE-1][BANK_W-1:0]);
    issue = ready;
    if (share && slot_turn_reg) begin
      issue[0] = 1'b0;
    end
    if (share && !slot_turn_reg) begin
      issue[UPD_RATE-1] = 1'b0;
    end
  end

  // Give the shared bank to the other slot next time
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      slot_turn_reg <= 1'b0;
    end else if (share) begin
      slot_turn_reg <= ~slot_turn_reg;
    end
  end

  always @* begin
    queues_empty = (slot_valid_reg == 0);
    for (u = 0; u < UPD_RATE; u = u + 1) begin
      if (queue_count_reg[u] != 2'd0) begin
        queues_empty = 1'b0;
      end
    end
  end

  always @* begin
    for (u = 0; u < UPD_RATE; u = u + 1) begin
      read_valid[u] = issue[u] && slot_rmw_reg[u];
      read_row[u*ROW_W+:ROW_W] = slot_row_reg[u];
    end
  end

  // Advance the update pipeline, which drains on abort to keep the adder in step
  always @(posedge clk) begin
    if (!rst_n) begin
      for (a = 1; a <= LAST_AGE; a = a + 1) begin
        age_valid_reg[a] <= {UPD_RATE{1'b0}};
      end
    end else begin
      age_valid_reg[1] <= issue;
      for (a = 2; a <= LAST_AGE; a = a + 1) begin
        age_valid_reg[a] <= age_valid_reg[a-1];
      end
    end
  end

  // Reset the age rows, which the bank ownership and hazard checks read
  always @(posedge clk) begin
    if (!rst_n) begin
      for (a = 1; a <= LAST_AGE; a = a + 1) begin
        age_row_reg[a] <= {(UPD_RATE * ROW_W) {1'b0}};
      end
    end else begin
      for (u = 0; u < UPD_RATE; u = u + 1) begin
        if (issue[u]) begin
          age_row_reg[1][u*ROW_W+:ROW_W] <= slot_row_reg[u];
        end
        for (a = 2; a <= LAST_AGE; a = a + 1) begin
          if (age_valid_reg[a-1][u]) begin
            age_row_reg[a][u*ROW_W+:ROW_W] <= age_row_reg[a-1][u*ROW_W+:ROW_W];
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    for (u = 0; u < UPD_RATE; u = u + 1) begin
      if (issue[u]) begin
        age_rmw_reg[1][u]             <= slot_rmw_reg[u];
        age_data_reg[1][u*FP_W+:FP_W] <= slot_data_reg[u];
      end
      for (a = 2; a <= SUM_AGE; a = a + 1) begin
        if (age_valid_reg[a-1][u]) begin
          age_rmw_reg[a][u]             <= age_rmw_reg[a-1][u];
          age_data_reg[a][u*FP_W+:FP_W] <= age_data_reg[a-1][u*FP_W+:FP_W];
        end
      end
    end
  end

  always @* begin
    pipe_busy = 1'b0;
    for (a = 1; a <= LAST_AGE; a = a + 1) begin
      if (age_valid_reg[a] != 0) begin
        pipe_busy = 1'b1;
      end
    end
  end

  // The write of the last age is still in the bank command
  assign empty = queues_empty && !pipe_busy && (write_banks == 0);

  // Add each update to its stored sum, or to -0 on the first write, which returns it exactly
  // The adder valid matches the last age and is checked, not used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [UPD_RATE-1:0] add_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [    FP_W-1:0] neg_zero = (job_prec == `MW_PREC_B32) ? NEG_ZERO_B32 : NEG_ZERO_B64;

  genvar s;
  generate
    for (s = 0; s < UPD_RATE; s = s + 1) begin : g_add
      wire [BANK_W-1:0] sum_bank = age_row_reg[SUM_AGE][s*ROW_W+:BANK_W];
      wire [  FP_W-1:0] stored = bank_data[sum_bank*FP_W+:FP_W];
      wire              stored_used = age_rmw_reg[SUM_AGE][s] && bank_used[sum_bank];

      mw_fp_add u_add (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (age_valid_reg[SUM_AGE][s]),
          .prec     (job_prec),
          .a        (stored_used ? stored : neg_zero),
          .b        (age_data_reg[SUM_AGE][s*FP_W+:FP_W]),
          .out_valid(add_valid[s]),
          .out_data (write_data[s*FP_W+:FP_W])
      );
    end
  endgenerate

  assign write_valid = age_valid_reg[LAST_AGE];
  assign write_row   = age_row_reg[LAST_AGE];

endmodule
