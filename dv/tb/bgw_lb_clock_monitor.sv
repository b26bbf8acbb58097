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
