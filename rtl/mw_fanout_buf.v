// Mweru-SpMV fanout buffer

module mw_fanout_buf (
    input  wire a,
    output wire y
);

  // Place a strong buffer in the ASAP7 flow. Hierarchical synthesis maps each
  // module on its own and never buffers a net across a module boundary, so a
  // broadcast such as abort would reach every unit from one driver.
`ifdef MW_ASAP7_CELLS
  BUFx12f_ASAP7_75t_R u_buf (
      .A(a),
      .Y(y)
  );
`else
  assign y = a;
`endif

endmodule
