// =============================================================================
// bgw_lb_pkg.sv
// Logic test subsystem widths, constants and types
// =============================================================================

package bgw_lb_pkg;

  // ---------------------------------------------------------------------------
  // Scan configuration
  // ---------------------------------------------------------------------------
  localparam int unsigned NumChains        = 256;
  localparam int unsigned NumChannels      = 8;
  localparam int unsigned ChainsPerChannel = NumChains / NumChannels;
  localparam int unsigned MisrFanIn        = 4;
  localparam int unsigned MaskWords        = NumChains / 32;

  // ---------------------------------------------------------------------------
  // Pattern generator and signature register
  // ---------------------------------------------------------------------------
  localparam int unsigned LfsrW = 64;
  localparam int unsigned MisrW = 64;

  // x^64 + x^61 + x^34 + x^9 + 1
  localparam logic [LfsrW-1:0] LfsrPoly = 64'h2000_0004_0000_0201;

  // x^64 + x^4 + x^3 + x + 1
  localparam logic [MisrW-1:0] MisrPoly = 64'h0000_0000_0000_001B;

  // LFSR bit that takes the channel bit, one per channel
  localparam int unsigned LfsrBitW = 6;
  localparam logic [LfsrBitW-1:0] InjectPos[NumChannels] = '{
      6'd4, 6'd12, 6'd20, 6'd28, 6'd36, 6'd44, 6'd52, 6'd60
  };

  // Shift edges before the first care bit of a tester pattern, update edge included
  localparam int unsigned TesterInitEdges = 8;

  // ---------------------------------------------------------------------------
  // Run configuration fields
  // ---------------------------------------------------------------------------
  localparam int unsigned PatternW  = 24;
  localparam int unsigned ShiftLenW = 11;
  localparam int unsigned DividerW  = 4;
  localparam int unsigned CaptureW  = 3;
  localparam int unsigned SettleW   = 4;
  localparam int unsigned TimeoutW  = 16;
  localparam int unsigned CycleW    = 40;

  localparam int unsigned MaxShiftLen = 1024;
  localparam int unsigned MaxCapture  = 4;
  localparam int unsigned MinSettle   = 2;

  // Run phases before and after the pattern loop, in core cycles
  localparam int unsigned RunT0 = 4;
  localparam int unsigned RunT1 = 2;

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  localparam int unsigned LbAddrW = 8;
  localparam int unsigned LbDataW = 32;

  localparam logic [LbAddrW-1:0] LbRegId          = 8'h00;
  localparam logic [LbAddrW-1:0] LbRegMode        = 8'h04;
  localparam logic [LbAddrW-1:0] LbRegCmd         = 8'h08;
  localparam logic [LbAddrW-1:0] LbRegStatus      = 8'h0C;
  localparam logic [LbAddrW-1:0] LbRegError       = 8'h10;
  localparam logic [LbAddrW-1:0] LbRegSeedLo      = 8'h14;
  localparam logic [LbAddrW-1:0] LbRegSeedHi      = 8'h18;
  localparam logic [LbAddrW-1:0] LbRegPatterns    = 8'h1C;
  localparam logic [LbAddrW-1:0] LbRegShiftLen    = 8'h20;
  localparam logic [LbAddrW-1:0] LbRegClocking    = 8'h24;
  localparam logic [LbAddrW-1:0] LbRegTimeout     = 8'h28;
  localparam logic [LbAddrW-1:0] LbRegExpectLo    = 8'h2C;
  localparam logic [LbAddrW-1:0] LbRegExpectHi    = 8'h30;
  localparam logic [LbAddrW-1:0] LbRegMisrLo      = 8'h34;
  localparam logic [LbAddrW-1:0] LbRegMisrHi      = 8'h38;
  localparam logic [LbAddrW-1:0] LbRegPatternsDone = 8'h3C;
  localparam logic [LbAddrW-1:0] LbRegCyclesLo    = 8'h40;
  localparam logic [LbAddrW-1:0] LbRegCyclesHi    = 8'h44;
  localparam logic [LbAddrW-1:0] LbRegIrqStatus   = 8'h48;
  localparam logic [LbAddrW-1:0] LbRegIrqEnable   = 8'h4C;
  localparam logic [LbAddrW-1:0] LbRegMask0       = 8'h50;
  localparam logic [LbAddrW-1:0] LbRegMaskLast    = 8'h6C;

  localparam logic [LbDataW-1:0] LbIdValue = 32'h4247_4C01;

  localparam logic [LbDataW-1:0] LbCmdStart = 32'd1;
  localparam logic [LbDataW-1:0] LbCmdAbort = 32'd2;

  localparam int unsigned LbTapStatusW = 10;

  // ---------------------------------------------------------------------------
  // Enums
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    LbModeFunc   = 2'd0,
    LbModeLbist  = 2'd1,
    LbModeComp   = 2'd2,
    LbModeBypass = 2'd3
  } lb_mode_e;

  typedef enum logic [3:0] {
    LbPhaseIdle     = 4'd0,
    LbPhaseQuiesce  = 4'd1,
    LbPhaseHandover = 4'd2,
    LbPhaseInit     = 4'd3,
    LbPhaseLoad     = 4'd4,
    LbPhaseSettle   = 4'd5,
    LbPhaseCapture  = 4'd6,
    LbPhaseRelax    = 4'd7,
    LbPhaseUnload   = 4'd8,
    LbPhaseCompare  = 4'd9
  } lb_phase_e;

  typedef enum logic [2:0] {
    LbErrNone       = 3'd0,
    LbErrMode       = 3'd1,
    LbErrRange      = 3'd2,
    LbErrTimeout    = 3'd3,
    LbErrSliceReset = 3'd4
  } lb_err_e;

  // ---------------------------------------------------------------------------
  // Run configuration from the register file
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [LfsrW-1:0]     seed;
    logic [PatternW-1:0]  patterns;
    logic [ShiftLenW-1:0] shift_len;
    logic [DividerW-1:0]  divider;
    logic [CaptureW-1:0]  capture;
    logic [SettleW-1:0]   settle;
    logic [TimeoutW-1:0]  timeout;
    logic [MisrW-1:0]     expect_sig;
  } lb_cfg_t;

  // ---------------------------------------------------------------------------
  // Sequencer towards the scan-clock units, one core cycle ahead of the edge
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic scan_en;
    logic lfsr_load;
    logic lfsr_shift;
    logic misr_clear;
    logic misr_shift;
  } lb_scan_ctl_t;

  // ---------------------------------------------------------------------------
  // Sequencer status towards the register file
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                busy;
    lb_phase_e           phase;
    logic                done;
    logic                pass;
    logic                fail;
    logic                aborted;
    lb_err_e             err;
    logic [PatternW-1:0] patterns_done;
    logic [CycleW-1:0]   cycles;
  } lb_seq_status_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic divider_valid(input logic [DividerW-1:0] divider);
    return (divider == 4'd1) || (divider == 4'd2) || (divider == 4'd4) || (divider == 4'd8);
  endfunction

  function automatic logic cfg_valid(input lb_cfg_t cfg);
    return (cfg.patterns != '0)
        && (cfg.shift_len != '0) && (cfg.shift_len <= ShiftLenW'(MaxShiftLen))
        && divider_valid(cfg.divider)
        && (cfg.capture != '0) && (cfg.capture <= CaptureW'(MaxCapture))
        && (cfg.settle >= SettleW'(MinSettle))
        && (cfg.timeout != '0);
  endfunction

  function automatic logic is_tester_mode(input lb_mode_e mode);
    return (mode == LbModeComp) || (mode == LbModeBypass);
  endfunction

endpackage
