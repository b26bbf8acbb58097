// =============================================================================
// bgw_rst_sync_edge.sv
// Reset synchronizer wrapper, assert and release at clock edges
// =============================================================================

module bgw_rst_sync_edge (
  input  logic clk_i,
  input  logic rst_ni,
  output logic rst_no
);

  // Both edges of the reset pass two flops of clk_i, so the output asserts
  // and releases only just after a rising edge of clk_i: at the second edge
  // after the pin changes, or the third when the change meets the first
  // edge's setup window. The release comes at the same edge as that of
  // bgw_rst_sync. The clock must run for the reset to assert, and the flops
  // have no reset of their own, because they are the reset.
  logic meta_q;
  logic sync_q;

  always_ff @(posedge clk_i) begin
    meta_q <= rst_ni;
    sync_q <= meta_q;
  end

  assign rst_no = sync_q;

endmodule
