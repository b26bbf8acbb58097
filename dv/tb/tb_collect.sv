// =============================================================================
// tb_collect.sv
// Collection unit wrapper with flat ports for cocotb
// =============================================================================

module tb_collect
  import bgw_pkg::*;
#(
  parameter int unsigned  Rs      = SpareRows,
  parameter int unsigned  Cs      = SpareIos,
  localparam int unsigned Np      = Rs + Cs,
  localparam int unsigned Nc      = Rs * (Cs - 1) + Cs * (Rs - 1),
  localparam int unsigned FailW   = $bits(bgw_fail_t),
  localparam int unsigned SparesW = $bits(bgw_spares_t),
  localparam int unsigned HdrW    = $bits(bgw_bank_hdr_t),
  localparam int unsigned ParentW = $bits(bgw_parent_t),
  localparam int unsigned ChildW  = $bits(bgw_child_t)
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  logic [FailW-1:0]           fail_i,
  input  logic                       spares_valid_i,
  input  logic [SparesW-1:0]         spares_i,
  output logic                       idle_free_o,
  output logic                       eos_o,
  output logic                       eos_abort_o,
  output logic                       bank_valid_o,
  output logic [HdrW-1:0]            bank_hdr_o,
  output logic [Np-1:0][ParentW-1:0] bank_parent_o,
  output logic [Nc-1:0][ChildW-1:0]  bank_child_o,
  input  logic                       bank_release_i
);

  bgw_bank_hdr_t hdr;
  bgw_parent_t   parent [Np];
  bgw_child_t    child  [Nc];

  bgw_collect #(
    .Rs (Rs),
    .Cs (Cs)
  ) u_collect (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .fail_i         (bgw_fail_t'(fail_i)),
    .spares_valid_i (spares_valid_i),
    .spares_i       (bgw_spares_t'(spares_i)),
    .idle_free_o    (idle_free_o),
    .eos_o          (eos_o),
    .eos_abort_o    (eos_abort_o),
    .bank_valid_o   (bank_valid_o),
    .bank_hdr_o     (hdr),
    .bank_parent_o  (parent),
    .bank_child_o   (child),
    .bank_release_i (bank_release_i)
  );

  assign bank_hdr_o = hdr;

  for (genvar p = 0; p < Np; p++) begin : g_parent
    assign bank_parent_o[p] = parent[p];
  end

  for (genvar c = 0; c < Nc; c++) begin : g_child
    assign bank_child_o[c] = child[c];
  end

endmodule
