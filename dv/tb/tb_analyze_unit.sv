// =============================================================================
// tb_analyze_unit.sv
// Analyzer wrapper with flat ports for cocotb
// =============================================================================

module tb_analyze_unit
  import bgw_pkg::*;
#(
    parameter  int unsigned Rs        = SpareRows,
    parameter  int unsigned Cs        = SpareIos,
    parameter  int unsigned SearchCap = 0,
    localparam int unsigned Np        = Rs + Cs,
    localparam int unsigned Nc        = Rs * (Cs - 1) + Cs * (Rs - 1),
    localparam int unsigned HdrW      = $bits(bgw_bank_hdr_t),
    localparam int unsigned ParentW   = $bits(bgw_parent_t),
    localparam int unsigned ChildW    = $bits(bgw_child_t),
    localparam int unsigned ResultW   = $bits(bgw_result_t)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            bank_valid_i,
    input  logic [   HdrW-1:0]              bank_hdr_i,
    input  logic [     Np-1:0][ParentW-1:0] bank_parent_i,
    input  logic [     Nc-1:0][ ChildW-1:0] bank_child_i,
    output logic                            bank_release_o,
    output logic                            result_valid_o,
    output logic [ResultW-1:0]              result_o,
    input  logic                            result_ready_i
);

  bgw_parent_t parent[Np];
  bgw_child_t  child [Nc];

  for (genvar p = 0; p < Np; p++) begin : g_parent
    assign parent[p] = bgw_parent_t'(bank_parent_i[p]);
  end

  for (genvar c = 0; c < Nc; c++) begin : g_child
    assign child[c] = bgw_child_t'(bank_child_i[c]);
  end

  // A search cap of 0 builds the product's cap
  if (SearchCap == 0) begin : g_product_cap
    bgw_analyze #(
        .Rs(Rs),
        .Cs(Cs)
    ) u_analyze (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .bank_valid_i  (bank_valid_i),
        .bank_hdr_i    (bgw_bank_hdr_t'(bank_hdr_i)),
        .bank_parent_i (parent),
        .bank_child_i  (child),
        .bank_release_o(bank_release_o),
        .result_valid_o(result_valid_o),
        .result_o      (result_o),
        .result_ready_i(result_ready_i)
    );
  end else begin : g_test_cap
    bgw_analyze #(
        .Rs       (Rs),
        .Cs       (Cs),
        .SearchCap(SearchCap)
    ) u_analyze (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .bank_valid_i  (bank_valid_i),
        .bank_hdr_i    (bgw_bank_hdr_t'(bank_hdr_i)),
        .bank_parent_i (parent),
        .bank_child_i  (child),
        .bank_release_o(bank_release_o),
        .result_valid_o(result_valid_o),
        .result_o      (result_o),
        .result_ready_i(result_ready_i)
    );
  end

endmodule
