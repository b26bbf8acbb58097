// =============================================================================
// bgw_lb_occ.sv
// Scan clock gates, multiplexer and clock owners
// =============================================================================

`include "bgw_assert.svh"

module bgw_lb_occ
  import bgw_lb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic slice_rst_ni,
    input logic test_clk_i,

    // Configuration
    input lb_mode_e                mode_i,
    input logic     [CaptureW-1:0] capture_i,
    input logic     [ SettleW-1:0] settle_i,

    // Sequencer
    input logic take_i,
    input logic pulse_i,

    // Tester
    input logic tester_se_i,

    // Slice
    output logic scan_clk_o,
    output logic test_mode_o,
    output logic slice_taken_o,
    output logic slice_in_reset_o,
    output logic burst_busy_o
);

  // ---------------------------------------------------------------------------
  // Hand-over waits
  // ---------------------------------------------------------------------------
  // Each wait counts down from the edge that starts a hand-over. The select
  // strobe fires at a fixed count, two cycles after the gates were turned off.
  localparam int unsigned CountW = SettleW;

  localparam logic [CountW-1:0] EnterWait = CountW'(2);
  localparam logic [CountW-1:0] ReturnWait = CountW'(3);
  localparam logic [CountW-1:0] ReleaseWait = CountW'(1);
  localparam logic [CountW-1:0] TesterStrobe = CountW'(2);
  localparam logic [CountW-1:0] CoreStrobe = CountW'(1);

  typedef enum logic [2:0] {
    OccIdle     = 3'd0,
    OccEnter    = 3'd1,
    OccTester   = 3'd2,
    OccSettle   = 3'd3,
    OccCapture  = 3'd4,
    OccHandback = 3'd5,
    OccRelease  = 3'd6
  } occ_state_e;

  // ---------------------------------------------------------------------------
  // Slice reset
  // ---------------------------------------------------------------------------
  logic slice_rst_n;
  logic slice_reset_level;
  logic slice_in_reset;

  bgw_rst_sync u_rst_sync_slice (
      .clk_i (clk_i),
      .rst_ni(slice_rst_ni),
      .rst_no(slice_rst_n)
  );

  assign slice_reset_level = !slice_rst_n;

  bgw_sync #(
      .Width   (1),
      .ResetVal(1'b0)
  ) u_sync_slice_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (slice_reset_level),
      .q_o   (slice_in_reset)
  );

  // ---------------------------------------------------------------------------
  // Tester scan enable
  // ---------------------------------------------------------------------------
  logic se_sync;
  logic se_last_q;
  logic se_fall;

  bgw_sync #(
      .Width   (1),
      .ResetVal(1'b0)
  ) u_sync_tester_se (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (tester_se_i),
      .q_o   (se_sync)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      se_last_q <= 1'b0;
    end else begin
      se_last_q <= se_sync;
    end
  end

  assign se_fall = se_last_q && !se_sync;

  // ---------------------------------------------------------------------------
  // Burst lengths
  // ---------------------------------------------------------------------------
  // The tester modes read settle and capture straight from the registers,
  // which no start check has seen, so out-of-range values are clamped.
  logic [CountW-1:0] settle_wait;
  logic [CountW-1:0] capture_wait;

  always_comb begin
    if (settle_i < SettleW'(MinSettle)) begin
      settle_wait = CountW'(MinSettle - 1);
    end else begin
      settle_wait = CountW'(settle_i - SettleW'(1));
    end

    if (capture_i == '0) begin
      capture_wait = '0;
    end else if (capture_i > CaptureW'(MaxCapture)) begin
      capture_wait = CountW'(MaxCapture - 1);
    end else begin
      capture_wait = CountW'(capture_i - CaptureW'(1));
    end
  end

  // ---------------------------------------------------------------------------
  // Owner sequence (core domain)
  // ---------------------------------------------------------------------------
  occ_state_e              state_q;
  occ_state_e              state_d;
  logic       [CountW-1:0] count_q;
  logic       [CountW-1:0] count_d;
  logic                    tester_en_q;
  logic                    tester_en_d;
  logic                    burst_pulse_q;
  logic                    burst_pulse_d;
  logic                    sel_core_q;
  logic                    sel_core_d;
  logic                    sel_tester_q;
  logic                    sel_tester_d;
  logic                    tester_mode;
  logic                    tester_owned;
  logic                    enter;
  logic                    burst_start;

  assign tester_mode  = is_tester_mode(mode_i);
  assign tester_owned = (state_q != OccIdle) && (state_q != OccRelease);

  always_comb begin
    state_d       = state_q;
    count_d       = (count_q != '0) ? count_q - CountW'(1) : '0;
    tester_en_d   = tester_en_q;
    burst_pulse_d = 1'b0;
    sel_core_d    = 1'b0;
    sel_tester_d  = 1'b0;
    enter         = 1'b0;
    burst_start   = 1'b0;

    if (slice_in_reset) begin
      state_d     = OccIdle;
      count_d     = '0;
      tester_en_d = 1'b0;
    end else if (tester_owned && !tester_mode) begin
      // Leaving a tester mode also ends a burst, because the owner is then Held
      state_d     = OccRelease;
      count_d     = ReleaseWait;
      tester_en_d = 1'b0;
    end else begin
      unique case (state_q)
        OccIdle: begin
          if (take_i) begin
            state_d = OccRelease;
            count_d = ReleaseWait;
          end else if (tester_mode) begin
            enter   = 1'b1;
            state_d = OccEnter;
            count_d = EnterWait;
          end
        end

        OccEnter, OccHandback: begin
          sel_tester_d = count_q == TesterStrobe;
          if (count_q == '0) begin
            state_d     = OccTester;
            tester_en_d = 1'b1;
          end
        end

        OccTester: begin
          if (se_fall) begin
            burst_start = 1'b1;
            state_d     = OccSettle;
            count_d     = settle_wait;
            tester_en_d = 1'b0;
          end
        end

        OccSettle: begin
          if (count_q == '0) begin
            state_d       = OccCapture;
            count_d       = capture_wait;
            burst_pulse_d = 1'b1;
          end
        end

        OccCapture: begin
          if (count_q == '0) begin
            state_d = OccHandback;
            count_d = ReturnWait;
          end else begin
            burst_pulse_d = 1'b1;
          end
        end

        OccRelease: begin
          // A tester mode seen in the hand-over is entered at that edge, so
          // an entry one edge after an exit keeps the edges of both
          sel_core_d = count_q == CoreStrobe;
          if (tester_mode) begin
            enter   = 1'b1;
            state_d = OccEnter;
            count_d = EnterWait;
          end else if (count_q == '0) begin
            state_d = OccIdle;
          end
        end

        default: begin
          state_d     = OccIdle;
          count_d     = '0;
          tester_en_d = 1'b0;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= OccIdle;
      count_q       <= '0;
      tester_en_q   <= 1'b0;
      burst_pulse_q <= 1'b0;
      sel_core_q    <= 1'b0;
      sel_tester_q  <= 1'b0;
    end else begin
      state_q       <= state_d;
      count_q       <= count_d;
      tester_en_q   <= tester_en_d;
      burst_pulse_q <= burst_pulse_d;
      sel_core_q    <= sel_core_d;
      sel_tester_q  <= sel_tester_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Slice-domain strobes
  // ---------------------------------------------------------------------------
  // Every strobe comes from core registers, which rst_ni clears only at clk_i
  // edges, and is blocked while the core side still sees the slice reset, so
  // a strobe raised before a short slice reset never lands on the reset state.
  logic take_strobe;
  logic sel_core_strobe;
  logic sel_tester_strobe;

  assign take_strobe       = (take_i || enter) && !slice_in_reset;
  assign sel_core_strobe   = (sel_core_q || burst_start) && !slice_in_reset;
  assign sel_tester_strobe = sel_tester_q && !slice_in_reset;

  // ---------------------------------------------------------------------------
  // Slice-domain state
  // ---------------------------------------------------------------------------
  logic func_owner_q;
  logic test_mode_q;
  logic tester_sel_q;

  always_ff @(posedge clk_i or negedge slice_rst_n) begin
    if (!slice_rst_n) begin
      func_owner_q <= 1'b1;
      test_mode_q  <= 1'b0;
      tester_sel_q <= 1'b0;
    end else begin
      if (take_strobe) begin
        func_owner_q <= 1'b0;
        test_mode_q  <= 1'b1;
      end
      if (sel_core_strobe) begin
        tester_sel_q <= 1'b0;
      end else if (sel_tester_strobe) begin
        tester_sel_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Taken flag for the core side
  // ---------------------------------------------------------------------------
  // test_mode_q falls asynchronously with the slice reset, so the core reads it
  // through a synchronizer. It has no reset, so that the boot run after a core
  // reset still finds a taken slice taken, and the two edges for which the core
  // reset synchronizer holds the core in reset load both of its flops.
  logic slice_taken;

  bgw_sync #(
      .Width   (1),
      .ResetVal(1'b0),
      .HasReset(1'b0)
  ) u_sync_taken (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (test_mode_q),
      .q_o   (slice_taken)
  );

  // ---------------------------------------------------------------------------
  // Gates and multiplexer
  // ---------------------------------------------------------------------------
  // pulse_i goes to the gate unregistered, because the sequencer already
  // registers it one cycle ahead of its edge.
  logic core_en;
  logic core_clk;
  logic tester_clk;

  assign core_en = func_owner_q || pulse_i || burst_pulse_q;

  bgw_clk_gate u_gate_core (
      .clk_i(clk_i),
      .en_i (core_en),
      .clk_o(core_clk)
  );

  bgw_clk_gate u_gate_tester (
      .clk_i(test_clk_i),
      .en_i (tester_en_q),
      .clk_o(tester_clk)
  );

  bgw_clk_mux u_mux_scan (
      .clk0_i(core_clk),
      .clk1_i(tester_clk),
      .sel_i (tester_sel_q),
      .clk_o (scan_clk_o)
  );

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign test_mode_o = test_mode_q;
  assign slice_taken_o = slice_taken;
  assign slice_in_reset_o = slice_in_reset;
  assign burst_busy_o     = (state_q == OccSettle) || (state_q == OccCapture) ||
      (state_q == OccHandback);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic       slice_live;
  logic       all_live;
  logic [2:0] slice_state;

  assign slice_live  = slice_rst_n && !slice_in_reset;
  assign all_live    = slice_live && rst_ni;
  assign slice_state = {func_owner_q, test_mode_q, tester_sel_q};

  // Owners
  `BGW_ASSERT(a_owner_exclusive, func_owner_q != test_mode_q, clk_i, slice_rst_n)
  `BGW_ASSERT(a_func_on_core, func_owner_q |-> !tester_sel_q, clk_i, slice_rst_n)
  `BGW_ASSERT(a_taken_held, !$fell(test_mode_q), clk_i, slice_rst_n)
  `BGW_ASSERT(a_func_not_returned, !$rose(func_owner_q), clk_i, slice_rst_n)
  `BGW_ASSERT(a_core_reset_keeps_slice, !$past(rst_ni) |-> $stable(slice_state), clk_i, slice_rst_n)

  // Core view of the owner
  `BGW_ASSERT(a_taken_two_late, slice_taken_o == $past(test_mode_q, 2), clk_i, rst_ni)
  `BGW_ASSERT(a_stale_taken_ends, slice_taken_o && !test_mode_q |-> ##[1:2] slice_in_reset_o,
              clk_i, rst_ni)

  // A take can meet the release that follows a tester mode's exit, which
  // then moves the select to the core clock before e0+3
  `BGW_ASSERT(a_take_from_idle,
              take_i |-> ((state_q == OccIdle) || (state_q == OccRelease)) && !tester_mode, clk_i,
              all_live)
  `BGW_ASSERT(a_pulse_taken, pulse_i |-> test_mode_q && !burst_busy_o, clk_i, all_live)
  `BGW_ASSERT(a_burst_taken, burst_pulse_q |-> test_mode_q && (state_q == OccCapture), clk_i,
              all_live)

  // Select changes only with both gated clocks low
  `BGW_ASSERT(a_select_core_quiet,
              $changed(tester_sel_q) |-> !$past(core_en) && !$past(core_en, 2), clk_i, slice_live)
  `BGW_ASSERT(a_select_tester_off, $changed(tester_sel_q) |-> !tester_en_q, clk_i, slice_live)
  `BGW_ASSERT(a_core_gate_on_core, core_en |-> !tester_sel_q, clk_i, slice_live)
  `BGW_ASSERT(a_tester_gate_on_tester, tester_en_q |-> tester_sel_q && test_mode_q, clk_i, all_live)
  `BGW_ASSERT(a_tester_gate_after_select, $rose(tester_en_q) |-> $past(tester_sel_q), clk_i,
              all_live)
  `BGW_ASSERT(a_tester_gate_in_mode, tester_en_q |-> $past(tester_mode), clk_i, all_live)
  `BGW_ASSERT(a_burst_in_mode, burst_pulse_q |-> $past(tester_mode), clk_i, all_live)
  `BGW_ASSERT(a_tester_gate_kept, tester_en_q && tester_mode && !se_fall |=> tester_en_q, clk_i,
              all_live)

  `BGW_ASSERT_KNOWN(a_core_en_known, core_en, clk_i, slice_rst_n)
  `BGW_ASSERT_KNOWN(a_tester_en_known, tester_en_q, clk_i, rst_ni)
  `BGW_ASSERT_KNOWN(a_select_known, tester_sel_q, clk_i, slice_rst_n)
  `BGW_ASSERT_KNOWN(a_state_known, state_q, clk_i, rst_ni)

  `BGW_COVER(c_burst_handback, $fell(burst_busy_o) && tester_en_q, clk_i, all_live)
  `BGW_COVER(c_take_from_tester, take_i && tester_sel_q, clk_i, all_live)
`endif

endmodule
