// =============================================================================
// bgw_clk_gate_asap7.sv
// Clock gate wrapper bound to the ASAP7 gating cell
// =============================================================================

// Synthesis reads this file in place of rtl/bgw_clk_gate.sv. The cell latches
// its enable while the clock is low, as the wrapper's model does.
module bgw_clk_gate (
    input  logic clk_i,
    input  logic en_i,
    output logic clk_o
);

  ICGx1_ASAP7_75t_R u_cell (
      .CLK (clk_i),
      .ENA (en_i),
      .SE  (1'b0),
      .GCLK(clk_o)
  );

endmodule
