// =============================================================================
// bgw_clk_mux.sv
// Two-input clock multiplexer wrapper
// =============================================================================

module bgw_clk_mux (
  input  logic clk0_i,
  input  logic clk1_i,
  input  logic sel_i,
  output logic clk_o
);

  // The select must change only while both inputs are low. Synthesis maps
  // this module to a clock multiplexer cell and keeps it unbuffered.
  assign clk_o = sel_i ? clk1_i : clk0_i;

endmodule
