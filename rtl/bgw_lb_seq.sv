// =============================================================================
// bgw_lb_seq.sv
// LBIST run sequencer, one core cycle ahead
// =============================================================================

`include "bgw_assert.svh"

module bgw_lb_seq
  import bgw_lb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Register file
    input  lb_cfg_t        cfg_i,
    input  logic           start_i,
    input  logic           abort_i,
    output lb_seq_status_t status_o,

    // Clock controller
    input  logic slice_taken_i,
    input  logic slice_in_reset_i,
    output logic take_o,
    output logic pulse_o,

    // Slice handshake
    output logic quiesce_req_o,
    input  logic quiesce_ack_i,

    // Scan units
    output lb_scan_ctl_t             scan_ctl_o,
    input  logic         [MisrW-1:0] misr_i
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  // One step counter serves the quiesce wait, the shifts and the settle and
  // capture phases, so it is as wide as the widest of their counts.
  localparam int unsigned StepW = TimeoutW;
  localparam int unsigned DivRemW = 3;
  localparam int unsigned CycleLowW = CycleW / 2;
  localparam int unsigned CycleHighW = CycleW - CycleLowW;

  // Hand-over edges e0+1 to e0+3, steps left after the first
  localparam logic [StepW-1:0] HandoverLeft = StepW'(RunT0 - 2);

  // Steps left in a phase after the present one
  typedef struct packed {
    logic [StepW-1:0] left;
    logic             last;
    logic             next_last;
  } steps_t;

  function automatic steps_t steps_of(input logic [StepW-1:0] count);
    steps_t steps;

    steps.left      = count - StepW'(1);
    steps.last      = count == StepW'(1);
    steps.next_last = count == StepW'(2);
    return steps;
  endfunction

  localparam steps_t OneStep = '{left: '0, last: 1'b1, next_last: 1'b0};
  localparam steps_t HandoverStep = '{left: HandoverLeft, last: 1'b0, next_last: 1'b0};

  // ---------------------------------------------------------------------------
  // Configuration, decoded ahead
  // ---------------------------------------------------------------------------
  // The register file holds cfg_i from the edge before start_i and refuses
  // writes while a run is active, so these copies are always one cycle
  // behind it and exact when a run uses them.
  steps_t               timeout_steps_q;
  steps_t               shift_steps_q;
  steps_t               settle_steps_q;
  steps_t               capture_steps_q;
  logic   [DivRemW-1:0] divider_left_q;
  logic                 divider_one_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timeout_steps_q <= '0;
      shift_steps_q   <= '0;
      settle_steps_q  <= '0;
      capture_steps_q <= '0;
      divider_left_q  <= '0;
      divider_one_q   <= 1'b0;
    end else begin
      timeout_steps_q <= steps_of(StepW'(cfg_i.timeout));
      shift_steps_q   <= steps_of(StepW'(cfg_i.shift_len));
      settle_steps_q  <= steps_of(StepW'(cfg_i.settle));
      capture_steps_q <= steps_of(StepW'(cfg_i.capture));
      divider_left_q  <= DivRemW'(cfg_i.divider - DividerW'(1));
      divider_one_q   <= cfg_i.divider == DividerW'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Schedule state
  // ---------------------------------------------------------------------------
  // Every register below describes the edge that ends the present cycle, so
  // the outputs come straight from flops. A phase is a number of steps, and a
  // step of a shift phase is D edges long with its pulse on the last edge.
  lb_phase_e                     phase_q;
  lb_phase_e                     phase_d;
  steps_t                        step_q;
  steps_t                        step_d;
  logic         [   DivRemW-1:0] div_left_q;
  logic         [   DivRemW-1:0] div_left_d;
  logic                          div_end_q;
  logic                          div_end_d;
  logic                          pattern_last_q;
  logic                          reset_pending_q;
  logic                          reset_pending_d;

  logic                          pulse_q;
  logic                          pulse_d;
  lb_scan_ctl_t                  scan_ctl_q;
  lb_scan_ctl_t                  scan_ctl_d;
  logic                          take_q;
  logic                          take_d;
  logic                          quiesce_req_q;
  logic                          quiesce_req_d;

  // Run outcome
  logic                          busy_q;
  logic                          busy_d;
  logic                          done_q;
  logic                          done_d;
  logic                          pass_q;
  logic                          pass_d;
  logic                          fail_q;
  logic                          fail_d;
  logic                          aborted_q;
  logic                          aborted_d;
  lb_err_e                       err_q;
  lb_err_e                       err_d;

  // Counts
  logic                          count_q;
  logic                          count_d;
  logic         [  PatternW-1:0] patterns_done_q;
  logic         [  PatternW-1:0] patterns_done_d;
  logic         [  PatternW-1:0] patterns_next_q;
  logic         [ CycleLowW-1:0] cycle_low_q;
  logic         [ CycleLowW-1:0] cycle_low_d;
  logic                          cycle_low_full_q;
  logic                          cycle_low_full_d;
  logic         [CycleHighW-1:0] cycle_high_q;
  logic         [CycleHighW-1:0] cycle_high_d;

  // ---------------------------------------------------------------------------
  // Phase order
  // ---------------------------------------------------------------------------
  logic                          step_end;
  logic                          phase_end;
  logic                          shift_phase;
  lb_phase_e                     phase_next;
  steps_t                        entry_steps;
  logic                          entry_shift;

  assign step_end    = div_end_q;
  assign phase_end   = div_end_q && step_q.last;
  assign shift_phase = (phase_q == LbPhaseLoad) || (phase_q == LbPhaseUnload);

  always_comb begin
    unique case (phase_q)
      LbPhaseQuiesce:  phase_next = LbPhaseHandover;
      LbPhaseHandover: phase_next = LbPhaseInit;
      LbPhaseInit:     phase_next = LbPhaseLoad;
      LbPhaseLoad:     phase_next = LbPhaseSettle;
      LbPhaseSettle:   phase_next = LbPhaseCapture;
      LbPhaseCapture:  phase_next = LbPhaseRelax;
      LbPhaseRelax:    phase_next = LbPhaseUnload;
      LbPhaseUnload:   phase_next = pattern_last_q ? LbPhaseCompare : LbPhaseSettle;
      default:         phase_next = LbPhaseIdle;
    endcase
  end

  always_comb begin
    entry_shift = 1'b0;
    unique case (phase_next)
      LbPhaseHandover: entry_steps = HandoverStep;
      LbPhaseSettle:   entry_steps = settle_steps_q;
      LbPhaseRelax:    entry_steps = settle_steps_q;
      LbPhaseCapture:  entry_steps = capture_steps_q;
      LbPhaseLoad, LbPhaseUnload: begin
        entry_steps = shift_steps_q;
        entry_shift = 1'b1;
      end
      default:         entry_steps = OneStep;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Run end and hand-over
  // ---------------------------------------------------------------------------
  // A slice reset outranks an abort in the same edge, and an abort outranks
  // the acknowledge, the last quiesce sample and the compare.
  logic run_start;
  logic skip_handshake;
  logic slice_reset_seen;
  logic end_reset;
  logic end_abort;
  logic take_now;
  logic end_timeout;
  logic end_compare;
  logic run_end;
  logic misr_match;

  assign run_start = start_i && !busy_q;
  assign skip_handshake = slice_taken_i;
  assign slice_reset_seen = slice_in_reset_i || reset_pending_q;

  assign end_reset = busy_q && slice_reset_seen;
  assign end_abort = busy_q && abort_i && !end_reset;
  assign take_now = busy_q && (phase_q == LbPhaseQuiesce) && quiesce_ack_i && !end_reset && !end_abort;
  assign end_timeout = busy_q && (phase_q == LbPhaseQuiesce) && phase_end && !quiesce_ack_i
                       && !end_reset && !end_abort;
  assign end_compare = busy_q && (phase_q == LbPhaseCompare) && !end_reset && !end_abort;
  assign run_end = end_reset || end_abort || end_timeout || end_compare;

  assign misr_match = misr_i == cfg_i.expect_sig;

  // ---------------------------------------------------------------------------
  // Next edge
  // ---------------------------------------------------------------------------
  always_comb begin
    phase_d         = busy_q ? phase_q : LbPhaseIdle;
    step_d          = step_q;
    div_left_d      = div_left_q;
    div_end_d       = div_end_q;
    take_d          = 1'b0;
    quiesce_req_d   = quiesce_req_q;
    reset_pending_d = 1'b0;

    busy_d          = busy_q;
    done_d          = 1'b0;
    pass_d          = pass_q;
    fail_d          = fail_q;
    aborted_d       = aborted_q;
    err_d           = err_q;

    // Steps and divider
    if (busy_q) begin
      if (phase_end) begin
        phase_d    = phase_next;
        step_d     = entry_steps;
        div_left_d = entry_shift ? divider_left_q : '0;
        div_end_d  = entry_shift ? divider_one_q : 1'b1;
      end else if (step_end) begin
        step_d.left      = step_q.left - StepW'(1);
        step_d.last      = step_q.next_last;
        step_d.next_last = step_q.left == StepW'(2);
        div_left_d       = shift_phase ? divider_left_q : '0;
        div_end_d        = shift_phase ? divider_one_q : 1'b1;
      end else begin
        div_left_d = div_left_q - DivRemW'(1);
        div_end_d  = div_left_q == DivRemW'(1);
      end
    end

    // Acknowledge seen: e0
    if (take_now) begin
      phase_d    = LbPhaseHandover;
      step_d     = HandoverStep;
      div_left_d = '0;
      div_end_d  = 1'b1;
      take_d     = 1'b1;
    end

    // Run end
    // The compare takes both cycles after E, so PHASE shows it up to DONE
    if (run_end) begin
      phase_d   = end_compare ? LbPhaseCompare : LbPhaseIdle;
      busy_d    = 1'b0;
      done_d    = 1'b1;
      pass_d    = end_compare && misr_match;
      fail_d    = end_compare && !misr_match;
      aborted_d = end_abort;
      if (end_reset) begin
        err_d = LbErrSliceReset;
      end else if (end_timeout) begin
        err_d = LbErrTimeout;
      end
    end

    // The request falls one edge after the end, with DONE in the register file
    if (done_q) begin
      quiesce_req_d = 1'b0;
    end

    // Start: e0 is the start edge itself when the slice is already taken
    if (run_start) begin
      busy_d          = 1'b1;
      pass_d          = 1'b0;
      fail_d          = 1'b0;
      aborted_d       = 1'b0;
      err_d           = LbErrNone;
      reset_pending_d = slice_in_reset_i;
      div_left_d      = '0;
      div_end_d       = 1'b1;
      if (skip_handshake) begin
        phase_d       = LbPhaseHandover;
        step_d        = HandoverStep;
        take_d        = 1'b1;
        quiesce_req_d = 1'b0;
      end else begin
        phase_d       = LbPhaseQuiesce;
        step_d        = timeout_steps_q;
        quiesce_req_d = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pulse and scan controls for the next edge
  // ---------------------------------------------------------------------------
  // The pulse at e0+1 after a handshake comes from the clock controller's
  // functional owner, which it drops only at that edge, so pulse_o stays low.
  always_comb begin
    scan_ctl_d = '0;
    scan_ctl_d.scan_en    = (phase_d == LbPhaseInit) || (phase_d == LbPhaseLoad)
                            || (phase_d == LbPhaseUnload);
    scan_ctl_d.lfsr_load = phase_d == LbPhaseInit;
    scan_ctl_d.misr_clear = phase_d == LbPhaseInit;
    scan_ctl_d.lfsr_shift = (phase_d == LbPhaseLoad) || (phase_d == LbPhaseUnload);
    scan_ctl_d.misr_shift = phase_d == LbPhaseUnload;

    pulse_d = div_end_d && ((phase_d == LbPhaseInit) || (phase_d == LbPhaseLoad)
                            || (phase_d == LbPhaseCapture) || (phase_d == LbPhaseUnload));
  end

  // ---------------------------------------------------------------------------
  // Counts
  // ---------------------------------------------------------------------------
  // CYCLES counts the edges after e0 up to the edge at which the register
  // file sets DONE, one edge after done_q rises. The low half's wrap is
  // decoded a cycle ahead, so neither half carries into the other.
  always_comb begin
    count_d          = count_q;
    patterns_done_d  = patterns_done_q;
    cycle_low_d      = cycle_low_q;
    cycle_low_full_d = cycle_low_full_q;
    cycle_high_d     = cycle_high_q;

    if (count_q) begin
      cycle_low_d      = cycle_low_q + CycleLowW'(1);
      cycle_low_full_d = cycle_low_q == {{(CycleLowW - 1) {1'b1}}, 1'b0};
      if (cycle_low_full_q) begin
        cycle_high_d = cycle_high_q + CycleHighW'(1);
      end
    end

    if (busy_q && (phase_q == LbPhaseUnload) && phase_end) begin
      patterns_done_d = patterns_next_q;
    end

    if (take_now) begin
      count_d = 1'b1;
    end
    if (done_q) begin
      count_d = 1'b0;
    end

    if (run_start) begin
      count_d          = skip_handshake;
      patterns_done_d  = '0;
      cycle_low_d      = '0;
      cycle_low_full_d = 1'b0;
      cycle_high_d     = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q          <= LbPhaseIdle;
      step_q           <= '0;
      div_left_q       <= '0;
      div_end_q        <= 1'b0;
      pattern_last_q   <= 1'b0;
      reset_pending_q  <= 1'b0;
      pulse_q          <= 1'b0;
      scan_ctl_q       <= '0;
      take_q           <= 1'b0;
      quiesce_req_q    <= 1'b0;
      busy_q           <= 1'b0;
      done_q           <= 1'b0;
      pass_q           <= 1'b0;
      fail_q           <= 1'b0;
      aborted_q        <= 1'b0;
      err_q            <= LbErrNone;
      count_q          <= 1'b0;
      patterns_done_q  <= '0;
      patterns_next_q  <= '0;
      cycle_low_q      <= '0;
      cycle_low_full_q <= 1'b0;
      cycle_high_q     <= '0;
    end else begin
      phase_q          <= phase_d;
      step_q           <= step_d;
      div_left_q       <= div_left_d;
      div_end_q        <= div_end_d;
      reset_pending_q  <= reset_pending_d;
      pulse_q          <= pulse_d;
      scan_ctl_q       <= scan_ctl_d;
      take_q           <= take_d;
      quiesce_req_q    <= quiesce_req_d;
      busy_q           <= busy_d;
      done_q           <= done_d;
      pass_q           <= pass_d;
      fail_q           <= fail_d;
      aborted_q        <= aborted_d;
      err_q            <= err_d;
      count_q          <= count_d;
      patterns_done_q  <= patterns_done_d;
      cycle_low_q      <= cycle_low_d;
      cycle_low_full_q <= cycle_low_full_d;
      cycle_high_q     <= cycle_high_d;

      // The increment and the last-pattern compare run two edges behind the
      // count, which moves at most once in six edges (S, D, K of one, G of two)
      patterns_next_q  <= patterns_done_q + PatternW'(1);
      pattern_last_q   <= patterns_next_q == cfg_i.patterns;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign pulse_o       = pulse_q;
  assign scan_ctl_o    = scan_ctl_q;
  assign take_o        = take_q;
  assign quiesce_req_o = quiesce_req_q;

  always_comb begin
    status_o               = '0;
    status_o.busy          = busy_q;
    status_o.phase         = phase_q;
    status_o.done          = done_q;
    status_o.pass          = pass_q;
    status_o.fail          = fail_q;
    status_o.aborted       = aborted_q;
    status_o.err           = err_q;
    status_o.patterns_done = patterns_done_q;
    status_o.cycles        = {cycle_high_q, cycle_low_q};
  end

  // The seed goes to the pattern generator directly
  logic unused_cfg;

  assign unused_cfg = ^cfg_i.seed;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // Register file contract
  `BGW_ASSUME(m_start_idle, start_i |-> !busy_q, clk_i, rst_ni)
  `BGW_ASSUME(m_start_cfg, start_i |-> cfg_valid(cfg_i), clk_i, rst_ni)
  `BGW_ASSUME(m_cfg_stable, busy_q |-> $stable(cfg_i), clk_i, rst_ni)

  // Run state
  `BGW_ASSERT(a_busy_after_start, start_i |=> busy_q, clk_i, rst_ni)
  `BGW_ASSERT(a_done_pulse, done_q |=> !done_q, clk_i, rst_ni)
  `BGW_ASSERT(a_done_not_busy, done_q |-> !busy_q && $past(busy_q), clk_i, rst_ni)
  `BGW_ASSERT(a_busy_falls_done, $fell(busy_q) |-> done_q, clk_i, rst_ni)
  `BGW_ASSERT(a_busy_phase, busy_q |-> phase_q != LbPhaseIdle, clk_i, rst_ni)
  `BGW_ASSERT(a_idle_phase, !busy_q && !done_q |-> phase_q == LbPhaseIdle, clk_i, rst_ni)
  `BGW_ASSERT(a_done_phase, done_q |-> phase_q == (pass_q || fail_q ? LbPhaseCompare : LbPhaseIdle),
              clk_i, rst_ni)
  `BGW_ASSERT(a_one_outcome, done_q |-> $onehot0({pass_q, fail_q, aborted_q, err_q != LbErrNone}),
              clk_i, rst_ni)
  `BGW_ASSERT(a_divider_range, busy_q |-> div_left_q <= divider_left_q, clk_i, rst_ni)

  // Clock controller and slice
  `BGW_ASSERT(a_take_pulse, take_o |=> !take_o, clk_i, rst_ni)
  `BGW_ASSERT(a_take_handover, take_o |-> phase_q == LbPhaseHandover, clk_i, rst_ni)
  `BGW_ASSERT(a_pulse_in_run, pulse_o |-> busy_q, clk_i, rst_ni)
  `BGW_ASSERT(a_capture_pulses, phase_q == LbPhaseCapture |-> pulse_o, clk_i, rst_ni)
  `BGW_ASSERT(
      a_no_pulse_settle,
      (phase_q == LbPhaseSettle) || (phase_q == LbPhaseRelax) || (phase_q == LbPhaseCompare) || (phase_q == LbPhaseQuiesce) |-> !pulse_o,
      clk_i, rst_ni)
  `BGW_ASSERT(a_request_held, quiesce_req_o && !done_q |=> quiesce_req_o, clk_i, rst_ni)
  `BGW_ASSERT(a_request_in_run, quiesce_req_o |-> busy_q || done_q, clk_i, rst_ni)

  // Scan controls
  `BGW_ASSERT(a_scan_en_in_run, scan_ctl_o.scan_en |-> busy_q, clk_i, rst_ni)
  `BGW_ASSERT(
      a_init_alone,
      scan_ctl_o.lfsr_load |-> scan_ctl_o.misr_clear && pulse_o && !scan_ctl_o.lfsr_shift && !scan_ctl_o.misr_shift,
      clk_i, rst_ni)
  `BGW_ASSERT(a_shift_enabled,
              scan_ctl_o.lfsr_shift || scan_ctl_o.misr_shift |-> scan_ctl_o.scan_en, clk_i, rst_ni)

  `BGW_ASSERT_KNOWN(a_pulse_known, pulse_o, clk_i, rst_ni)
  `BGW_ASSERT_KNOWN(a_scan_ctl_known, scan_ctl_o, clk_i, rst_ni)
  `BGW_ASSERT_KNOWN(a_take_known, take_o, clk_i, rst_ni)
  `BGW_ASSERT_KNOWN(a_request_known, quiesce_req_o, clk_i, rst_ni)
  `BGW_ASSERT_KNOWN(a_status_known, status_o, clk_i, rst_ni)

  `BGW_COVER(c_timeout, done_q && err_q == LbErrTimeout, clk_i, rst_ni)
  `BGW_COVER(c_slice_reset, done_q && err_q == LbErrSliceReset, clk_i, rst_ni)
  `BGW_COVER(c_abort_in_quiesce, phase_q == LbPhaseQuiesce && abort_i, clk_i, rst_ni)
  `BGW_COVER(c_pass, done_q && pass_q, clk_i, rst_ni)

endmodule
