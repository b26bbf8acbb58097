// =============================================================================
// bgw_lb_clock_monitor.sv
// Scan clock phase checker
// =============================================================================

module bgw_lb_clock_monitor (
    input  logic        clk_i,
    input  logic        test_clk_i,
    input  logic        scan_clk_i,
    input  logic        enable_i,
    output logic [31:0] errors_o,
    output logic [31:0] core_pulses_o,
    output logic [31:0] tester_pulses_o
);

  localparam realtime Slack = 0.001;

  typedef enum logic [1:0] {
    SourceNone,
    SourceCore,
    SourceTester
  } source_e;

  realtime     core_rise;
  realtime     core_high;
  realtime     core_period;
  realtime     tester_rise;
  realtime     tester_high;
  realtime     scan_rise;
  realtime     scan_fall;
  bit          core_known;
  bit          tester_known;
  bit          fall_seen;
  source_e     source;

  int unsigned errors;
  int unsigned core_pulses;
  int unsigned tester_pulses;

  assign errors_o        = errors;
  assign core_pulses_o   = core_pulses;
  assign tester_pulses_o = tester_pulses;

  initial begin
    errors        = 0;
    core_pulses   = 0;
    tester_pulses = 0;
    core_known    = 0;
    tester_known  = 0;
    fall_seen     = 0;
    core_rise     = -1.0;
    tester_rise   = -1.0;
    core_period   = 0.0;
    source        = SourceNone;
  end

  function automatic void fail(string what);
    errors++;
    $error("%m: %s at %0t", what, $realtime);
  endfunction

  // ---------------------------------------------------------------------------
  // Source clocks
  // ---------------------------------------------------------------------------
  always @(posedge clk_i) begin
    if (core_rise >= 0.0) core_period = $realtime - core_rise;
    core_rise = $realtime;
  end

  always @(negedge clk_i) begin
    if (core_rise >= 0.0) begin
      core_high  = $realtime - core_rise;
      core_known = core_period > 0.0;
    end
  end

  always @(posedge test_clk_i) tester_rise = $realtime;

  always @(negedge test_clk_i) begin
    if (tester_rise >= 0.0) begin
      tester_high  = $realtime - tester_rise;
      tester_known = 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Scan clock phases
  // ---------------------------------------------------------------------------
  always @(posedge scan_clk_i) begin
    scan_rise = $realtime;
    if (scan_rise == core_rise) begin
      source = SourceCore;
      core_pulses++;
    end else if (scan_rise == tester_rise) begin
      source = SourceTester;
      tester_pulses++;
    end else begin
      source = SourceNone;
    end
    if (enable_i && core_known) begin
      if (source == SourceNone) fail("scan clock rise on no source clock edge");
      if (fall_seen && scan_rise - scan_fall < core_period / 2.0 - Slack) begin
        fail($sformatf("scan clock low phase of %0.3f ns", scan_rise - scan_fall));
      end
    end
  end

  always @(negedge scan_clk_i) begin
    realtime high;
    high      = $realtime - scan_rise;
    scan_fall = $realtime;
    fall_seen = 1;
    if (enable_i && core_known) begin
      if (source == SourceCore && high < core_high - Slack) begin
        fail($sformatf("core pulse high for %0.3f ns", high));
      end
      if (source == SourceTester && tester_known && high < tester_high - Slack) begin
        fail($sformatf("tester pulse high for %0.3f ns", high));
      end
    end
  end

  always @(scan_clk_i) begin
    if (enable_i && $isunknown(scan_clk_i)) fail("scan clock unknown");
  end

endmodule

