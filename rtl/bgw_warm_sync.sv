// =============================================================================
// bgw_warm_sync.sv
// Warm reset synchronizer with its entry strobe
// =============================================================================

`include "bgw_assert.svh"

module bgw_warm_sync (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic warm_ni,
    output logic warm_no,
    output logic enter_o
);

  logic warm_sync;
  logic armed_q;
  logic warm_d;
  logic warm_q;

  // Two stages without a reset, so that they already hold warm_ni when rst_ni
  // is released. Reset stages would hold warm_no low to the third edge after
  // rst_ni rises, one edge past the power-on release.
  bgw_sync #(
      .Width   (1),
      .ResetVal(1'b0),
      .HasReset(1'b0)
  ) u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (warm_ni),
      .q_o   (warm_sync)
  );

  // Third stage, held for one edge after rst_ni by armed_q
  assign warm_d = warm_sync && armed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
      warm_q  <= 1'b0;
    end else begin
      armed_q <= 1'b1;
      warm_q  <= warm_d;
    end
  end

  assign warm_no = warm_q;

  // High in the cycle before the edge at which the warm reset is asserted.
  // It is decoded from settled stages only, because it feeds the sticky
  // counters and the APB hold through paths of nearly a whole cycle.
  assign enter_o = warm_q && !warm_d;

  `BGW_ASSERT(a_enter_then_reset, enter_o |=> !warm_no, clk_i, rst_ni)
  `BGW_ASSERT(a_armed_before_release, warm_no |-> armed_q, clk_i, rst_ni)

endmodule
