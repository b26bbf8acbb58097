// =============================================================================
// bgw_tap.sv
// IEEE 1149.1 TAP with register access to the core
// =============================================================================

`include "bgw_assert.svh"

module bgw_tap
  import bgw_pkg::*;
#(
  parameter logic [31:0] IdCode = 32'h0000_0001
) (
  // Test clock domain
  input  logic                  tck_i,
  input  logic                  trst_ni,
  input  logic                  tms_i,
  input  logic                  tdi_i,
  output logic                  tdo_o,
  output logic                  tdo_en_o,

  // Core clock domain
  input  logic                  clk_i,
  input  logic                  rst_ni,
  output bgw_reg_req_t          reg_req_o,
  input  bgw_reg_rsp_t          reg_rsp_i,
  input  logic [TapStatusW-1:0] status_i
);

endmodule
