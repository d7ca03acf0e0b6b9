// Leading-zero counter

module mw_fp_lzc #(
    parameter WIDTH_LOG = 6
) (
    input  wire [(1<<WIDTH_LOG)-1:0] value,
    output wire [       WIDTH_LOG:0] count
);
  localparam WIDTH = 1 << WIDTH_LOG;

  genvar level;
  genvar node;
  generate
    // Node n of a level covers 2^level bits, and its count is WIDTH_LOG bits wide
    for (level = 0; level <= WIDTH_LOG; level = level + 1) begin : g_level
      localparam NODES = WIDTH >> level;
      wire [          NODES-1:0] zero;
      wire [NODES*WIDTH_LOG-1:0] lead;

      if (level == 0) begin : g_leaf
        assign zero = ~value;
        assign lead = {(NODES * WIDTH_LOG) {1'b0}};
      end else begin : g_node
        for (node = 0; node < NODES; node = node + 1) begin : g_merge
          wire                 hi_zero;
          wire [WIDTH_LOG-1:0] hi_lead;
          wire [WIDTH_LOG-1:0] lo_lead;
          assign hi_zero = g_level[level-1].zero[2*node+1];
          assign hi_lead = g_level[level-1].lead[(2*node+1)*WIDTH_LOG+:WIDTH_LOG];
          assign lo_lead = g_level[level-1].lead[(2*node)*WIDTH_LOG+:WIDTH_LOG];
          assign zero[node] = hi_zero & g_level[level-1].zero[2*node];
          assign lead[node*WIDTH_LOG+:WIDTH_LOG] =
              hi_zero ? (lo_lead | (1 << (level - 1))) : hi_lead;
        end
      end
    end
  endgenerate

  assign count = g_level[WIDTH_LOG].zero[0] ? WIDTH[WIDTH_LOG:0] :
      {1'b0, g_level[WIDTH_LOG].lead[WIDTH_LOG-1:0]};

endmodule
