// Mweru-SpMV reset gate

module mw_reset_gate #(
    parameter integer WIDTH = 1
) (
    input  wire             rst_n,
    input  wire [WIDTH-1:0] d,
    output wire [WIDTH-1:0] q
);

  // Clear each bit with an AND cell of its own in the ASAP7 flow. Synthesis
  // can otherwise fold the reset into next-state logic in which the old value
  // meets its own inverse, and a gate-level run then keeps an unknown flop
  // unknown through reset although every power-up value gives zero.
`ifdef MW_ASAP7_CELLS
  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin : g_bit
      AND2x2_ASAP7_75t_R u_and (
          .A(d[bit_index]),
          .B(rst_n),
          .Y(q[bit_index])
      );
    end
  endgenerate
`else
  assign q = d & {WIDTH{rst_n}};
`endif

endmodule
