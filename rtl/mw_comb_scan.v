// Prefix population count

module mw_comb_scan #(
    parameter WIDTH   = 16,
    parameter COUNT_W = 5
) (
    input  wire [        WIDTH-1:0] bits,
    output wire [WIDTH*COUNT_W-1:0] count
);
  localparam LEVELS = (WIDTH > 1) ? $clog2(WIDTH) : 1;

  genvar level;
  genvar bit_index;

  // Partial sums, each level doubling the span
  wire [WIDTH*COUNT_W-1:0] stage[0:LEVELS];

  generate
    for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin : g_load
      assign stage[0][bit_index*COUNT_W+:COUNT_W] = {{(COUNT_W - 1) {1'b0}}, bits[bit_index]};
    end

    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin : g_bit
        if (bit_index >= (1 << level)) begin : g_add
          assign stage[level+1][bit_index*COUNT_W+:COUNT_W] =
              stage[level][bit_index*COUNT_W+:COUNT_W] +
              stage[level][(bit_index-(1<<level))*COUNT_W+:COUNT_W];
        end else begin : g_pass
          assign stage[level+1][bit_index*COUNT_W+:COUNT_W] =
              stage[level][bit_index*COUNT_W+:COUNT_W];
        end
      end
    end
  endgenerate

  assign count = stage[LEVELS];

endmodule
