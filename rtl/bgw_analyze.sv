// =============================================================================
// bgw_analyze.sv
// Spare allocation by line-fail-count branch and bound
// =============================================================================

`include "bgw_assert.svh"

module bgw_analyze
  import bgw_pkg::*;
#(
  parameter int unsigned  Rs  = SpareRows,
  parameter int unsigned  Cs  = SpareIos,
  localparam int unsigned Np  = Rs + Cs,
  localparam int unsigned Nc  = Rs * (Cs - 1) + Cs * (Rs - 1)
) (
  input  logic          clk_i,
  input  logic          rst_ni,

  // Frozen bank from collection
  input  logic          bank_valid_i,
  input  bgw_bank_hdr_t bank_hdr_i,
  input  bgw_parent_t   bank_parent_i [Np],
  input  bgw_child_t    bank_child_i  [Nc],
  output logic          bank_release_o,

  // Result, held until taken
  output logic          result_valid_o,
  output bgw_result_t   result_o,
  input  logic          result_ready_i
);

endmodule
