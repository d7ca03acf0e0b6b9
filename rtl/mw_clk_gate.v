// Mweru-SpMV integrated clock gate: gclk = clk while en or test_en was high
// at the last low phase of clk.
//
// Choice: with MW_ASAP7_CELLS defined (the ASAP7 synthesis flow) the gate is
// the platform's ICGx1_ASAP7_75t_R cell, so synthesis sees a library cell
// with its clock-gating timing checks and no latch is inferred anywhere in the
// design. Without it (simulation, lint, elaboration) the gate is the
// behavioural latch below, the only latch of the design; its output net is
// g_lat.en_lat of module mw_clk_gate (Yosys: one $dlatch with Q
// g_lat.en_lat), so an elaboration check can recognise it by that name and
// flag any other latch as unintended.

module mw_clk_gate (
    input  wire clk,
    input  wire en,
    input  wire test_en,
    output wire gclk
);

`ifdef MW_ASAP7_CELLS
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (en),
      .SE  (test_en),
      .GCLK(gclk)
  );
`else
  generate
    if (1) begin : g_lat
      reg en_lat;
      // Transparent while clk is low, so en_lat is stable while clk is high.
      /* verilator lint_off LATCH */
      always @(*) begin : p_lat
        if (!clk) en_lat = en || test_en;
      end
      /* verilator lint_on LATCH */
      assign gclk = clk && en_lat;
    end
  endgenerate
`endif

endmodule