// =============================================================================
// bgw_lb_edge_monitor
// Changes of the clock controller's gate enables, select and slice-side
// strobes against the clock edges, and the tester's clock in a core reset
// =============================================================================
// Rules, each counted as an error while enable_i is high:
//  - the core gate's enable, the multiplexer select, the slice-side state
//    and the strobes into it change only in the time step of a rising edge of
//    clk_i, or at the fall of the clock controller's slice reset, which the
//    specification allows because the slice's registers are then in reset;
//  - the tester gate's enable changes only at a rising edge of clk_i, and no
//    rising edge of test_clk_i comes at the same time or less than SetupPs
//    after such a change unless the slice is in reset;
//  - tester protocol: in a tester mode, test_clk_i has no rising edge while
//    rst_ni is low (specification, section 7).
module bgw_lb_edge_monitor #(
    parameter realtime SetupPs = 1000.0
) (
    input  logic        clk_i,
    input  logic        test_clk_i,
    input  logic        rst_ni,
    input  logic        enable_i,
    // Clock controller, by hierarchical reference
    input  logic        slice_rst_n_i,
    input  logic        slice_in_reset_i,
    input  logic        tester_mode_i,
    input  logic        core_en_i,
    input  logic        tester_en_i,
    input  logic        select_i,
    input  logic [2:0]  slice_state_i,
    input  logic [2:0]  strobes_i,
    output logic [31:0] errors_o
);

  realtime     core_rise;
  realtime     tester_rise;
  realtime     slice_fall;
  realtime     tester_en_change;
  bit          tester_en_excused;
  bit          tester_at_reset;
  int unsigned errors;

  assign errors_o = errors;

  initial begin
    errors            = 0;
    core_rise         = -1.0;
    tester_rise       = -1.0;
    slice_fall        = -1.0;
    tester_en_change  = -1.0e9;
    tester_en_excused = 1;
    tester_at_reset   = 0;
  end

  function automatic void fail(string what);
    errors++;
    $error("%m: %s at %0t", what, $realtime);
  endfunction

  always @(posedge clk_i) core_rise = $realtime;
  always @(negedge slice_rst_n_i) slice_fall = $realtime;

  function automatic bit at_core_edge();
    return $realtime == core_rise;
  endfunction

  function automatic bit at_slice_reset();
    return ($realtime == slice_fall) || (slice_rst_n_i !== 1'b1);
  endfunction

  // Core gate, select and slice-side state
  always @(core_en_i) begin
    if (enable_i && !at_core_edge() && !at_slice_reset()) begin
      fail($sformatf("core gate enable changed to %b between clk_i edges", core_en_i));
    end
  end

  always @(select_i) begin
    if (enable_i && !at_core_edge() && !at_slice_reset()) begin
      fail($sformatf("multiplexer select changed to %b between clk_i edges", select_i));
    end
  end

  always @(slice_state_i) begin
    if (enable_i && !at_core_edge() && !at_slice_reset()) begin
      fail($sformatf("slice-side state changed to %b between clk_i edges", slice_state_i));
    end
  end

  always @(strobes_i) begin
    if (enable_i && !at_core_edge()) begin
      fail($sformatf("slice-side strobes changed to %b between clk_i edges", strobes_i));
    end
  end

  // Tester gate
  always @(tester_en_i) begin
    tester_en_change  = $realtime;
    tester_en_excused = (slice_in_reset_i === 1'b1) || (slice_rst_n_i !== 1'b1);
    if (enable_i && !at_core_edge()) begin
      fail($sformatf("tester gate enable changed to %b between clk_i edges", tester_en_i));
    end
    if (enable_i && !tester_en_excused && $realtime == tester_rise) begin
      fail("tester gate enable changed at a rising edge of test_clk_i");
    end
  end

  always @(posedge test_clk_i) begin
    tester_rise = $realtime;
    if (enable_i && !tester_en_excused && $realtime - tester_en_change < SetupPs / 1000.0) begin
      fail($sformatf("test_clk_i rose %0.3f ns after the tester gate enable changed",
                     $realtime - tester_en_change));
    end
    if (enable_i && !rst_ni && tester_at_reset) begin
      fail("test_clk_i rose while rst_ni is low in a tester mode");
    end
  end

  // Tester protocol: the mode in force when the core reset pin falls
  always @(negedge rst_ni) tester_at_reset = (tester_mode_i === 1'b1) || (tester_en_i === 1'b1);

endmodule
