// =============================================================================
// bgw_cover_fuse_prog.sv
// Test plan cover points of fuse programming
// =============================================================================

`include "bgw_assert.svh"

module bgw_cover_fuse_prog (
  input logic clk_i,
  input logic rst_ni,
  input logic written_i,
  input logic row_i,
  input logic straddle_i,
  input logic blown_i,
  input logic retry_i,
  input logic full_i
);

  // ---------------------------------------------------------------------------
  // Entry kinds written to the store
  // ---------------------------------------------------------------------------
  `BGW_COVER(c_prog_row, written_i && row_i, clk_i, rst_ni)
  `BGW_COVER(c_prog_io, written_i && !row_i, clk_i, rst_ni)
  `BGW_COVER(c_prog_straddle, written_i && straddle_i, clk_i, rst_ni)
  `BGW_COVER(c_prog_blown_retry, blown_i && !retry_i, clk_i, rst_ni)
  `BGW_COVER(c_prog_blown_verify_error, blown_i && retry_i, clk_i, rst_ni)
  `BGW_COVER(c_prog_full, full_i, clk_i, rst_ni)

endmodule

bind bgw_fuse_prog bgw_cover_fuse_prog u_cover_fuse_prog (
  .clk_i      (clk_i),
  .rst_ni     (rst_ni),
  .written_i  (state_q == StJudge && phase_q == PhKind && !mismatch_q),
  .row_i      (row_slot),
  .straddle_i (straddle_q),
  .blown_i    (state_q == StBlown),
  .retry_i    (retry_q),
  .full_i     (state_q == StBuild && index_q >= FuseEntryIdxW'(FuseEntries))
);
