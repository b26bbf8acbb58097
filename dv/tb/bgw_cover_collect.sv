// =============================================================================
// bgw_cover_collect.sv
// Test plan cover points of collection
// =============================================================================

`include "bgw_assert.svh"

module bgw_cover_collect
  import bgw_pkg::*;
(
  input logic          clk_i,
  input logic          rst_ni,
  input logic          release_i,
  input bgw_bank_hdr_t hdr_i,
  input logic          eos_abort_i,
  input logic          absorb_i
);

  logic overflow;

  assign overflow = hdr_i.parent_overflow || hdr_i.child_overflow || hdr_i.must_overflow;

  // ---------------------------------------------------------------------------
  // Outcome of each bank handed to analysis
  // ---------------------------------------------------------------------------
  `BGW_COVER(c_collect_no_fault, release_i && !hdr_i.any_fault && !overflow, clk_i, rst_ni)
  `BGW_COVER(c_collect_stored, release_i && hdr_i.any_fault && !overflow, clk_i, rst_ni)
  `BGW_COVER(c_collect_parent_overflow, release_i && hdr_i.parent_overflow, clk_i, rst_ni)
  `BGW_COVER(c_collect_child_overflow, release_i && hdr_i.child_overflow, clk_i, rst_ni)
  `BGW_COVER(c_collect_must_overflow, release_i && hdr_i.must_overflow, clk_i, rst_ni)
  `BGW_COVER(c_collect_abort_discard, eos_abort_i, clk_i, rst_ni)

  // A must-repair commit that frees stored children
  `BGW_COVER(c_collect_absorb, absorb_i, clk_i, rst_ni)

endmodule

bind bgw_collect bgw_cover_collect u_cover_collect (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .release_i   (bank_valid_o && bank_release_i),
  .hdr_i       (bank_hdr_o),
  .eos_abort_i (eos_abort_o),
  .absorb_i    (apply && (|(d_child_free & child_valid_q[open_idx])))
);
