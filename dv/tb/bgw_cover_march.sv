// =============================================================================
// bgw_cover_march.sv
// Test plan cover points of the March engine
// =============================================================================

`include "bgw_assert.svh"

module bgw_cover_march
  import bgw_pkg::*;
(
  input logic       clk_i,
  input logic       rst_ni,
  input logic       issue_i,
  input bgw_order_e order_i,
  input bgw_dir_e   dir_i,
  input bgw_bg_e    bg_i
);

  // ---------------------------------------------------------------------------
  // Element order and direction of every issued operation
  // ---------------------------------------------------------------------------
  covergroup cg_element @(posedge clk_i);
    cp_order: coverpoint order_i iff (rst_ni && issue_i) {
      bins row_fast   = {OrderRowFast};
      bins col_fast   = {OrderColFast};
      bins complement = {OrderComplement};
      bins reserved   = {OrderReserved};
    }
    cp_dir: coverpoint dir_i iff (rst_ni && issue_i) {
      bins up   = {DirUp};
      bins down = {DirDown};
    }
    x_order_dir: cross cp_order, cp_dir;
  endgroup

  cg_element element_cov = new();

  // ---------------------------------------------------------------------------
  // Backgrounds
  // ---------------------------------------------------------------------------
  `BGW_COVER(c_bg_solid, issue_i && bg_i == BgSolid, clk_i, rst_ni)
  `BGW_COVER(c_bg_checker, issue_i && bg_i == BgChecker, clk_i, rst_ni)
  `BGW_COVER(c_bg_row_stripe, issue_i && bg_i == BgRowStripe, clk_i, rst_ni)
  `BGW_COVER(c_bg_col_stripe, issue_i && bg_i == BgColStripe, clk_i, rst_ni)

endmodule

bind bgw_march bgw_cover_march u_cover_march (
  .clk_i   (clk_i),
  .rst_ni  (rst_ni),
  .issue_i (cur_valid && !abort_take && !cur.empty),
  .order_i (cur.elem.order),
  .dir_i   (cur.elem.dir),
  .bg_i    (bgw_bg_e'(cur.bg))
);
