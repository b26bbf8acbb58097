// =============================================================================
// bgw_collect.sv
// Fault collection into double-buffered parent and child CAMs
// =============================================================================

`include "bgw_assert.svh"

module bgw_collect
  import bgw_pkg::*;
#(
  parameter int unsigned  Rs  = SpareRows,
  parameter int unsigned  Cs  = SpareIos,
  localparam int unsigned Np  = Rs + Cs,
  localparam int unsigned Nc  = Rs * (Cs - 1) + Cs * (Rs - 1)
) (
  input  logic          clk_i,
  input  logic          rst_ni,

  // Fail report of this slot
  input  bgw_fail_t     fail_i,

  // Free spares of the next session, written into the idle bank
  input  logic          spares_valid_i,
  input  bgw_spares_t   spares_i,
  output logic          idle_free_o,

  // Session end
  output logic          eos_o,
  output logic          eos_abort_o,

  // Frozen bank towards the analyzer
  output logic          bank_valid_o,
  output bgw_bank_hdr_t bank_hdr_o,
  output bgw_parent_t   bank_parent_o [Np],
  output bgw_child_t    bank_child_o  [Nc],
  input  logic          bank_release_i
);

endmodule
