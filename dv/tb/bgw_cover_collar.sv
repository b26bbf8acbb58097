// =============================================================================
// bgw_cover_collar.sv
// Test plan cover points of the collar
// =============================================================================

`include "bgw_assert.svh"

module bgw_cover_collar
  import bgw_pkg::*;
#(
  parameter int unsigned Depth = 1
) (
  input logic      clk_i,
  input logic      rst_ni,
  input bgw_fail_t fail_i
);

  // A marker returned through the collar at each slice depth
  `BGW_COVER(c_marker_depth_1, Depth == 1 && fail_i.eos, clk_i, rst_ni)
  `BGW_COVER(c_marker_depth_2, Depth == 2 && fail_i.eos, clk_i, rst_ni)
  `BGW_COVER(c_marker_depth_3, Depth == 3 && fail_i.eos, clk_i, rst_ni)

endmodule

bind bgw_collar bgw_cover_collar #(
  .Depth (Depth)
) u_cover_collar (
  .clk_i  (clk_i),
  .rst_ni (rst_ni),
  .fail_i (fail_o)
);
