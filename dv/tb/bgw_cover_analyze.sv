// =============================================================================
// bgw_cover_analyze.sv
// Test plan cover points of analysis
// =============================================================================

`include "bgw_assert.svh"

module bgw_cover_analyze
  import bgw_pkg::*;
(
  input logic        clk_i,
  input logic        rst_ni,
  input logic        take_i,
  input bgw_result_t result_i
);

  // Each analysis outcome taken by the repair unit
  `BGW_COVER(c_result_no_fault, take_i && result_i.status == ResNoFault, clk_i, rst_ni)
  `BGW_COVER(c_result_repaired, take_i && result_i.status == ResRepaired, clk_i, rst_ni)
  `BGW_COVER(c_result_irr_parent, take_i && result_i.status == ResIrrParent, clk_i, rst_ni)
  `BGW_COVER(c_result_irr_child, take_i && result_i.status == ResIrrChild, clk_i, rst_ni)
  `BGW_COVER(c_result_irr_must, take_i && result_i.status == ResIrrMust, clk_i, rst_ni)
  `BGW_COVER(c_result_irr_search, take_i && result_i.status == ResIrrSearch, clk_i, rst_ni)

endmodule

bind bgw_analyze bgw_cover_analyze u_cover_analyze (
  .clk_i    (clk_i),
  .rst_ni   (rst_ni),
  .take_i   (result_valid_o && result_ready_i),
  .result_i (result_o)
);
