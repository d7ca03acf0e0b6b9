// Row accumulator

`include "mw_defs.vh"

module mw_racc #(
    parameter CONTEXTS   = 12,
    parameter POOL_DEPTH = 24,
    parameter ROB_DEPTH  = 32
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 s_prod_valid,
    output wire                 s_prod_ready,
    input  wire [ `MW_FP_W-1:0] s_prod_data,
    input  wire [`MW_ROW_W-1:0] s_prod_row,
    input  wire                 s_prod_first,
    input  wire                 s_prod_last,
    input  wire                 s_prod_tile_end,
    output wire                 m_upd_valid,
    input  wire                 m_upd_ready,
    output wire [ `MW_FP_W-1:0] m_upd_data,
    output wire [`MW_ROW_W-1:0] m_upd_row,
    output wire                 m_upd_tile_end,
    input  wire                 job_prec,
    /* verilator lint_off SYMRSVDWORD */
    input  wire                 abort,
    /* verilator lint_on SYMRSVDWORD */
    output wire                 idle
);
  localparam FP_W = `MW_FP_W;
  localparam ROW_W = `MW_ROW_W;
  localparam ADD_LAT = `MW_FP_ADD_LAT;
  localparam SLOT_W = 3;
  localparam CTX_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;
  localparam CTX_CNT_W = $clog2(CONTEXTS + 1);
  localparam ROB_W = $clog2(ROB_DEPTH);
  localparam ROB_CNT_W = ROB_W + 1;
  localparam POOL_W = $clog2(POOL_DEPTH);
  localparam POOL_CNT_W = POOL_W + 1;

  // Input stage registers
  reg              in_valid_reg;
  reg  [ FP_W-1:0] in_data_reg;
  reg  [ROW_W-1:0] in_row_reg;
  reg              in_first_reg;
  reg              in_last_reg;
  reg              in_tile_end_reg;

  // Decode the input token
  wire             in_token;
  wire             in_single;
  wire             in_open;
  wire             in_append;
  wire             in_rob_alloc;

  assign in_token = in_valid_reg & in_tile_end_reg;
  assign in_single = in_valid_reg & ~in_tile_end_reg & in_first_reg & in_last_reg;
  assign in_open = in_valid_reg & ~in_tile_end_reg & in_first_reg & ~in_last_reg;
  assign in_append = in_valid_reg & ~in_tile_end_reg & ~in_first_reg;
  assign in_rob_alloc = in_token | in_single | in_open;

  // Contexts and tree schedule
  wire [     CTX_W-1:0] open_ctx;
  wire [    SLOT_W-1:0] open_slot;
  wire                  open_wrapped;
  wire [    POOL_W-1:0] free_entry;
  wire [    POOL_W-1:0] fold_entry;
  wire                  tree_issue;
  wire [     CTX_W-1:0] tree_ctx;
  wire [    SLOT_W-1:0] tree_slot;
  wire                  tree_final;
  wire [    POOL_W-1:0] tree_left_entry;
  wire [    POOL_W-1:0] tree_right_entry;
  wire [     ROB_W-1:0] rob_tail;
  wire [     ROB_W-1:0] retire_rob;

  // Free space for the next product
  wire [ CTX_CNT_W-1:0] ctx_count;
  wire [ ROB_CNT_W-1:0] rob_count;
  wire [POOL_CNT_W-1:0] pool_count;
  wire                  in_store;
  wire                  space;
  wire                  accept;

  // Products below slot eight take a pool entry, later ones fold into one
  assign in_store = in_open | (in_append & ~open_wrapped);

  // Count the allocation of the token already held in the input stage
  assign space = ({1'b0, ctx_count} + in_open < CONTEXTS) &&
      ({1'b0, rob_count} + in_rob_alloc < ROB_DEPTH) &&
      ({1'b0, pool_count} + in_store < POOL_DEPTH);
  assign s_prod_ready = rst_n & (abort | space);
  assign accept = s_prod_valid & s_prod_ready & ~abort;

  // Input stage
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= accept;
    end
  end

  // Load the value and row only for a product, because an end token carries neither
  wire in_load_token;
  wire in_load_product;

  assign in_load_token   = accept;
  assign in_load_product = accept & ~s_prod_tile_end;

  // Reset the token kind, which decides the allocations counted in s_prod_ready
  always @(posedge clk) begin
    if (!rst_n) begin
      in_first_reg <= 1'b0;
      in_last_reg <= 1'b0;
      in_tile_end_reg <= 1'b0;
    end else if (in_load_token) begin
      in_first_reg <= s_prod_first;
      in_last_reg <= s_prod_last;
      in_tile_end_reg <= s_prod_tile_end;
    end
  end

  always @(posedge clk) begin
    if (in_load_product) begin
      in_data_reg <= s_prod_data;
      in_row_reg  <= s_prod_row;
    end
  end

  // Slot fold adder
  wire                      fold_issue;
  wire [          FP_W-1:0] fold_operand;
  wire [          FP_W-1:0] fold_pool_data;
  wire                      fold_out_valid;
  wire [          FP_W-1:0] fold_out_data;
  reg  [       ADD_LAT-1:0] fold_tag_valid_reg;
  reg  [ ADD_LAT*CTX_W-1:0] fold_tag_ctx_reg;
  reg  [ADD_LAT*SLOT_W-1:0] fold_tag_slot_reg;
  reg  [ADD_LAT*POOL_W-1:0] fold_tag_entry_reg;
  wire                      fold_done;
  wire [         CTX_W-1:0] fold_done_ctx;
  wire [        SLOT_W-1:0] fold_done_slot;
  wire [        POOL_W-1:0] fold_done_entry;
  wire                      fold_forward;

  assign fold_issue = in_append & open_wrapped;
  assign fold_done = fold_out_valid & fold_tag_valid_reg[ADD_LAT-1];
  assign fold_done_ctx = fold_tag_ctx_reg[(ADD_LAT-1)*CTX_W+:CTX_W];
  assign fold_done_slot = fold_tag_slot_reg[(ADD_LAT-1)*SLOT_W+:SLOT_W];
  assign fold_done_entry = fold_tag_entry_reg[(ADD_LAT-1)*POOL_W+:POOL_W];

  // Forward a fold result that lands in the cycle its slot is read again, which
  // happens when the adder latency reaches eight
  assign fold_forward = fold_done && (fold_done_entry == fold_entry);
  assign fold_operand = fold_forward ? fold_out_data : fold_pool_data;

  mw_fp_add u_fold_add (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fold_issue),
      .prec     (job_prec),
      .a        (fold_operand),
      .b        (in_data_reg),
      .out_valid(fold_out_valid),
      .out_data (fold_out_data)
  );

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      fold_tag_valid_reg <= {ADD_LAT{1'b0}};
    end else begin
      fold_tag_valid_reg <= {fold_tag_valid_reg[ADD_LAT-2:0], fold_issue};
    end
  end

  // Shift each tag stage only when it carries an operation
  // The context and slot tags are reset because they index the context state
  // when the fold is done. The pool entry tag addresses only the value pool.
  always @(posedge clk) begin : p_fold_slot_tag
    integer i;
    if (!rst_n) begin
      fold_tag_ctx_reg  <= {(ADD_LAT * CTX_W) {1'b0}};
      fold_tag_slot_reg <= {(ADD_LAT * SLOT_W) {1'b0}};
    end else begin
      if (fold_issue) begin
        fold_tag_ctx_reg[0+:CTX_W]   <= open_ctx;
        fold_tag_slot_reg[0+:SLOT_W] <= open_slot;
      end
      for (i = 1; i < ADD_LAT; i = i + 1) begin
        if (fold_tag_valid_reg[i-1]) begin
          fold_tag_ctx_reg[i*CTX_W+:CTX_W] <= fold_tag_ctx_reg[(i-1)*CTX_W+:CTX_W];
          fold_tag_slot_reg[i*SLOT_W+:SLOT_W] <= fold_tag_slot_reg[(i-1)*SLOT_W+:SLOT_W];
        end
      end
    end
  end

  always @(posedge clk) begin : p_fold_tag
    integer stage;
    if (fold_issue) begin
      fold_tag_entry_reg[0+:POOL_W] <= fold_entry;
    end
    for (stage = 1; stage < ADD_LAT; stage = stage + 1) begin
      if (fold_tag_valid_reg[stage-1]) begin
        fold_tag_entry_reg[stage*POOL_W+:POOL_W] <= fold_tag_entry_reg[(stage-1)*POOL_W+:POOL_W];
      end
    end
  end

  // Tree adder
  wire [          FP_W-1:0] tree_left_data;
  wire [          FP_W-1:0] tree_right_data;
  wire                      tree_out_valid;
  wire [          FP_W-1:0] tree_out_data;
  reg  [       ADD_LAT-1:0] tree_tag_valid_reg;
  reg  [ ADD_LAT*CTX_W-1:0] tree_tag_ctx_reg;
  reg  [ADD_LAT*SLOT_W-1:0] tree_tag_slot_reg;
  reg  [ADD_LAT*POOL_W-1:0] tree_tag_entry_reg;
  reg  [       ADD_LAT-1:0] tree_tag_final_reg;
  wire                      tree_done;
  wire [         CTX_W-1:0] tree_done_ctx;
  wire [        SLOT_W-1:0] tree_done_slot;
  wire [        POOL_W-1:0] tree_done_entry;
  wire                      tree_done_final;
  wire                      retire;

  mw_fp_add u_tree_add (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tree_issue),
      .prec     (job_prec),
      .a        (tree_left_data),
      .b        (tree_right_data),
      .out_valid(tree_out_valid),
      .out_data (tree_out_data)
  );

  assign tree_done = tree_out_valid & tree_tag_valid_reg[ADD_LAT-1];
  assign tree_done_ctx = tree_tag_ctx_reg[(ADD_LAT-1)*CTX_W+:CTX_W];
  assign tree_done_slot = tree_tag_slot_reg[(ADD_LAT-1)*SLOT_W+:SLOT_W];
  assign tree_done_entry = tree_tag_entry_reg[(ADD_LAT-1)*POOL_W+:POOL_W];
  assign tree_done_final = tree_tag_final_reg[ADD_LAT-1];

  // The last add of a row retires it straight into the reorder buffer
  assign retire = tree_done & tree_done_final;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      tree_tag_valid_reg <= {ADD_LAT{1'b0}};
    end else begin
      tree_tag_valid_reg <= {tree_tag_valid_reg[ADD_LAT-2:0], tree_issue};
    end
  end

  // Reset the context, slot and final tags, which the retire and the context
  // state read when the add is done
  always @(posedge clk) begin : p_tree_slot_tag
    integer stage;
    if (!rst_n) begin
      tree_tag_ctx_reg   <= {(ADD_LAT * CTX_W) {1'b0}};
      tree_tag_slot_reg  <= {(ADD_LAT * SLOT_W) {1'b0}};
      tree_tag_final_reg <= {ADD_LAT{1'b0}};
    end else begin
      if (tree_issue) begin
        tree_tag_ctx_reg[0+:CTX_W] <= tree_ctx;
        tree_tag_slot_reg[0+:SLOT_W] <= tree_slot;
        tree_tag_final_reg[0] <= tree_final;
      end
      for (stage = 1; stage < ADD_LAT; stage = stage + 1) begin
        if (tree_tag_valid_reg[stage-1]) begin
          tree_tag_ctx_reg[stage*CTX_W+:CTX_W] <= tree_tag_ctx_reg[(stage-1)*CTX_W+:CTX_W];
          tree_tag_slot_reg[stage*SLOT_W+:SLOT_W] <= tree_tag_slot_reg[(stage-1)*SLOT_W+:SLOT_W];
          tree_tag_final_reg[stage] <= tree_tag_final_reg[stage-1];
        end
      end
    end
  end

  always @(posedge clk) begin : p_tree_tag
    integer stage;
    if (tree_issue) begin
      tree_tag_entry_reg[0+:POOL_W] <= tree_left_entry;
    end
    for (stage = 1; stage < ADD_LAT; stage = stage + 1) begin
      if (tree_tag_valid_reg[stage-1]) begin
        tree_tag_entry_reg[stage*POOL_W+:POOL_W] <= tree_tag_entry_reg[(stage-1)*POOL_W+:POOL_W];
      end
    end
  end

  mw_racc_ctx #(
      .CONTEXTS(CONTEXTS),
      .CTX_W   (CTX_W),
      .SLOT_W  (SLOT_W),
      .POOL_W  (POOL_W),
      .ROB_W   (ROB_W)
  ) u_ctx (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (abort),
      .open            (in_open),
      .append          (in_append),
      .last            (in_last_reg),
      .free_entry      (free_entry),
      .rob_tail        (rob_tail),
      .count           (ctx_count),
      .open_ctx        (open_ctx),
      .open_slot       (open_slot),
      .open_wrapped    (open_wrapped),
      .open_entry      (fold_entry),
      .fold_done       (fold_done),
      .fold_done_ctx   (fold_done_ctx),
      .fold_done_slot  (fold_done_slot),
      .tree_issue      (tree_issue),
      .tree_ctx        (tree_ctx),
      .tree_slot       (tree_slot),
      .tree_final      (tree_final),
      .tree_left_entry (tree_left_entry),
      .tree_right_entry(tree_right_entry),
      .tree_done       (tree_done),
      .tree_done_ctx   (tree_done_ctx),
      .tree_done_slot  (tree_done_slot),
      .tree_done_final (tree_done_final),
      .retire_rob      (retire_rob)
  );

  // Value pool
  mw_racc_pool #(
      .DEPTH (POOL_DEPTH),
      .POOL_W(POOL_W)
  ) u_pool (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (abort),
      .store           (in_store),
      .store_data      (in_data_reg),
      .free_entry      (free_entry),
      .count           (pool_count),
      .fold_write      (fold_done),
      .fold_write_entry(fold_done_entry),
      .fold_write_data (fold_out_data),
      .tree_write      (tree_done & ~tree_done_final),
      .tree_write_entry(tree_done_entry),
      .tree_write_data (tree_out_data),
      .fold_read_entry (fold_entry),
      .fold_read_data  (fold_pool_data),
      .tree_read       (tree_issue),
      .tree_read_final (tree_final),
      .tree_left_entry (tree_left_entry),
      .tree_right_entry(tree_right_entry),
      .tree_left_data  (tree_left_data),
      .tree_right_data (tree_right_data)
  );

  // Update reorder buffer. A one-product segment is the product itself, and an end
  // token leaves its row unwritten.
  mw_racc_rob #(
      .DEPTH(ROB_DEPTH),
      .ROB_W(ROB_W)
  ) u_rob (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (abort),
      .alloc          (in_rob_alloc),
      .alloc_done     (~in_open),
      .alloc_tile_end (in_token),
      .alloc_row_load (in_single | in_open),
      .alloc_data_load(in_single),
      .alloc_row      (in_row_reg),
      .alloc_data     (in_data_reg),
      .tail           (rob_tail),
      .count          (rob_count),
      .retire         (retire),
      .retire_index   (retire_rob),
      .retire_data    (tree_out_data),
      .m_upd_valid    (m_upd_valid),
      .m_upd_ready    (m_upd_ready),
      .m_upd_data     (m_upd_data),
      .m_upd_row      (m_upd_row),
      .m_upd_tile_end (m_upd_tile_end)
  );

  assign idle = ~in_valid_reg & (ctx_count == {CTX_CNT_W{1'b0}}) &
      (rob_count == {ROB_CNT_W{1'b0}}) & ~|fold_tag_valid_reg & ~|tree_tag_valid_reg;

endmodule
