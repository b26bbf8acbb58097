// =============================================================================
// bgw_collar.sv
// Per-macro test mux, compare and fail reduction
// =============================================================================

`include "bgw_assert.svh"

module bgw_collar
  import bgw_pkg::*;
#(
  parameter int unsigned  Group      = 0,
  parameter int unsigned  Words      = DataWords,
  parameter int unsigned  Bits       = DataBits,
  parameter int unsigned  Depth      = 1,
  parameter int unsigned  ReadLat    = 1,
  parameter int unsigned  ReadLatMax = 1,
  localparam int unsigned MemAddrW   = $clog2(Words)
) (
  input  logic                clk_i,
  input  logic                rst_ni,

  // Test path
  input  bgw_test_req_t       test_req_i,
  output bgw_fail_t           fail_o,

  // Functional side
  input  logic                func_ce_i,
  input  logic                func_we_i,
  input  logic [MemAddrW-1:0] func_addr_i,
  input  logic [Bits-1:0]     func_wdata_i,
  output logic [Bits-1:0]     func_rdata_o,
  output logic                func_hold_o,

  // Macro side
  output logic                mem_ce_o,
  output logic                mem_we_o,
  output logic [MemAddrW-1:0] mem_addr_o,
  output logic [Bits-1:0]     mem_wdata_o,
  input  logic [Bits-1:0]     mem_rdata_i
);

endmodule
