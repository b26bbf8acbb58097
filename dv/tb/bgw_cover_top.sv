// =============================================================================
// bgw_cover_top.sv
// Test plan cover points of resets and outcomes
// =============================================================================

`include "bgw_assert.svh"

module bgw_cover_top
  import bgw_pkg::*;
(
  input logic         clk_i,
  input logic         tck_i,
  input logic         rst_ni,
  input logic         trst_ni,
  input logic         rst_core_ni,
  input logic         rst_tck_ni,
  input logic         tms_i,
  input logic         apb_setup_i,
  input logic         march_busy_i,
  input logic         tap_pending_i,
  input logic         tap_core_req_i,
  input logic         fuse_pg_req_i,
  input logic         rep_shift_i,
  input logic         abort_cmd_i
);

  // ---------------------------------------------------------------------------
  // Traffic seen in the cycle before
  // ---------------------------------------------------------------------------
  // These registers have no reset, because they must still hold the traffic
  // of the last cycle before a reset when the reset pin is already low.
  logic session_q;
  logic tap_pending_q;
  logic fuse_pg_q;
  logic shift_q;
  logic tap_core_req_q;
  logic rst_core_q;
  logic rst_tck_q;

  always_ff @(posedge clk_i) begin
    session_q      <= march_busy_i;
    tap_pending_q  <= tap_pending_i;
    fuse_pg_q      <= fuse_pg_req_i;
    shift_q        <= rep_shift_i;
    tap_core_req_q <= tap_core_req_i;
    rst_core_q     <= rst_core_ni;
  end

  always_ff @(posedge tck_i) begin
    rst_tck_q <= rst_tck_ni;
  end

  // ---------------------------------------------------------------------------
  // Core reset alone in mid-traffic
  // ---------------------------------------------------------------------------
  `BGW_COVER(c_core_reset_in_session, !rst_ni && trst_ni && session_q, clk_i, 1'b1)
  `BGW_COVER(c_core_reset_tap_pending, !rst_ni && trst_ni && tap_pending_q, clk_i, 1'b1)
  `BGW_COVER(c_core_reset_fuse_program, !rst_ni && trst_ni && fuse_pg_q, clk_i, 1'b1)
  `BGW_COVER(c_core_reset_chain_shift, !rst_ni && trst_ni && shift_q, clk_i, 1'b1)

  // ---------------------------------------------------------------------------
  // TAP reset alone with an access handed to the core
  // ---------------------------------------------------------------------------
  `BGW_COVER(c_tap_reset_core_access, !trst_ni && rst_ni && tap_core_req_q, clk_i, 1'b1)

  // ---------------------------------------------------------------------------
  // Access in the first cycle after each reset
  // ---------------------------------------------------------------------------
  `BGW_COVER(c_apb_after_core_reset, rst_core_ni && !rst_core_q && apb_setup_i, clk_i, 1'b1)
  `BGW_COVER(c_tap_after_tap_reset, rst_tck_ni && !rst_tck_q && !tms_i, tck_i, 1'b1)

  // Outcome recorded for an aborted group
  `BGW_COVER(c_outcome_aborted, abort_cmd_i, clk_i, rst_core_ni)

endmodule

bind bgw_top bgw_cover_top u_cover_top (
  .clk_i          (clk_i),
  .tck_i          (tck_i),
  .rst_ni         (rst_ni),
  .trst_ni        (trst_ni),
  .rst_core_ni    (rst_core_n),
  .rst_tck_ni     (rst_tck_n),
  .tms_i          (tms_i),
  .apb_setup_i    (psel_i && !penable_i),
  .march_busy_i   (march_busy),
  .tap_pending_i  (u_tap.pending_q),
  .tap_core_req_i (tap_req.valid),
  .fuse_pg_req_i  (fuse_pg_req_o),
  .rep_shift_i    (|rep_shift_o),
  .abort_cmd_i    (rep_cmd_valid && rep_cmd_ready && rep_cmd == bgw_pkg::RepCmdAbort)
);
