// =============================================================================
// bgw_march.sv
// Microcoded March engine, one operation per cycle
// =============================================================================

`include "bgw_assert.svh"

module bgw_march
  import bgw_pkg::*;
(
  input  logic                     clk_i,
  input  logic                     rst_ni,

  // Program
  input  bgw_elem_t [NumElems-1:0] prog_i,
  input  logic [ElemIdxW-1:0]      last_elem_i,
  input  logic [NumBgs-1:0]        bg_mask_i,

  // Session control
  input  logic                     start_valid_i,
  output logic                     start_ready_o,
  input  logic [GroupW-1:0]        start_group_i,
  input  logic                     abort_i,

  // Test request
  output bgw_test_req_t            req_o,
  output logic                     busy_o
);

endmodule
