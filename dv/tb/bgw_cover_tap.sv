// =============================================================================
// bgw_cover_tap.sv
// Test plan cover points of the TAP
// =============================================================================

`include "bgw_assert.svh"

module bgw_cover_tap (
  input logic       tck_i,
  input logic       trst_ni,
  input logic       capture_dr_i,
  input logic [3:0] ir_i,
  input logic       issue_i,
  input logic       tlr_i,
  input logic       pending_i
);

  // ---------------------------------------------------------------------------
  // Each instruction with its data register captured
  // ---------------------------------------------------------------------------
  `BGW_COVER(c_tap_idcode, capture_dr_i && ir_i == 4'b0001, tck_i, trst_ni)
  `BGW_COVER(c_tap_reg_access, capture_dr_i && ir_i == 4'b1000, tck_i, trst_ni)
  `BGW_COVER(c_tap_status, capture_dr_i && ir_i == 4'b1001, tck_i, trst_ni)
  `BGW_COVER(c_tap_bypass, capture_dr_i && ir_i == 4'b1111, tck_i, trst_ni)
  `BGW_COVER(c_tap_other_code,
             capture_dr_i && !(ir_i inside {4'b0001, 4'b1000, 4'b1001, 4'b1111}), tck_i,
             trst_ni)

  // ---------------------------------------------------------------------------
  // Accesses
  // ---------------------------------------------------------------------------
  `BGW_COVER(c_tap_access_issued, issue_i, tck_i, trst_ni)
  `BGW_COVER(c_tap_logic_reset_pending, tlr_i && pending_i, tck_i, trst_ni)

endmodule

bind bgw_tap bgw_cover_tap u_cover_tap (
  .tck_i        (tck_i),
  .trst_ni      (trst_ni),
  .capture_dr_i (state_q == CaptureDr),
  .ir_i         (ir_q),
  .issue_i      (issue),
  .tlr_i        (state_q == TestLogicReset),
  .pending_i    (pending_q)
);
