// =============================================================================
// bgw_lb_occ_check.sv
// Scan clock controller owners, select and capture bursts
// =============================================================================

`include "bgw_assert.svh"

module bgw_lb_occ_check
  import bgw_lb_pkg::*;
#(
    // Tester protocol, in core cycles
    parameter int unsigned ModeQuiet   = 10,
    parameter int unsigned ModeSpacing = 8,
    parameter int unsigned BurstQuiet  = 10,

    // Settle values under proof
    parameter int unsigned ProofSettle = 15
) (
    input logic clk_i,
    input logic rst_ni,
    input logic slice_rst_ni,
    input logic test_clk_i,

    input lb_mode_e                mode_i,
    input logic     [CaptureW-1:0] capture_i,
    input logic     [ SettleW-1:0] settle_i,
    input logic                    take_i,
    input logic                    pulse_i,
    input logic                    tester_se_i,

    output logic        scan_clk_o,
    output logic        test_mode_o,
    output logic        slice_in_reset_o,
    output logic        burst_busy_o,
    output logic [31:0] checks_o,
    output logic [31:0] errors_o
);

  localparam int unsigned AgeW = 5;
  typedef logic [AgeW-1:0] age_t;

  localparam age_t AgeMax = '1;

  function automatic age_t bump(input age_t age);
    return (age == AgeMax) ? age : age + age_t'(1);
  endfunction

  // ---------------------------------------------------------------------------
  // Design under proof
  // ---------------------------------------------------------------------------
  logic [CaptureW-1:0] capture;
  logic [ SettleW-1:0] settle;
  logic                slice_taken;

  bgw_lb_occ u_occ (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .slice_rst_ni    (slice_rst_ni),
      .test_clk_i      (test_clk_i),
      .mode_i          (mode_i),
      .capture_i       (capture),
      .settle_i        (settle),
      .take_i          (take_i),
      .pulse_i         (pulse_i),
      .tester_se_i     (tester_se_i),
      .scan_clk_o      (scan_clk_o),
      .test_mode_o     (test_mode_o),
      .slice_taken_o   (slice_taken),
      .slice_in_reset_o(slice_in_reset_o),
      .burst_busy_o    (burst_busy_o)
  );

  // Gate enables and slice-domain state. The core gate's enable in the cycle
  // that ends at edge n decides the pulse at n.
  logic core_en;
  logic tester_en;
  logic tester_sel;
  logic func_owner;
  logic burst_pulse;

  assign core_en     = u_occ.core_en;
  assign tester_en   = u_occ.tester_en_q;
  assign tester_sel  = u_occ.tester_sel_q;
  assign func_owner  = u_occ.func_owner_q;
  assign burst_pulse = u_occ.burst_pulse_q;

  // ---------------------------------------------------------------------------
  // Burst lengths of the tester protocol
  // ---------------------------------------------------------------------------
  age_t settle_len;
  age_t capture_len;

  assign settle_len = (settle < SettleW'(MinSettle)) ? age_t'(MinSettle) : age_t'(settle);
  assign capture_len = (capture == '0) ? age_t'(1) :
                       (capture > CaptureW'(MaxCapture)) ? age_t'(MaxCapture) : age_t'(capture);

  // ---------------------------------------------------------------------------
  // Reset views
  // ---------------------------------------------------------------------------
  // The slice domain leaves its reset two clk_i edges after the pin rises
  logic slice_meta_q;
  logic slice_live_q;

  always_ff @(posedge clk_i or negedge slice_rst_ni) begin
    if (!slice_rst_ni) begin
      slice_meta_q <= 1'b0;
      slice_live_q <= 1'b0;
    end else begin
      slice_meta_q <= 1'b1;
      slice_live_q <= slice_meta_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Observed history
  // ---------------------------------------------------------------------------
  logic     tester_mode;
  logic     core_ok;
  logic     se_last_q;
  logic     fall_now;
  logic     mode_last_tester_q;
  logic     mode_changed;
  lb_mode_e mode_last_q;

  assign tester_mode  = is_tester_mode(mode_i);
  assign core_ok      = rst_ni && slice_live_q && !slice_in_reset_o;
  assign fall_now     = se_last_q && !tester_se_i;
  assign mode_changed = mode_i != mode_last_q;

  // The tester's own view of tester_se_i, which no core reset clears
  logic se_pin_q = 1'b0;
  age_t quiet_age_q = AgeMax;
  logic pin_fall;

  assign pin_fall = se_pin_q && !tester_se_i;

  always_ff @(posedge clk_i) begin
    se_pin_q    <= tester_se_i;
    quiet_age_q <= pin_fall ? age_t'(1) : bump(quiet_age_q);
  end

  logic core_en_q;
  logic core_en_2q;
  logic tester_en_q;
  logic sel_q;
  logic func_owner_q;
  logic test_mode_q;
  logic test_mode_2q;
  logic slice_state_ok_q;
  logic rst_n_q;
  age_t left_age_q;
  age_t mode_age_q;
  age_t take_age_q;
  age_t run_age_q;
  age_t burst_age_q;
  logic burst_q;

  logic burst_start;
  logic burst_keep;
  logic take_now;
  logic take_keep;

  assign burst_start = fall_now && tester_mode && core_ok && (mode_age_q >= age_t'(3));
  assign burst_keep  = burst_q && tester_mode && core_ok &&
                       (burst_age_q < settle_len + capture_len + age_t'(6));
  assign take_now = take_i && core_ok;
  assign take_keep = (take_age_q != '0) && core_ok && (take_age_q < age_t'(3));

  always_ff @(posedge clk_i) begin
    core_en_q        <= core_en;
    core_en_2q       <= core_en_q;
    tester_en_q      <= tester_en;
    sel_q            <= tester_sel;
    func_owner_q     <= func_owner;
    test_mode_q      <= test_mode_o;
    test_mode_2q     <= test_mode_q;
    rst_n_q          <= rst_ni;
    slice_state_ok_q <= slice_live_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      se_last_q          <= 1'b0;
      mode_last_q        <= LbModeFunc;
      mode_last_tester_q <= 1'b0;
      left_age_q         <= '0;
      mode_age_q         <= '0;
      take_age_q         <= '0;
      run_age_q          <= '0;
      burst_age_q        <= '0;
      burst_q            <= 1'b0;
    end else begin
      se_last_q <= tester_se_i;
      mode_last_q <= mode_i;
      mode_last_tester_q <= tester_mode;
      left_age_q <= tester_mode ? '0 : mode_last_tester_q ? age_t'(1) : (left_age_q != '0) ? bump(
          left_age_q
      ) : '0;
      mode_age_q <= (tester_mode && core_ok) ? bump(mode_age_q) : '0;

      // Take seen, and the run it belongs to
      take_age_q <= take_now ? age_t'(1) : take_keep ? take_age_q + age_t'(1) : '0;
      if (take_i) begin
        run_age_q <= age_t'(1);
      end else if ((run_age_q != '0) && !slice_in_reset_o && (mode_i == LbModeLbist)) begin
        run_age_q <= bump(run_age_q);
      end else begin
        run_age_q <= '0;
      end

      // Capture burst from the first edge after the fall of tester_se_i
      if (burst_start) begin
        burst_q     <= 1'b1;
        burst_age_q <= age_t'(1);
      end else if (burst_keep) begin
        burst_age_q <= burst_age_q + age_t'(1);
      end else begin
        burst_q     <= 1'b0;
        burst_age_q <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  logic select_changed;
  logic tester_quiet;
  logic exp_burst_core;
  logic exp_burst_sel;
  logic chk_select_core;
  logic chk_select_tester;
  logic chk_core_reset;
  logic chk_reset_gates;
  logic chk_func_return;
  logic chk_taken_held;
  logic chk_slice_reset;
  logic chk_handover;
  logic chk_burst;
  logic chk_leave;
  logic chk_leave_select;
  logic chk_enter;
  logic chk_run_pulse;
  logic chk_taken_late;
  logic chk_taken_stale;

  // The tester holds test_clk_i low from the fall of tester_se_i for the
  // capture and hand-back (the clock itself is not modelled)
  assign select_changed = slice_live_q && slice_state_ok_q && (tester_sel != sel_q);
  assign tester_quiet = quiet_age_q <= settle_len + capture_len + age_t'(BurstQuiet);

  assign exp_burst_core = (burst_age_q >= settle_len + age_t'(3)) &&
                          (burst_age_q <= settle_len + capture_len + age_t'(2));
  assign exp_burst_sel  = (burst_age_q < age_t'(3)) ||
                          (burst_age_q > settle_len + capture_len + age_t'(5));

  assign chk_select_core = !select_changed || (!core_en_q && !core_en_2q);
  assign chk_select_tester = !select_changed || (!tester_en && (!tester_en_q || tester_quiet));
  assign chk_core_reset    = rst_n_q || !slice_live_q || !slice_state_ok_q ||
                             ((func_owner == func_owner_q) && (test_mode_o == test_mode_q) &&
                              (tester_sel == sel_q));
  assign chk_reset_gates = rst_ni || ((core_en == func_owner) && !tester_en);
  assign chk_func_return = !func_owner || func_owner_q || !slice_live_q;
  assign chk_taken_held = test_mode_o || !test_mode_q || !slice_live_q;
  assign chk_slice_reset = slice_live_q || (func_owner && core_en && !test_mode_o && !tester_sel);
  assign chk_handover      = (take_age_q == '0) || !core_ok ||
                             (test_mode_o && !func_owner && !tester_en &&
                              ((take_age_q == age_t'(3)) ? !tester_sel : !core_en));
  assign chk_burst         = !burst_q || !rst_ni || !slice_live_q ||
                             ((core_en == exp_burst_core) && (tester_sel == exp_burst_sel) &&
                              ((burst_age_q < age_t'(3)) || !tester_en));
  assign chk_leave = !rst_ni || mode_last_tester_q || (!burst_pulse && !tester_en);
  assign chk_leave_select = (left_age_q < age_t'(3)) || !tester_sel;
  assign chk_enter         = !core_ok ||
                             !((mode_age_q == age_t'(1)) || (mode_age_q == age_t'(3)) ||
                               (mode_age_q == age_t'(4))) ||
                             (test_mode_o && !func_owner && !core_en &&
                              ((mode_age_q < age_t'(3)) || tester_sel) &&
                              ((mode_age_q < age_t'(4)) || tester_en));
  assign chk_run_pulse     = !rst_ni || !slice_live_q || !test_mode_o || tester_mode ||
                             mode_last_tester_q || (core_en == pulse_i);

  // The core sees test_mode_o two edges late through every reset, and sees it
  // high after its fall only while the slice domain is still in reset
  assign chk_taken_late = slice_taken == test_mode_2q;
  assign chk_taken_stale = !slice_taken || test_mode_o || !slice_live_q;

`ifdef FORMAL
  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  logic                init_q = 1'b1;
  logic [         1:0] warm_q = '0;
  logic [CaptureW-1:0] capture_q;
  logic [ SettleW-1:0] settle_q;
  logic                live_q;
  logic                take_last_q;
  logic                slice_in_reset_last_q;
  age_t                se_low_q;
  age_t                change_age_q;
  logic                tester_mode_change;
  logic                forced_change;

  assign tester_mode_change = !init_q && mode_changed && (tester_mode || mode_last_tester_q);
  assign forced_change      = !rst_ni || slice_in_reset_last_q;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    warm_q <= (warm_q == 2'd2) ? warm_q : warm_q + 2'd1;
    capture_q <= capture;
    settle_q <= settle;
    live_q <= rst_ni;
    take_last_q <= take_i;
    slice_in_reset_last_q <= slice_in_reset_o;
    se_low_q <= tester_se_i ? '0 : bump(se_low_q);
    change_age_q <= (tester_mode_change && !forced_change) ? age_t'(1) : bump(change_age_q);
  end

  // CLOCKING is a free constant
  assign capture = init_q ? capture_i : capture_q;
  assign settle  = init_q ? settle_i : settle_q;

  always_comb begin
    // Both resets in the first cycle, each free afterwards
    if (init_q) begin
      assume (!rst_ni && !slice_rst_ni);
    end
    assume (settle <= SettleW'(ProofSettle));

    // Register file: MODE resets to functional and holds no tester mode
    // while the slice is in reset
    if (!rst_ni) begin
      assume (mode_i == LbModeFunc);
    end
    if (slice_in_reset_last_q) begin
      assume (!tester_mode);
    end

    // Sequencer: one take per run in LBIST mode, pulses from e0+4 on
    if (take_i) begin
      assume (rst_ni && live_q && !init_q && (mode_i == LbModeLbist) && !take_last_q);
      assume ((run_age_q == '0) || (run_age_q >= age_t'(3)));
    end
    // MODE writes are refused up to the run's end, which is at edge e0+1 at
    // the earliest
    if (rst_ni && (run_age_q == age_t'(1))) begin
      assume (mode_i == LbModeLbist);
    end
    if (pulse_i) begin
      assume (rst_ni && (mode_i == LbModeLbist) && (run_age_q >= age_t'(3)));
    end

    // Tester: mode changes with tester_se_i low before and after, apart
    // from each other, and a quiet capture window after each fall
    if (tester_mode_change && !forced_change) begin
      assume ((se_low_q >= age_t'(ModeQuiet)) && (change_age_q >= age_t'(ModeSpacing)));
    end
    if ((tester_mode_change && !forced_change) || (change_age_q < age_t'(ModeSpacing))) begin
      assume (!tester_se_i);
    end
    if (tester_quiet) begin
      assume (!tester_se_i);
    end
  end

  // ---------------------------------------------------------------------------
  // Proof obligations
  // ---------------------------------------------------------------------------
  SelectCore_A :
  assert property (@(posedge clk_i) init_q || chk_select_core);
  SelectTester_A :
  assert property (@(posedge clk_i) init_q || chk_select_tester);
  CoreReset_A :
  assert property (@(posedge clk_i) init_q || chk_core_reset);
  ResetGates_A :
  assert property (@(posedge clk_i) init_q || chk_reset_gates);
  FuncReturn_A :
  assert property (@(posedge clk_i) init_q || chk_func_return);
  TakenHeld_A :
  assert property (@(posedge clk_i) init_q || chk_taken_held);
  SliceReset_A :
  assert property (@(posedge clk_i) init_q || chk_slice_reset);
  Handover_A :
  assert property (@(posedge clk_i) init_q || chk_handover);
  Burst_A :
  assert property (@(posedge clk_i) init_q || chk_burst);
  Leave_A :
  assert property (@(posedge clk_i) init_q || chk_leave);
  LeaveSelect_A :
  assert property (@(posedge clk_i) init_q || chk_leave_select);
  Enter_A :
  assert property (@(posedge clk_i) init_q || chk_enter);
  RunPulse_A :
  assert property (@(posedge clk_i) init_q || chk_run_pulse);
  TakenLate_A :
  assert property (@(posedge clk_i) (warm_q != 2'd2) || chk_taken_late);
  TakenStale_A :
  assert property (@(posedge clk_i) (warm_q != 2'd2) || chk_taken_stale);

  // Reachability, so the proof is not vacuous
  Burst_C :
  cover property (@(posedge clk_i) !init_q && burst_q && (capture_len == age_t'(MaxCapture)) &&
                  (burst_age_q == settle_len + capture_len + age_t'(6)));
  CoreResetTaken_C :
  cover property (@(posedge clk_i) !init_q && !rst_ni && slice_live_q && test_mode_o && tester_sel);
  Handover_C :
  cover property (@(posedge clk_i) !init_q && (take_age_q == age_t'(3)) && sel_q);
  RunPulse_C :
  cover property (@(posedge clk_i) !init_q && pulse_i && core_en && test_mode_o);
  TakenStale_C :
  cover property (@(posedge clk_i) (warm_q == 2'd2) && slice_taken && !test_mode_o && rst_ni);
  TakenCoreReset_C :
  cover property (@(posedge clk_i) (warm_q == 2'd2) && slice_taken && test_mode_o && !rst_n_q &&
                  rst_ni);

  assign checks_o = '0;
  assign errors_o = '0;
`else
  // ---------------------------------------------------------------------------
  // Concurrent form for simulation
  // ---------------------------------------------------------------------------
  // Counters read by the testbench, so a failed check fails the test
  logic [31:0] checks_q = '0;
  logic [31:0] errors_q = '0;
  logic [ 2:0] settled_q = '0;

  always @(posedge clk_i) begin
    if (settled_q != 3'd7) begin
      settled_q <= settled_q + 3'd1;
    end
    if (select_changed || burst_q || (take_age_q != '0)) begin
      checks_q <= checks_q + 32'd1;
    end
  end

  // The history registers have no reset, so checks start after a few cycles
  `define BGW_CHECK(name, prop) \
    name: assert property (@(posedge clk_i) disable iff (settled_q != 3'd7) (prop)) \
      else begin errors_q <= errors_q + 32'd1; $error("%m: assertion %s failed", `"name`"); end

  `BGW_CHECK(SelectCore_A, chk_select_core)
  `BGW_CHECK(SelectTester_A, chk_select_tester)
  `BGW_CHECK(CoreReset_A, chk_core_reset)
  `BGW_CHECK(ResetGates_A, chk_reset_gates)
  `BGW_CHECK(FuncReturn_A, chk_func_return)
  `BGW_CHECK(TakenHeld_A, chk_taken_held)
  `BGW_CHECK(SliceReset_A, chk_slice_reset)
  `BGW_CHECK(Handover_A, chk_handover)
  `BGW_CHECK(Burst_A, chk_burst)
  `BGW_CHECK(Leave_A, chk_leave)
  `BGW_CHECK(LeaveSelect_A, chk_leave_select)
  `BGW_CHECK(Enter_A, chk_enter)
  `BGW_CHECK(RunPulse_A, chk_run_pulse)
  `BGW_CHECK(TakenLate_A, chk_taken_late)
  `BGW_CHECK(TakenStale_A, chk_taken_stale)

  `undef BGW_CHECK

  assign capture  = capture_i;
  assign settle   = settle_i;
  assign checks_o = checks_q;
  assign errors_o = errors_q;
`endif

endmodule
