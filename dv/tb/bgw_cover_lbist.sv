// =============================================================================
// bgw_cover_lbist.sv
// Test plan cover points of the logic test subsystem
// =============================================================================

`include "bgw_assert.svh"

module bgw_cover_lbist
  import bgw_lb_pkg::*;
(
    // Clocks and resets
    input logic clk_i,
    input logic rst_ni,
    input logic rst_core_ni,
    input logic tck_i,
    input logic tms_i,
    input logic trst_ni,
    input logic rst_tck_ni,
    input logic test_clk_i,
    input logic slice_rst_ni,
    input logic slice_in_reset_i,

    // Register file
    input logic                  psel_i,
    input logic                  penable_i,
    input logic                  apb_access_i,
    input logic                  apb_write_i,
    input logic    [LbAddrW-1:0] apb_addr_i,
    input logic                  tap_valid_i,
    input logic                  tap_write_i,
    input logic    [LbAddrW-1:0] tap_addr_i,
    input logic                  tap_in_page_i,
    input logic                  start_error_i,
    input lb_err_e               start_error_code_i,
    input logic                  busy_refused_i,
    input logic                  mode_refused_i,
    input logic                  tester_write_in_reset_i,
    input logic                  boot_start_i,
    input logic                  lbist_done_i,
    input logic                  lbist_pass_i,

    // Run
    input lb_cfg_t                        cfg_i,
    input lb_mode_e                       mode_i,
    input logic           [NumChains-1:0] mask_i,
    input logic                           start_i,
    input logic                           abort_i,
    input logic                           abort_idle_i,
    input lb_seq_status_t                 status_i,
    input logic                           take_i,
    input logic                           quiesce_req_i,
    input logic                           quiesce_ack_i,

    // Clock controller and tester pins
    input logic test_mode_i,
    input logic func_owner_i,
    input logic tester_sel_i,
    input logic burst_pulse_i,
    input logic tester_se_i,
    input logic tester_update_i,
    input logic [NumChannels-1:0] tester_si_i
);

  // ---------------------------------------------------------------------------
  // Shorthands
  // ---------------------------------------------------------------------------
  localparam int unsigned WaitW = 16;
  localparam logic [WaitW-1:0] LongWait = WaitW'(100);
  localparam logic [ShiftLenW-1:0] ShortShift = ShiftLenW'(4);

  logic      busy;
  lb_phase_e phase;
  logic      run_done;
  logic      tester_mode;

  assign busy        = status_i.busy;
  assign phase       = status_i.phase;
  assign run_done    = status_i.done && (status_i.pass || status_i.fail);
  assign tester_mode = is_tester_mode(mode_i);

  // Quiesce wait length, for the slow acknowledge
  logic [WaitW-1:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_core_ni) begin
    if (!rst_core_ni) begin
      wait_q <= '0;
    end else if (!quiesce_req_i || take_i) begin
      wait_q <= '0;
    end else if (wait_q != '1) begin
      wait_q <= wait_q + WaitW'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Run outcomes
  // ---------------------------------------------------------------------------
  `BGW_COVER(c_run_pass, status_i.done && status_i.pass, clk_i, rst_core_ni)
  `BGW_COVER(c_run_fail, status_i.done && status_i.fail, clk_i, rst_core_ni)
  `BGW_COVER(c_run_aborted, status_i.done && status_i.aborted, clk_i, rst_core_ni)
  `BGW_COVER(c_run_timeout, status_i.done && status_i.err == LbErrTimeout, clk_i, rst_core_ni)
  `BGW_COVER(c_run_slice_reset, status_i.done && status_i.err == LbErrSliceReset, clk_i,
             rst_core_ni)

  // ---------------------------------------------------------------------------
  // Configuration of completed runs
  // ---------------------------------------------------------------------------
  `BGW_COVER(c_divider_1, run_done && cfg_i.divider == 4'd1, clk_i, rst_core_ni)
  `BGW_COVER(c_divider_2, run_done && cfg_i.divider == 4'd2, clk_i, rst_core_ni)
  `BGW_COVER(c_divider_4, run_done && cfg_i.divider == 4'd4, clk_i, rst_core_ni)
  `BGW_COVER(c_divider_8, run_done && cfg_i.divider == 4'd8, clk_i, rst_core_ni)
  `BGW_COVER(c_capture_1, run_done && cfg_i.capture == 3'd1, clk_i, rst_core_ni)
  `BGW_COVER(c_capture_2, run_done && cfg_i.capture == 3'd2, clk_i, rst_core_ni)
  `BGW_COVER(c_capture_3, run_done && cfg_i.capture == 3'd3, clk_i, rst_core_ni)
  `BGW_COVER(c_capture_4, run_done && cfg_i.capture == 3'd4, clk_i, rst_core_ni)
  `BGW_COVER(c_settle_2, run_done && cfg_i.settle == 4'd2, clk_i, rst_core_ni)
  `BGW_COVER(c_settle_15, run_done && cfg_i.settle == 4'd15, clk_i, rst_core_ni)
  `BGW_COVER(c_shift_short, run_done && cfg_i.shift_len <= ShortShift, clk_i, rst_core_ni)
  `BGW_COVER(c_shift_longest, run_done && cfg_i.shift_len == ShiftLenW'(MaxShiftLen), clk_i,
             rst_core_ni)
  `BGW_COVER(c_single_pattern, run_done && cfg_i.patterns == PatternW'(1), clk_i, rst_core_ni)
  `BGW_COVER(c_fail_multi_capture, status_i.done && status_i.fail && cfg_i.capture >= 3'd2, clk_i,
             rst_core_ni)
  `BGW_COVER(c_pass_masked, status_i.done && status_i.pass && mask_i != '0, clk_i, rst_core_ni)

  // ---------------------------------------------------------------------------
  // Abort in every phase, named by the phase of the edge that performs it
  // ---------------------------------------------------------------------------
  logic      busy_q;
  lb_phase_e phase_q;

  always_ff @(posedge clk_i or negedge rst_core_ni) begin
    if (!rst_core_ni) begin
      busy_q  <= 1'b0;
      phase_q <= LbPhaseIdle;
    end else begin
      busy_q  <= busy;
      phase_q <= phase;
    end
  end

  `BGW_COVER(c_abort_idle, abort_idle_i, clk_i, rst_core_ni)
  `BGW_COVER(c_abort_quiesce, abort_i && busy_q && phase_q == LbPhaseQuiesce, clk_i, rst_core_ni)
  `BGW_COVER(c_abort_handover, abort_i && busy_q && phase_q == LbPhaseHandover, clk_i, rst_core_ni)
  `BGW_COVER(c_abort_init, abort_i && busy_q && phase_q == LbPhaseInit, clk_i, rst_core_ni)
  `BGW_COVER(c_abort_load, abort_i && busy_q && phase_q == LbPhaseLoad, clk_i, rst_core_ni)
  `BGW_COVER(c_abort_settle, abort_i && busy_q && phase_q == LbPhaseSettle, clk_i, rst_core_ni)
  `BGW_COVER(c_abort_capture, abort_i && busy_q && phase_q == LbPhaseCapture, clk_i, rst_core_ni)
  `BGW_COVER(c_abort_relax, abort_i && busy_q && phase_q == LbPhaseRelax, clk_i, rst_core_ni)
  `BGW_COVER(c_abort_unload, abort_i && busy_q && phase_q == LbPhaseUnload, clk_i, rst_core_ni)
  `BGW_COVER(c_abort_compare, abort_i && busy_q && phase_q == LbPhaseCompare, clk_i, rst_core_ni)

  // Taken by the sequencer at the edge that samples the acknowledge
  `BGW_COVER(c_abort_with_ack, abort_i && busy && phase == LbPhaseQuiesce && quiesce_ack_i, clk_i,
             rst_core_ni)

  // ---------------------------------------------------------------------------
  // Errors
  // ---------------------------------------------------------------------------
  `BGW_COVER(c_err_mode, start_error_i && start_error_code_i == LbErrMode, clk_i, rst_core_ni)
  `BGW_COVER(c_err_range, start_error_i && start_error_code_i == LbErrRange, clk_i, rst_core_ni)
  `BGW_COVER(c_busy_refused_apb, busy_refused_i && apb_access_i, clk_i, rst_core_ni)
  `BGW_COVER(c_busy_refused_tap, busy_refused_i && !apb_access_i, clk_i, rst_core_ni)
  `BGW_COVER(c_apb_tester_mode_refused, mode_refused_i, clk_i, rst_core_ni)

  // ---------------------------------------------------------------------------
  // Core reset in every phase, named by STATUS.PHASE of the cycle in which
  // the pin falls, sampled before the reset clears it
  // ---------------------------------------------------------------------------
  c_core_reset_quiesce :
  cover property (@(negedge rst_ni) slice_rst_ni && trst_ni && busy && phase == LbPhaseQuiesce);
  c_core_reset_handover :
  cover property (@(negedge rst_ni) slice_rst_ni && trst_ni && busy && phase == LbPhaseHandover);
  c_core_reset_init :
  cover property (@(negedge rst_ni) slice_rst_ni && trst_ni && busy && phase == LbPhaseInit);
  c_core_reset_load :
  cover property (@(negedge rst_ni) slice_rst_ni && trst_ni && busy && phase == LbPhaseLoad);
  c_core_reset_settle :
  cover property (@(negedge rst_ni) slice_rst_ni && trst_ni && busy && phase == LbPhaseSettle);
  c_core_reset_capture :
  cover property (@(negedge rst_ni) slice_rst_ni && trst_ni && busy && phase == LbPhaseCapture);
  c_core_reset_relax :
  cover property (@(negedge rst_ni) slice_rst_ni && trst_ni && busy && phase == LbPhaseRelax);
  c_core_reset_unload :
  cover property (@(negedge rst_ni) slice_rst_ni && trst_ni && busy && phase == LbPhaseUnload);
  c_core_reset_compare :
  cover property (@(negedge rst_ni) slice_rst_ni && trst_ni && busy && phase == LbPhaseCompare);

  // ---------------------------------------------------------------------------
  // Slice reset in every phase
  // ---------------------------------------------------------------------------
  c_slice_reset_quiesce :
  cover property (@(negedge slice_rst_ni) rst_ni && trst_ni && busy && phase == LbPhaseQuiesce);
  c_slice_reset_handover :
  cover property (@(negedge slice_rst_ni) rst_ni && trst_ni && busy && phase == LbPhaseHandover);
  c_slice_reset_init :
  cover property (@(negedge slice_rst_ni) rst_ni && trst_ni && busy && phase == LbPhaseInit);
  c_slice_reset_load :
  cover property (@(negedge slice_rst_ni) rst_ni && trst_ni && busy && phase == LbPhaseLoad);
  c_slice_reset_settle :
  cover property (@(negedge slice_rst_ni) rst_ni && trst_ni && busy && phase == LbPhaseSettle);
  c_slice_reset_capture :
  cover property (@(negedge slice_rst_ni) rst_ni && trst_ni && busy && phase == LbPhaseCapture);
  c_slice_reset_relax :
  cover property (@(negedge slice_rst_ni) rst_ni && trst_ni && busy && phase == LbPhaseRelax);
  c_slice_reset_unload :
  cover property (@(negedge slice_rst_ni) rst_ni && trst_ni && busy && phase == LbPhaseUnload);
  c_slice_reset_compare :
  cover property (@(negedge slice_rst_ni) rst_ni && trst_ni && busy && phase == LbPhaseCompare);

  // ---------------------------------------------------------------------------
  // TAP reset in every phase
  // ---------------------------------------------------------------------------
  c_tap_reset_quiesce :
  cover property (@(negedge trst_ni) rst_ni && slice_rst_ni && busy && phase == LbPhaseQuiesce);
  c_tap_reset_handover :
  cover property (@(negedge trst_ni) rst_ni && slice_rst_ni && busy && phase == LbPhaseHandover);
  c_tap_reset_init :
  cover property (@(negedge trst_ni) rst_ni && slice_rst_ni && busy && phase == LbPhaseInit);
  c_tap_reset_load :
  cover property (@(negedge trst_ni) rst_ni && slice_rst_ni && busy && phase == LbPhaseLoad);
  c_tap_reset_settle :
  cover property (@(negedge trst_ni) rst_ni && slice_rst_ni && busy && phase == LbPhaseSettle);
  c_tap_reset_capture :
  cover property (@(negedge trst_ni) rst_ni && slice_rst_ni && busy && phase == LbPhaseCapture);
  c_tap_reset_relax :
  cover property (@(negedge trst_ni) rst_ni && slice_rst_ni && busy && phase == LbPhaseRelax);
  c_tap_reset_unload :
  cover property (@(negedge trst_ni) rst_ni && slice_rst_ni && busy && phase == LbPhaseUnload);
  c_tap_reset_compare :
  cover property (@(negedge trst_ni) rst_ni && slice_rst_ni && busy && phase == LbPhaseCompare);

  // ---------------------------------------------------------------------------
  // An access in the first cycle after each reset
  // ---------------------------------------------------------------------------
  c_apb_after_core_reset :
  cover property (@(posedge clk_i) rst_core_ni && !$past(rst_core_ni) && psel_i && !penable_i);
  c_access_after_slice_reset :
  cover property (@(posedge clk_i) disable iff (!rst_core_ni) !slice_in_reset_i && $past(
      slice_in_reset_i
  ) && (psel_i || tap_valid_i));

  // The TAP leaves Test-Logic-Reset at the first edge with TMS low
  c_tap_after_tap_reset :
  cover property (@(posedge tck_i) rst_tck_ni && !$past(rst_tck_ni) && !tms_i);

  // ---------------------------------------------------------------------------
  // APB and TAP in the same cycle
  // ---------------------------------------------------------------------------
  `BGW_COVER(c_apb_tap_same_cycle, apb_access_i && tap_valid_i, clk_i, rst_core_ni)
  `BGW_COVER(
      c_apb_tap_same_register,
      apb_access_i && apb_write_i && tap_valid_i && tap_write_i && tap_in_page_i && apb_addr_i == tap_addr_i,
      clk_i, rst_core_ni)

  // ---------------------------------------------------------------------------
  // Boot run
  // ---------------------------------------------------------------------------
  `BGW_COVER(c_boot_start, boot_start_i, clk_i, rst_core_ni)
  `BGW_COVER(c_boot_pass, lbist_done_i && lbist_pass_i && !$past(lbist_done_i), clk_i, rst_core_ni)

  // ---------------------------------------------------------------------------
  // Tester modes
  // ---------------------------------------------------------------------------
  `BGW_COVER(c_tester_entry, tester_mode && !$past(tester_mode) && !$past(test_mode_i), clk_i,
             rst_core_ni)
  `BGW_COVER(c_tester_change, tester_mode && $past(tester_mode) && mode_i != $past(mode_i), clk_i,
             rst_core_ni)
  `BGW_COVER(c_tester_exit, !tester_mode && $past(tester_mode) && !$past(slice_in_reset_i), clk_i,
             rst_core_ni)
  `BGW_COVER(c_burst_compressed, burst_pulse_i && mode_i == LbModeComp, clk_i, rst_core_ni)
  `BGW_COVER(c_burst_bypass, burst_pulse_i && mode_i == LbModeBypass, clk_i, rst_core_ni)
  `BGW_COVER(c_tester_write_in_slice_reset, tester_write_in_reset_i, clk_i, rst_core_ni)

  c_comp_update :
  cover property (@(posedge test_clk_i) disable iff (!rst_core_ni)
      mode_i == LbModeComp && tester_sel_i && tester_se_i && tester_update_i);
  c_comp_inject :
  cover property (@(posedge test_clk_i) disable iff (!rst_core_ni)
      mode_i == LbModeComp && tester_sel_i && tester_se_i && !tester_update_i
      && tester_si_i != '0);
  c_bypass_shift :
  cover property (@(posedge test_clk_i) disable iff (!rst_core_ni)
      mode_i == LbModeBypass && tester_sel_i && tester_se_i);
  c_core_reset_tester :
  cover property (@(negedge rst_ni) slice_rst_ni && trst_ni && tester_mode);
  c_tap_reset_tester :
  cover property (@(negedge trst_ni) rst_ni && slice_rst_ni && tester_mode);
  c_slice_reset_tester :
  cover property (@(negedge slice_rst_ni) rst_ni && trst_ni && tester_mode);

  // ---------------------------------------------------------------------------
  // Review findings
  // ---------------------------------------------------------------------------
  // LR-1: a busy slice keeps its clock through the handshake, and a taken
  // slice skips it
  `BGW_COVER(c_lr1_clocked_handshake, quiesce_req_i && !quiesce_ack_i && func_owner_i, clk_i,
             rst_core_ni)
  `BGW_COVER(c_lr1_skip_handshake, start_i && test_mode_i, clk_i, rst_core_ni)

  // LR-2: a core reset leaves a taken slice held, also on the tester clock
  c_lr2_core_reset_taken :
  cover property (@(negedge rst_ni) slice_rst_ni && test_mode_i);
  c_lr2_core_reset_tester_clock :
  cover property (@(negedge rst_ni) slice_rst_ni && tester_sel_i);

  // LR-3: the boot run with masked chains
  `BGW_COVER(c_lr3_boot_masked, boot_start_i && mask_i != '0, clk_i, rst_core_ni)

  // LR-4: the acknowledge after a long drain
  `BGW_COVER(c_lr4_slow_acknowledge, take_i && wait_q >= LongWait, clk_i, rst_core_ni)

  // LR-5: the five-tap phase shifter loading a run; c_comp_inject covers the
  // tester patterns
  `BGW_COVER(c_lr5_lbist_load, busy && phase == LbPhaseLoad, clk_i, rst_core_ni)

endmodule

bind bgw_lbist_top bgw_cover_lbist u_cover_lbist (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .rst_core_ni(rst_core_n),
    .tck_i(tck_i),
    .tms_i(tms_i),
    .trst_ni(trst_ni),
    .rst_tck_ni(rst_tck_n),
    .test_clk_i(test_clk_i),
    .slice_rst_ni(slice_rst_ni),
    .slice_in_reset_i(slice_in_reset),
    .psel_i(psel_i),
    .penable_i(penable_i),
    .apb_access_i(u_regs.apb_access),
    .apb_write_i(u_regs.u_port.apb_write_q),
    .apb_addr_i(u_regs.u_port.apb_addr_q),
    .tap_valid_i(tap_req.valid),
    .tap_write_i(tap_req.write),
    .tap_addr_i(tap_req.addr[LbAddrW-1:0]),
    .tap_in_page_i(tap_req.addr[bgw_pkg::RegAddrW-1:LbAddrW] == '0),
    .start_error_i(u_regs.start_error),
    .start_error_code_i(u_regs.start_error_code),
    .busy_refused_i(u_regs.acc_valid && u_regs.acc_write && u_regs.protect && u_regs.busy),
    .mode_refused_i(u_regs.acc_valid && u_regs.acc_write && u_regs.mode_refused),
    .tester_write_in_reset_i(u_regs.commit && u_regs.sel_mode && is_tester_mode(
        u_regs.mode_value
    ) && slice_in_reset),
    .boot_start_i(u_regs.boot_start),
    .lbist_done_i(lbist_done_o),
    .lbist_pass_i(lbist_pass_o),
    .cfg_i(cfg),
    .mode_i(mode),
    .mask_i(mask),
    .start_i(start),
    .abort_i(abort),
    .abort_idle_i(u_regs.abort_accept && !u_regs.busy),
    .status_i(seq_status),
    .take_i(take),
    .quiesce_req_i(quiesce_req_o),
    .quiesce_ack_i(quiesce_ack_i),
    .test_mode_i(test_mode_o),
    .func_owner_i(u_occ.func_owner_q),
    .tester_sel_i(u_occ.tester_sel_q),
    .burst_pulse_i(u_occ.burst_pulse_q),
    .tester_se_i(tester_se_i),
    .tester_update_i(tester_update_i),
    .tester_si_i(tester_si_i)
);
