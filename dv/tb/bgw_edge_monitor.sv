// =============================================================================
// bgw_edge_monitor.sv
// Counts signal changes away from clk_i rising edges
// =============================================================================

module bgw_edge_monitor #(
    parameter int unsigned Width = 1,
    parameter string       Name  = "outputs"
) (
    input  logic             clk_i,
    input  logic [Width-1:0] signals_i,
    output logic [   31:0]   errors_o
);

  // A change counts as taken at the edge only in the time step of the edge
  // itself, which is where every register of zero-delay RTL updates. Nothing
  // is checked before the first edge.
  realtime     rise;
  int unsigned errors;

  initial begin
    rise   = -1.0;
    errors = 0;
  end

  always @(posedge clk_i) rise = $realtime;

  always @(signals_i) begin
    if (rise >= 0.0 && $realtime != rise) begin
      errors++;
      $error("%m: %s changed to %h between clk_i edges at %0t", Name, signals_i, $realtime);
    end
  end

  assign errors_o = errors;

endmodule
