// =============================================================================
// bgw_warm_sync.sv
// Reset synchronizer wrapper, assert and release on the clock
// =============================================================================

`include "bgw_assert.svh"

module bgw_warm_sync (
  input  logic clk_i,
  input  logic rst_ni,
  input  logic warm_ni,
  output logic warm_no,
  output logic enter_o
);

  logic meta_q;
  logic sync_q;

  // rst_ni clears the chain at once; warm_ni is sampled like data, so the
  // output both falls and rises at clock edges
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= 1'b0;
      sync_q <= 1'b0;
    end else begin
      meta_q <= warm_ni;
      sync_q <= meta_q;
    end
  end

  assign warm_no = sync_q;

  // High in the cycle before the edge at which the warm reset is asserted
  assign enter_o = sync_q && !meta_q;

  `BGW_ASSERT(a_enter_then_reset, enter_o |=> !warm_no, clk_i, rst_ni)

endmodule
