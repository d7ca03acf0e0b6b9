// Row accumulator contexts and tree schedule

module mw_racc_ctx #(
    parameter CONTEXTS = 12,
    parameter CTX_W    = 4,
    parameter SLOT_W   = 3,
    parameter POOL_W   = 5,
    parameter ROB_W    = 5
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          flush,
    input  wire                          open,
    input  wire                          append,
    input  wire                          last,
    input  wire [            POOL_W-1:0] free_entry,
    input  wire [             ROB_W-1:0] rob_tail,
    output wire [$clog2(CONTEXTS+1)-1:0] count,
    output wire [             CTX_W-1:0] open_ctx,
    output wire [            SLOT_W-1:0] open_slot,
    output wire                          open_wrapped,
    output wire [            POOL_W-1:0] open_entry,
    input  wire                          fold_done,
    input  wire [             CTX_W-1:0] fold_done_ctx,
    input  wire [            SLOT_W-1:0] fold_done_slot,
    output wire                          tree_issue,
    output wire [             CTX_W-1:0] tree_ctx,
    output wire [            SLOT_W-1:0] tree_slot,
    output wire                          tree_final,
    output wire [            POOL_W-1:0] tree_left_entry,
    output wire [            POOL_W-1:0] tree_right_entry,
    input  wire                          tree_done,
    input  wire [             CTX_W-1:0] tree_done_ctx,
    input  wire [            SLOT_W-1:0] tree_done_slot,
    input  wire                          tree_done_final,
    output wire [             ROB_W-1:0] retire_rob
);
  localparam SLOTS = 1 << SLOT_W;
  localparam NODES = SLOTS - 1;
  localparam CNT_W = $clog2(CONTEXTS + 1);

  // Tree nodes in priority order: four pairs, two pairs of pairs, then the root
  localparam [NODES*SLOT_W-1:0] NODE_LEFT = {3'd0, 3'd4, 3'd0, 3'd6, 3'd4, 3'd2, 3'd0};
  localparam [NODES*SLOT_W-1:0] NODE_RIGHT = {3'd4, 3'd6, 3'd2, 3'd7, 3'd5, 3'd3, 3'd1};

  genvar c;
  genvar n;
  genvar s;

  // Open segment and context count
  reg  [ CTX_W-1:0] open_ctx_reg;
  reg  [SLOT_W-1:0] open_slot_reg;
  reg               open_wrapped_reg;
  reg  [ CNT_W-1:0] count_reg;
  wire              retire;

  assign retire = tree_done & tree_done_final;

  // Pick the lowest free context
  wire [CONTEXTS-1:0] alloc;
  reg  [   CTX_W-1:0] free_ctx;

  always @(*) begin : p_free_ctx
    integer i;
    free_ctx = {CTX_W{1'b0}};
    for (i = CONTEXTS - 1; i >= 0; i = i - 1) begin
      if (!alloc[i]) begin
        free_ctx = i[CTX_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      count_reg <= {CNT_W{1'b0}};
      open_ctx_reg <= {CTX_W{1'b0}};
      open_slot_reg <= {SLOT_W{1'b0}};
      open_wrapped_reg <= 1'b0;
    end else begin
      if (open) begin
        open_ctx_reg <= free_ctx;
        open_slot_reg <= {{(SLOT_W - 1) {1'b0}}, 1'b1};
        open_wrapped_reg <= 1'b0;
      end
      if (append) begin
        open_slot_reg <= open_slot_reg + 1'b1;
        if (&open_slot_reg) begin
          open_wrapped_reg <= 1'b1;
        end
      end
      count_reg <= count_reg + {{(CNT_W - 1) {1'b0}}, open} - {{(CNT_W - 1) {1'b0}}, retire};
    end
  end

  assign count = count_reg;
  assign open_ctx = open_ctx_reg;
  assign open_slot = open_slot_reg;
  assign open_wrapped = open_wrapped_reg;

  // Keep a copy of the open segment's pool entries, so that the fold reads one of eight
  reg [POOL_W-1:0] open_entry_reg[0:SLOTS-1];

  always @(posedge clk) begin : p_open_entry
    integer i;
    if (!rst_n || flush) begin
      for (i = 0; i < SLOTS; i = i + 1) begin
        open_entry_reg[i] <= {POOL_W{1'b0}};
      end
    end else begin
      if (open) begin
        open_entry_reg[0] <= free_entry;
      end
      if (append && !open_wrapped_reg) begin
        open_entry_reg[open_slot_reg] <= free_entry;
      end
    end
  end

  assign open_entry = open_entry_reg[open_slot_reg];

  // Contexts
  wire [         CONTEXTS-1:0] request;
  wire [         CONTEXTS-1:0] grant;
  wire [         CONTEXTS-1:0] final_add;
  wire [CONTEXTS*CONTEXTS-1:0] older;
  wire [  CONTEXTS*SLOT_W-1:0] left_slot;
  wire [  CONTEXTS*POOL_W-1:0] left_entry;
  wire [  CONTEXTS*POOL_W-1:0] right_entry;
  wire [   CONTEXTS*ROB_W-1:0] rob_index;

  generate
    for (c = 0; c < CONTEXTS; c = c + 1) begin : g_ctx
      reg                 alloc_reg;
      reg                 ended_reg;
      reg  [   SLOTS-1:0] present_reg;
      reg  [   SLOTS-1:0] busy_reg;
      reg  [   NODES-1:0] issued_reg;
      reg  [CONTEXTS-1:0] older_reg;
      reg  [   ROB_W-1:0] rob_reg;
      reg  [  POOL_W-1:0] entry_reg   [0:SLOTS-1];
      wire                opening;
      wire                appending;
      wire                issuing;
      wire                retiring;
      wire [   NODES-1:0] needs_add;
      wire [   NODES-1:0] children;
      wire [   NODES-1:0] ready;
      // The root is the last add, so nothing waits for it to complete
      /* verilator lint_off UNUSEDSIGNAL */
      wire [   NODES-1:0] complete;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [   NODES-1:0] pick;

      assign opening   = open && (free_ctx == c);
      assign appending = append && (open_ctx_reg == c);
      assign issuing   = grant[c];
      assign retiring  = retire && (tree_done_ctx == c);

      for (n = 0; n < NODES; n = n + 1) begin : g_node
        wire [SLOT_W-1:0] left;
        wire [SLOT_W-1:0] right;
        assign left = NODE_LEFT[n*SLOT_W+:SLOT_W];
        assign right = NODE_RIGHT[n*SLOT_W+:SLOT_W];

        // A node with one present input passes it on without an add
        assign needs_add[n] = present_reg[left] & present_reg[right];
        assign complete[n] = ~needs_add[n] | (issued_reg[n] & ~busy_reg[left]);
        assign ready[n] = alloc_reg & ended_reg & needs_add[n] & ~issued_reg[n] & children[n] &
            ~busy_reg[left] & ~busy_reg[right];
      end

      assign children[3:0] = 4'b1111;
      assign children[4] = complete[0] & complete[1];
      assign children[5] = complete[2] & complete[3];
      assign children[6] = complete[4] & complete[5];

      // Lowest ready node first
      assign pick = ready & ~(ready - 1'b1);

      // The slots fill from zero, so the highest node with two inputs is the last add
      assign final_add[c] = pick[6] | (pick[4] & ~present_reg[4]) | (pick[0] & ~present_reg[2]);

      assign request[c] = |ready;
      assign alloc[c] = alloc_reg;
      assign older[c*CONTEXTS+:CONTEXTS] = older_reg;
      assign rob_index[c*ROB_W+:ROB_W] = rob_reg;

      // Operands of the picked node
      reg [SLOT_W-1:0] pick_left;
      reg [SLOT_W-1:0] pick_right;

      always @(*) begin : p_node_slot
        integer i;
        pick_left  = {SLOT_W{1'b0}};
        pick_right = {SLOT_W{1'b0}};
        for (i = 0; i < NODES; i = i + 1) begin
          pick_left  = pick_left | ({SLOT_W{pick[i]}} & NODE_LEFT[i*SLOT_W+:SLOT_W]);
          pick_right = pick_right | ({SLOT_W{pick[i]}} & NODE_RIGHT[i*SLOT_W+:SLOT_W]);
        end
      end

      assign left_slot[c*SLOT_W+:SLOT_W]   = pick_left;
      assign left_entry[c*POOL_W+:POOL_W]  = entry_reg[pick_left];
      assign right_entry[c*POOL_W+:POOL_W] = entry_reg[pick_right];

      // Slot state
      always @(posedge clk) begin
        if (!rst_n || flush) begin
          alloc_reg <= 1'b0;
          ended_reg <= 1'b0;
          present_reg <= {SLOTS{1'b0}};
          busy_reg <= {SLOTS{1'b0}};
          issued_reg <= {NODES{1'b0}};
          older_reg <= {CONTEXTS{1'b0}};
          rob_reg <= {ROB_W{1'b0}};
        end else begin
          // Clear finished operations before marking new ones
          if (fold_done && fold_done_ctx == c) begin
            busy_reg[fold_done_slot] <= 1'b0;
          end
          if (tree_done && tree_done_ctx == c) begin
            busy_reg[tree_done_slot] <= 1'b0;
          end

          if (issuing) begin
            busy_reg[pick_left] <= 1'b1;
            issued_reg <= issued_reg | pick;
          end

          if (retiring) begin
            alloc_reg <= 1'b0;
          end

          // A new context is younger than every other
          if (open) begin
            older_reg[free_ctx] <= 1'b0;
          end
          if (opening) begin
            alloc_reg <= 1'b1;
            ended_reg <= 1'b0;
            present_reg <= {{(SLOTS - 1) {1'b0}}, 1'b1};
            busy_reg <= {SLOTS{1'b0}};
            issued_reg <= {NODES{1'b0}};
            older_reg <= alloc;
            rob_reg <= rob_tail;
          end

          if (appending) begin
            if (open_wrapped_reg) begin
              busy_reg[open_slot_reg] <= 1'b1;
            end else begin
              present_reg[open_slot_reg] <= 1'b1;
            end
            if (last) begin
              ended_reg <= 1'b1;
            end
          end
        end
      end

      // Pool entries of the slots
      for (s = 0; s < SLOTS; s = s + 1) begin : g_slot
        always @(posedge clk) begin
          if (!rst_n || flush) begin
            entry_reg[s] <= {POOL_W{1'b0}};
          end else if ((s == 0) ? opening : (appending && !open_wrapped_reg &&
                                              open_slot_reg == s)) begin
            entry_reg[s] <= free_entry;
          end
        end
      end
    end
  endgenerate

  // Grant the tree adder to the oldest requesting context
  generate
    for (c = 0; c < CONTEXTS; c = c + 1) begin : g_grant
      assign grant[c] = request[c] & ~|(request & older[c*CONTEXTS+:CONTEXTS]);
    end
  endgenerate

  // Select with an AND-OR over the one-hot grant
  reg [ CTX_W-1:0] select_ctx;
  reg [SLOT_W-1:0] select_slot;
  reg              select_final;
  reg [POOL_W-1:0] select_left;
  reg [POOL_W-1:0] select_right;
  reg [ ROB_W-1:0] select_rob;

  always @(*) begin : p_tree_select
    integer i;
    select_ctx   = {CTX_W{1'b0}};
    select_slot  = {SLOT_W{1'b0}};
    select_final = 1'b0;
    select_left  = {POOL_W{1'b0}};
    select_right = {POOL_W{1'b0}};
    for (i = 0; i < CONTEXTS; i = i + 1) begin
      select_ctx   = select_ctx | ({CTX_W{grant[i]}} & i[CTX_W-1:0]);
      select_slot  = select_slot | ({SLOT_W{grant[i]}} & left_slot[i*SLOT_W+:SLOT_W]);
      select_final = select_final | (grant[i] & final_add[i]);
      select_left  = select_left | ({POOL_W{grant[i]}} & left_entry[i*POOL_W+:POOL_W]);
      select_right = select_right | ({POOL_W{grant[i]}} & right_entry[i*POOL_W+:POOL_W]);
    end
  end

  assign tree_issue = |grant;
  assign tree_ctx = select_ctx;
  assign tree_slot = select_slot;
  assign tree_final = select_final;
  assign tree_left_entry = select_left;
  assign tree_right_entry = select_right;

  // Reorder buffer entry of a row whose last add lands
  always @(*) begin : p_retire_rob
    integer i;
    select_rob = {ROB_W{1'b0}};
    for (i = 0; i < CONTEXTS; i = i + 1) begin
      select_rob = select_rob |
          ({ROB_W{tree_done_ctx == i[CTX_W-1:0]}} & rob_index[i*ROB_W+:ROB_W]);
    end
  end

  assign retire_rob = select_rob;

endmodule
