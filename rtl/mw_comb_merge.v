// Combiner merge adder

`include "mw_defs.vh"

module mw_comb_merge #(
    parameter CTX_W = 6
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                flush,
    input  wire                prec,
    input  wire                issue,
    input  wire [   CTX_W-1:0] issue_ctx,
    input  wire [`MW_FP_W-1:0] sum,
    input  wire [`MW_FP_W-1:0] value,
    output wire                done,
    output wire [   CTX_W-1:0] done_ctx,
    output wire [`MW_FP_W-1:0] result
);
  localparam ADD_LAT = `MW_FP_ADD_LAT;

  wire                     out_valid;
  reg  [      ADD_LAT-1:0] tag_valid_reg;
  reg  [ADD_LAT*CTX_W-1:0] tag_ctx_reg;
  wire [      ADD_LAT-1:0] tag_load;

  mw_fp_add u_add (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue),
      .prec     (prec),
      .a        (sum),
      .b        (value),
      .out_valid(out_valid),
      .out_data (result)
  );

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      tag_valid_reg <= {ADD_LAT{1'b0}};
    end else begin
      tag_valid_reg <= {tag_valid_reg[ADD_LAT-2:0], issue};
    end
  end

  // Move each tag stage only when it carries a merge
  assign tag_load = {tag_valid_reg[ADD_LAT-2:0], issue};

  always @(posedge clk) begin : p_tag
    integer stage;
    if (tag_load[0]) begin
      tag_ctx_reg[0+:CTX_W] <= issue_ctx;
    end
    for (stage = 1; stage < ADD_LAT; stage = stage + 1) begin
      if (tag_load[stage]) begin
        tag_ctx_reg[stage*CTX_W+:CTX_W] <= tag_ctx_reg[(stage-1)*CTX_W+:CTX_W];
      end
    end
  end

  assign done = out_valid & tag_valid_reg[ADD_LAT-1];
  assign done_ctx = tag_ctx_reg[(ADD_LAT-1)*CTX_W+:CTX_W];

endmodule
