// =============================================================================
// tb_march_unit.sv
// March engine with flat ports for unit tests
// =============================================================================

module tb_march_unit
  import bgw_pkg::*;
#(
    localparam int unsigned ElemW = $bits(bgw_elem_t),
    localparam int unsigned ReqW  = $bits(bgw_test_req_t)
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic [NumElems*ElemW-1:0] prog_i,
    input  logic [      ElemIdxW-1:0] last_elem_i,
    input  logic [        NumBgs-1:0] bg_mask_i,
    input  logic                      start_valid_i,
    output logic                      start_ready_o,
    input  logic [        GroupW-1:0] start_group_i,
    input  logic                      abort_i,
    output logic [          ReqW-1:0] req_o,
    output logic                      busy_o
);

  bgw_elem_t     [NumElems-1:0] prog;
  bgw_test_req_t                req;

  assign prog  = prog_i;
  assign req_o = req;

  bgw_march u_march (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .prog_i       (prog),
      .last_elem_i  (last_elem_i),
      .bg_mask_i    (bg_mask_i),
      .start_valid_i(start_valid_i),
      .start_ready_o(start_ready_o),
      .start_group_i(start_group_i),
      .abort_i      (abort_i),
      .req_o        (req),
      .busy_o       (busy_o)
  );

endmodule
