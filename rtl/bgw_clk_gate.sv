// =============================================================================
// bgw_clk_gate.sv
// Latch-based clock gate wrapper
// =============================================================================

module bgw_clk_gate (
  input  logic clk_i,
  input  logic en_i,
  output logic clk_o
);

  // The enable passes while the clock is low, so a change of en_i during a
  // high phase never shortens the pulse in progress. Synthesis maps this
  // module to the library's integrated clock-gating cell.
  logic en_latch;

  always_latch begin
    if (!clk_i) begin
      en_latch = en_i;
    end
  end

  assign clk_o = clk_i & en_latch;

endmodule
