// Row accumulator value pool

`include "mw_defs.vh"

module mw_racc_pool #(
    parameter DEPTH  = 24,
    parameter POOL_W = 5
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                flush,
    input  wire                store,
    input  wire [`MW_FP_W-1:0] store_data,
    output wire [  POOL_W-1:0] free_entry,
    output wire [    POOL_W:0] count,
    input  wire                fold_write,
    input  wire [  POOL_W-1:0] fold_write_entry,
    input  wire [`MW_FP_W-1:0] fold_write_data,
    input  wire                tree_write,
    input  wire [  POOL_W-1:0] tree_write_entry,
    input  wire [`MW_FP_W-1:0] tree_write_data,
    input  wire [  POOL_W-1:0] fold_read_entry,
    output wire [`MW_FP_W-1:0] fold_read_data,
    input  wire                tree_read,
    input  wire                tree_read_final,
    input  wire [  POOL_W-1:0] tree_left_entry,
    input  wire [  POOL_W-1:0] tree_right_entry,
    output wire [`MW_FP_W-1:0] tree_left_data,
    output wire [`MW_FP_W-1:0] tree_right_data
);
  localparam FP_W = `MW_FP_W;
  localparam CNT_W = POOL_W + 1;

  genvar p;

  reg [DEPTH-1:0] used_reg;
  reg [CNT_W-1:0] count_reg;
  reg [ FP_W-1:0] value_reg [0:DEPTH-1];

  // Pick the lowest free entry with a leading-zero count of the reversed map
  localparam FREE_LOG = $clog2(DEPTH);
  localparam FREE_PAD = (1 << FREE_LOG) - DEPTH;

  wire [(1<<FREE_LOG)-1:0] free_reversed;
  // The all-used flag is not needed because the pool count keeps an entry free
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       FREE_LOG:0] free_count;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (p = 0; p < DEPTH; p = p + 1) begin : g_free
      assign free_reversed[(1<<FREE_LOG)-1-p] = ~used_reg[p];
    end
    if (FREE_PAD > 0) begin : g_free_pad
      assign free_reversed[FREE_PAD-1:0] = {FREE_PAD{1'b0}};
    end
  endgenerate

  mw_fp_lzc #(
      .WIDTH_LOG(FREE_LOG)
  ) u_free_lzc (
      .value(free_reversed),
      .count(free_count)
  );

  assign free_entry = free_count[POOL_W-1:0];
  assign count = count_reg;

  // Release the right operand of every tree add, and the left one of the last add of a
  // row, whose result goes to the reorder buffer
  wire release_left;

  assign release_left = tree_read & tree_read_final;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      used_reg  <= {DEPTH{1'b0}};
      count_reg <= {CNT_W{1'b0}};
    end else begin
      if (tree_read) begin
        used_reg[tree_right_entry] <= 1'b0;
      end
      if (release_left) begin
        used_reg[tree_left_entry] <= 1'b0;
      end
      if (store) begin
        used_reg[free_entry] <= 1'b1;
      end
      count_reg <= count_reg + {{(CNT_W - 1) {1'b0}}, store} -
          {{(CNT_W - 1) {1'b0}}, tree_read} - {{(CNT_W - 1) {1'b0}}, release_left};
    end
  end

  // Write the entries
  generate
    for (p = 0; p < DEPTH; p = p + 1) begin : g_entry
      wire product_load;
      wire fold_load;
      wire tree_load;

      assign product_load = store && (free_entry == p);
      assign fold_load = fold_write && (fold_write_entry == p);
      assign tree_load = tree_write && (tree_write_entry == p);

      always @(posedge clk) begin
        if (product_load) begin
          value_reg[p] <= store_data;
        end else if (fold_load) begin
          value_reg[p] <= fold_write_data;
        end else if (tree_load) begin
          value_reg[p] <= tree_write_data;
        end
      end
    end
  endgenerate

  // Read ports
  assign fold_read_data  = value_reg[fold_read_entry];
  assign tree_left_data  = value_reg[tree_left_entry];
  assign tree_right_data = value_reg[tree_right_entry];

endmodule
