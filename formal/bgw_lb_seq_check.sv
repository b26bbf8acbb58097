// =============================================================================
// bgw_lb_seq_check.sv
// LBIST run sequencer against the run sequence table
// =============================================================================

`include "bgw_assert.svh"

module bgw_lb_seq_check
  import bgw_lb_pkg::*;
#(
    parameter int unsigned RefW        = 16,
    parameter int unsigned MaxPatterns = 6,

    // Sizes under proof
    parameter int unsigned ProofShift   = 3,
    parameter int unsigned ProofDivider = 8,
    parameter int unsigned ProofSettle  = 15,
    parameter int unsigned ProofCapture = 4,
    parameter int unsigned ProofTimeout = 15
) (
    input logic clk_i,
    input logic rst_ni,

    // Configuration
    input logic [ PatternW-1:0] patterns_i,
    input logic [ShiftLenW-1:0] shift_len_i,
    input logic [ DividerW-1:0] divider_i,
    input logic [ CaptureW-1:0] capture_i,
    input logic [  SettleW-1:0] settle_i,
    input logic [ TimeoutW-1:0] timeout_i,
    input logic [    MisrW-1:0] expect_i,

    // Register file and slice
    input logic             start_i,
    input logic             abort_i,
    input logic             slice_taken_i,
    input logic             slice_in_reset_i,
    input logic             quiesce_ack_i,
    input logic [MisrW-1:0] misr_i,

    output lb_seq_status_t        status_o,
    output logic                  quiesce_req_o,
    output logic           [31:0] checks_o,
    output logic           [31:0] errors_o
);

  typedef logic [RefW-1:0] ref_t;

  // ---------------------------------------------------------------------------
  // Design under proof
  // ---------------------------------------------------------------------------
  lb_cfg_t      cfg;
  logic         take;
  logic         pulse;
  lb_scan_ctl_t scan_ctl;

  always_comb begin
    cfg            = '0;
    cfg.patterns   = patterns_i;
    cfg.shift_len  = shift_len_i;
    cfg.divider    = divider_i;
    cfg.capture    = capture_i;
    cfg.settle     = settle_i;
    cfg.timeout    = timeout_i;
    cfg.expect_sig = expect_i;
  end

  bgw_lb_seq u_seq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg),
      .start_i         (start_i),
      .abort_i         (abort_i),
      .status_o        (status_o),
      .slice_taken_i   (slice_taken_i),
      .slice_in_reset_i(slice_in_reset_i),
      .take_o          (take),
      .pulse_o         (pulse),
      .quiesce_req_o   (quiesce_req_o),
      .quiesce_ack_i   (quiesce_ack_i),
      .scan_ctl_o      (scan_ctl),
      .misr_i          (misr_i)
  );

  // ---------------------------------------------------------------------------
  // Run sequence table
  // ---------------------------------------------------------------------------
  typedef struct packed {
    ref_t shift_len;
    ref_t divider;
    ref_t settle;
    ref_t capture;
    ref_t patterns;
    ref_t timeout;
  } run_cfg_t;

  typedef struct packed {
    lb_phase_e    phase;
    logic         pulse;
    lb_scan_ctl_t ctl;
    ref_t         left;
    logic [2:0]   div_left;
    ref_t         pattern;
    ref_t         unloaded;
  } row_t;

  function automatic ref_t shift_edges(input run_cfg_t run);
    return run.shift_len * run.divider;
  endfunction

  function automatic ref_t pattern_edges(input run_cfg_t run);
    return shift_edges(run) + ref_t'(2) * run.settle + run.capture;
  endfunction

  // E of the table, the last unload edge of the last pattern
  function automatic ref_t last_edge(input run_cfg_t run);
    return ref_t'(RunT0) + shift_edges(run) + run.patterns * pattern_edges(run);
  endfunction

  function automatic ref_t run_length(input run_cfg_t run);
    return last_edge(run) + ref_t'(RunT1);
  endfunction

  function automatic ref_t log_divider(input run_cfg_t run);
    if (run.divider[3]) return ref_t'(3);
    if (run.divider[2]) return ref_t'(2);
    if (run.divider[1]) return ref_t'(1);
    return '0;
  endfunction

  // Edge o (from 1) of a shift phase, pulse on every D-th edge
  function automatic row_t shift_row(input run_cfg_t run, input ref_t offset, input row_t base);
    row_t entry;
    ref_t elapsed;

    entry          = base;
    elapsed        = offset - ref_t'(1);
    entry.pulse    = (offset & (run.divider - ref_t'(1))) == '0;
    entry.left     = run.shift_len - ref_t'(1) - (elapsed >> log_divider(run));
    entry.div_left = 3'(run.divider - ref_t'(1) - (elapsed & (run.divider - ref_t'(1))));
    return entry;
  endfunction

  // Row of edge e0+n
  function automatic row_t row_at(input run_cfg_t run, input ref_t n);
    row_t entry;
    ref_t sd;
    ref_t len;
    ref_t base;
    ref_t offset;

    sd          = shift_edges(run);
    len         = pattern_edges(run);
    entry       = '0;
    entry.phase = LbPhaseIdle;

    if (n == '0) begin
      entry.phase = LbPhaseIdle;
    end else if (n <= ref_t'(RunT0 - 1)) begin
      entry.phase = LbPhaseHandover;
      entry.left  = ref_t'(RunT0 - 1) - n;
    end else if (n == ref_t'(RunT0)) begin
      entry.phase          = LbPhaseInit;
      entry.pulse          = 1'b1;
      entry.ctl.scan_en    = 1'b1;
      entry.ctl.lfsr_load  = 1'b1;
      entry.ctl.misr_clear = 1'b1;
    end else if (n <= ref_t'(RunT0) + sd) begin
      entry.phase          = LbPhaseLoad;
      entry.ctl.scan_en    = 1'b1;
      entry.ctl.lfsr_shift = 1'b1;
      entry                = shift_row(run, n - ref_t'(RunT0), entry);
    end else if (n <= last_edge(run)) begin
      for (int unsigned p = 0; p < MaxPatterns; p++) begin
        base = ref_t'(RunT0) + sd + ref_t'(p) * len;
        if ((ref_t'(p) < run.patterns) && (n > base) && (n <= base + len)) begin
          offset         = n - base;
          entry.pattern  = ref_t'(p);
          entry.unloaded = ref_t'(p);
          if (offset <= run.settle) begin
            entry.phase = LbPhaseSettle;
            entry.left  = run.settle - offset;
          end else if (offset <= run.settle + run.capture) begin
            entry.phase = LbPhaseCapture;
            entry.pulse = 1'b1;
            entry.left  = run.settle + run.capture - offset;
          end else if (offset <= ref_t'(2) * run.settle + run.capture) begin
            entry.phase = LbPhaseRelax;
            entry.left  = ref_t'(2) * run.settle + run.capture - offset;
          end else begin
            entry.phase = LbPhaseUnload;
            entry.ctl.scan_en = 1'b1;
            entry.ctl.lfsr_shift = 1'b1;
            entry.ctl.misr_shift = 1'b1;
            entry = shift_row(run, offset - ref_t'(2) * run.settle - run.capture, entry);
          end
        end
      end
    end else if (n == last_edge(run) + ref_t'(1)) begin
      entry.phase    = LbPhaseCompare;
      entry.unloaded = run.patterns;
    end else begin
      entry.unloaded = run.patterns;
    end
    return entry;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference run
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    RefIdle,
    RefWait,
    RefRun,
    RefEnd
  } ref_state_e;

  run_cfg_t   cfg_now;
  run_cfg_t   run_q;
  ref_state_e state_q;
  ref_t       wait_q;
  ref_t       edge_q;
  ref_t       age_q;
  ref_t       ack_age_q;
  ref_t       cycles_q;
  ref_t       unloaded_q;
  logic       taken_q;
  logic       pending_q;
  logic       request_q;
  logic       pass_q;
  logic       fail_q;
  logic       aborted_q;
  logic       either_q;
  lb_err_e    err_q;
  logic       abort_seen_q;

  ref_t       run_last;
  ref_t       run_total;
  row_t       row;
  row_t       row_next;
  logic       ref_busy;
  logic       end_reset;
  logic       end_abort;
  logic       ack_now;
  logic       end_timeout;
  logic       end_compare;
  logic       end_now;
  logic       start_now;

  always_comb begin
    cfg_now.shift_len = ref_t'(shift_len_i);
    cfg_now.divider   = ref_t'(divider_i);
    cfg_now.settle    = ref_t'(settle_i);
    cfg_now.capture   = ref_t'(capture_i);
    cfg_now.patterns  = ref_t'(patterns_i);
    cfg_now.timeout   = ref_t'(timeout_i);
  end

  assign run_last    = last_edge(run_q);
  assign run_total   = run_length(run_q);
  assign row         = row_at(run_q, edge_q);
  assign row_next    = row_at(run_q, edge_q + ref_t'(1));

  // A slice reset and an abort in the same edge may end the run either way
  assign ref_busy    = (state_q == RefWait) || (state_q == RefRun);
  assign end_reset   = ref_busy && (slice_in_reset_i || pending_q);
  assign end_abort   = ref_busy && abort_i;
  assign ack_now     = (state_q == RefWait) && quiesce_ack_i && !end_reset && !end_abort;
  assign end_timeout = (state_q == RefWait) && !quiesce_ack_i && (wait_q == run_q.timeout);
  assign end_compare = (state_q == RefRun) && (edge_q == run_last + ref_t'(1));
  assign end_now     = end_reset || end_abort || end_timeout || end_compare;
  assign start_now   = start_i && !ref_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q        <= '0;
      state_q      <= RefIdle;
      wait_q       <= '0;
      edge_q       <= '0;
      age_q        <= '0;
      ack_age_q    <= '0;
      cycles_q     <= '0;
      unloaded_q   <= '0;
      taken_q      <= 1'b0;
      pending_q    <= 1'b0;
      request_q    <= 1'b0;
      pass_q       <= 1'b0;
      fail_q       <= 1'b0;
      aborted_q    <= 1'b0;
      either_q     <= 1'b0;
      err_q        <= LbErrNone;
      abort_seen_q <= 1'b0;
    end else begin
      pending_q    <= 1'b0;
      abort_seen_q <= end_abort;
      age_q        <= age_q + ref_t'(ref_busy);

      case (state_q)
        RefWait: begin
          wait_q <= wait_q + ref_t'(1);
          if (end_now) begin
            state_q <= RefEnd;
          end else if (ack_now) begin
            state_q   <= RefRun;
            edge_q    <= ref_t'(1);
            ack_age_q <= age_q;
            taken_q   <= 1'b1;
          end
        end

        RefRun: begin
          edge_q     <= edge_q + ref_t'(1);
          cycles_q   <= cycles_q + ref_t'(1);
          unloaded_q <= row_next.unloaded;
          if (end_now) begin
            state_q <= RefEnd;
          end
        end

        RefEnd: begin
          state_q   <= RefIdle;
          request_q <= 1'b0;
          if (taken_q) begin
            cycles_q <= cycles_q + ref_t'(1);
          end
        end

        default: ;
      endcase

      // Outcome
      if (end_now) begin
        pass_q <= end_compare && !end_reset && !end_abort && (misr_i == expect_i);
        fail_q <= end_compare && !end_reset && !end_abort && (misr_i != expect_i);
        aborted_q <= end_abort && !end_reset;
        either_q <= end_abort && end_reset;
        err_q     <= end_reset ? LbErrSliceReset :
                     (end_timeout && !end_abort) ? LbErrTimeout : LbErrNone;
      end

      // Start: e0 is the start edge when the slice is already taken
      if (start_now) begin
        run_q      <= cfg_now;
        wait_q     <= ref_t'(1);
        age_q      <= ref_t'(1);
        ack_age_q  <= '0;
        cycles_q   <= '0;
        unloaded_q <= '0;
        pending_q  <= slice_in_reset_i;
        pass_q     <= 1'b0;
        fail_q     <= 1'b0;
        aborted_q  <= 1'b0;
        either_q   <= 1'b0;
        err_q      <= LbErrNone;
        if (slice_taken_i) begin
          state_q   <= RefRun;
          edge_q    <= ref_t'(1);
          taken_q   <= 1'b1;
          request_q <= 1'b0;
        end else begin
          state_q   <= RefWait;
          edge_q    <= '0;
          taken_q   <= 1'b0;
          request_q <= 1'b1;
        end
      end
    end
  end

  // Expected outputs of this cycle
  logic         exp_busy;
  logic         exp_done;
  logic         exp_take;
  lb_phase_e    exp_phase;
  logic         exp_pulse;
  lb_scan_ctl_t exp_ctl;
  logic         outcome_ok;
  logic         normal_end;
  logic         normal_end_q;
  ref_t         length_q;

  assign exp_busy = ref_busy;
  assign exp_done = state_q == RefEnd;
  assign exp_take = (state_q == RefRun) && (edge_q == ref_t'(1));
  // PHASE holds the compare through the done cycle of a run that reached it
  assign exp_phase = (state_q == RefWait) ? LbPhaseQuiesce :
                     (state_q == RefRun) ? row.phase :
                     ((state_q == RefEnd) && (pass_q || fail_q)) ? LbPhaseCompare : LbPhaseIdle;
  assign exp_pulse = (state_q == RefRun) && row.pulse;
  assign exp_ctl = (state_q == RefRun) ? row.ctl : '0;

  assign outcome_ok = (status_o.pass == pass_q) && (status_o.fail == fail_q) &&
      (either_q ? ((status_o.aborted && (status_o.err == LbErrNone)) ||
                   (!status_o.aborted && (status_o.err == LbErrSliceReset)))
                : ((status_o.aborted == aborted_q) && (status_o.err == err_q)));

  // A run that reached its compare
  assign normal_end = status_o.done && (status_o.pass || status_o.fail);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      normal_end_q <= 1'b0;
      length_q     <= '0;
    end else begin
      normal_end_q <= normal_end;
      length_q     <= run_total;
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  logic chk_busy;
  logic chk_done;
  logic chk_outcome;
  logic chk_take;
  logic chk_request;
  logic chk_pulse;
  logic chk_scan;
  logic chk_phase;
  logic chk_patterns;
  logic chk_cycles;
  logic chk_done_edge;
  logic chk_length;
  logic chk_abort;
  logic chk_timeout;
  logic chk_progress;

  assign chk_busy = status_o.busy == exp_busy;
  assign chk_done = status_o.done == exp_done;
  assign chk_outcome = outcome_ok;
  assign chk_take = take == exp_take;
  assign chk_request = quiesce_req_o == request_q;
  assign chk_pulse = pulse == exp_pulse;
  assign chk_scan = scan_ctl == exp_ctl;
  assign chk_phase = status_o.phase == exp_phase;
  assign chk_patterns = status_o.patterns_done == PatternW'(unloaded_q);
  assign chk_cycles = status_o.cycles == CycleW'(cycles_q);
  assign chk_done_edge = !normal_end || (taken_q && (edge_q == run_total));
  assign chk_length = !normal_end_q || (status_o.cycles == CycleW'(length_q));
  assign chk_abort     = !abort_seen_q || (status_o.done && !pulse && !scan_ctl.scan_en &&
      !status_o.pass && !status_o.fail && (status_o.aborted || (status_o.err == LbErrSliceReset)));
  assign chk_timeout   = !(status_o.done && (status_o.err == LbErrTimeout)) ||
      (!taken_q && (age_q == run_q.timeout + ref_t'(1)));
  assign chk_progress = !status_o.busy || (age_q <= run_q.timeout + run_last + ref_t'(1));

`ifdef FORMAL
  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  logic    init_q = 1'b1;
  logic    live_q;
  lb_cfg_t cfg_last_q;

  always_ff @(posedge clk_i) begin
    init_q     <= 1'b0;
    live_q     <= rst_ni;
    cfg_last_q <= cfg;
  end

  // Small sizes, the register file's start contract and a stable
  // configuration from the cycle elapsed the start to the end of the run
  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
    if (!rst_ni) begin
      assume (!start_i && !abort_i);
    end
    assume ((patterns_i >= PatternW'(1)) && (patterns_i <= PatternW'(MaxPatterns)));
    assume ((shift_len_i >= ShiftLenW'(1)) && (shift_len_i <= ShiftLenW'(ProofShift)));
    assume (divider_valid(divider_i) && (divider_i <= DividerW'(ProofDivider)));
    assume ((capture_i >= CaptureW'(1)) && (capture_i <= CaptureW'(ProofCapture)));
    assume ((settle_i >= SettleW'(MinSettle)) && (settle_i <= SettleW'(ProofSettle)));
    assume ((timeout_i >= TimeoutW'(1)) && (timeout_i <= TimeoutW'(ProofTimeout)));
    if (start_i) begin
      assume (state_q == RefIdle);
      assume (!init_q && live_q && (cfg == cfg_last_q));
    end
    if (ref_busy) begin
      assume (cfg_now == run_q);
      assume (init_q || (cfg == cfg_last_q));
    end
  end

  // ---------------------------------------------------------------------------
  // Induction invariants
  // ---------------------------------------------------------------------------
  // The reference stays inside its run, and the sequencer's phase, step,
  // divider and count registers hold the values of the reference's edge.
  logic ref_cfg_ok;
  logic ref_wait_ok;
  logic ref_run_ok;
  logic ref_end_ok;
  logic ref_outcome_ok;
  logic ref_ok;
  logic run_edge_ok;
  logic run_count_ok;
  logic end_taken_ok;
  logic end_untaken_ok;
  logic outcome_clear_ok;
  logic outcome_held_ok;
  ref_t exp_left;
  logic [2:0] exp_div_left;

  assign ref_cfg_ok =
      ((state_q == RefIdle) && !pass_q && !fail_q) ||
      ((run_q.shift_len >= ref_t'(1)) && (run_q.shift_len <= ref_t'(ProofShift)) &&
       ((run_q.divider == ref_t'(1)) || (run_q.divider == ref_t'(2)) ||
        (run_q.divider == ref_t'(4)) || (run_q.divider == ref_t'(8))) &&
       (run_q.divider <= ref_t'(ProofDivider)) &&
       (run_q.settle >= ref_t'(MinSettle)) && (run_q.settle <= ref_t'(ProofSettle)) &&
       (run_q.capture >= ref_t'(1)) && (run_q.capture <= ref_t'(ProofCapture)) &&
       (run_q.patterns >= ref_t'(1)) && (run_q.patterns <= ref_t'(MaxPatterns)) &&
       (run_q.timeout >= ref_t'(1)) && (run_q.timeout <= ref_t'(ProofTimeout)));

  assign ref_wait_ok =
      (state_q != RefWait) ||
      ((wait_q >= ref_t'(1)) && (wait_q <= run_q.timeout) && (age_q == wait_q) && !taken_q &&
       (cycles_q == '0) && (unloaded_q == '0) && (!pending_q || (wait_q == ref_t'(1))));

  assign run_edge_ok = (edge_q >= ref_t'(1)) && (edge_q <= run_last + ref_t'(1)) && taken_q;
  assign run_count_ok = (ack_age_q <= run_q.timeout) && (age_q == ack_age_q + edge_q) &&
      (cycles_q == edge_q - ref_t'(1)) && (unloaded_q == row.unloaded);
  assign ref_run_ok = (state_q != RefRun) ||
      (run_edge_ok && run_count_ok && (!pending_q || (edge_q == ref_t'(1))));

  assign end_taken_ok = (edge_q >= ref_t'(2)) && (edge_q <= run_last + ref_t'(2)) &&
      (cycles_q == edge_q - ref_t'(1)) && (age_q == ack_age_q + edge_q);
  assign end_untaken_ok = (cycles_q == '0) && (unloaded_q == '0) &&
      (age_q <= run_q.timeout + ref_t'(1));
  assign ref_end_ok = (ref_busy || !pending_q) && (!abort_seen_q || (state_q == RefEnd)) &&
      ((state_q != RefEnd) || (taken_q ? end_taken_ok : end_untaken_ok));

  assign outcome_clear_ok = !pass_q && !fail_q && !aborted_q && !either_q && (err_q == LbErrNone);
  assign outcome_held_ok = !ref_busy && taken_q && (unloaded_q == run_q.patterns) &&
      (cycles_q == run_total - ref_t'(state_q == RefEnd));
  assign ref_outcome_ok = (!ref_busy || outcome_clear_ok) &&
      (!either_q || (!aborted_q && (err_q == LbErrSliceReset) && !pass_q && !fail_q)) &&
      (!normal_end_q ||
       ((state_q == RefIdle) && (length_q == run_total) && (cycles_q == length_q))) &&
      (!(pass_q || fail_q) || outcome_held_ok);

  assign ref_ok = ref_cfg_ok && ref_wait_ok && ref_run_ok && ref_end_ok && ref_outcome_ok;

  assign exp_left = (state_q == RefWait) ? run_q.timeout - wait_q : row.left;
  assign exp_div_left = (state_q == RefRun) ? row.div_left : '0;

  logic copies_ok;
  logic steps_ok;
  logic counts_ok;

  assign copies_ok = !ref_busy ||
      ((u_seq.timeout_steps_q.left == TimeoutW'(run_q.timeout - ref_t'(1))) &&
       (u_seq.timeout_steps_q.last == (run_q.timeout == ref_t'(1))) &&
       (u_seq.timeout_steps_q.next_last == (run_q.timeout == ref_t'(2))) &&
       (u_seq.shift_steps_q.left == TimeoutW'(run_q.shift_len - ref_t'(1))) &&
       (u_seq.shift_steps_q.last == (run_q.shift_len == ref_t'(1))) &&
       (u_seq.shift_steps_q.next_last == (run_q.shift_len == ref_t'(2))) &&
       (u_seq.settle_steps_q.left == TimeoutW'(run_q.settle - ref_t'(1))) &&
       (u_seq.settle_steps_q.last == (run_q.settle == ref_t'(1))) &&
       (u_seq.settle_steps_q.next_last == (run_q.settle == ref_t'(2))) &&
       (u_seq.capture_steps_q.left == TimeoutW'(run_q.capture - ref_t'(1))) &&
       (u_seq.capture_steps_q.last == (run_q.capture == ref_t'(1))) &&
       (u_seq.capture_steps_q.next_last == (run_q.capture == ref_t'(2))) &&
       (u_seq.divider_left_q == 3'(run_q.divider - ref_t'(1))) &&
       (u_seq.divider_one_q == (run_q.divider == ref_t'(1))));

  assign steps_ok = !ref_busy ||
      ((u_seq.phase_q == exp_phase) &&
       (u_seq.step_q.left == TimeoutW'(exp_left)) &&
       (u_seq.step_q.last == (exp_left == '0)) &&
       (u_seq.step_q.next_last == (exp_left == ref_t'(1))) &&
       (u_seq.div_left_q == exp_div_left) &&
       (u_seq.div_end_q == (exp_div_left == '0)) &&
       (u_seq.reset_pending_q == pending_q) &&
       (!((row.phase == LbPhaseCapture) || (row.phase == LbPhaseRelax) ||
          (row.phase == LbPhaseUnload)) || (state_q != RefRun) ||
        ((u_seq.pattern_last_q == (row.pattern == run_q.patterns - ref_t'(1))) &&
         (u_seq.patterns_next_q == PatternW'(row.unloaded + ref_t'(1))))));

  assign counts_ok =
      (u_seq.count_q == ((state_q == RefRun) || ((state_q == RefEnd) && taken_q))) &&
      (u_seq.cycle_low_full_q == (u_seq.cycle_low_q == '1)) &&
      (u_seq.pulse_q == exp_pulse) && (u_seq.take_q == exp_take);

  RefRange_A :
  assert property (@(posedge clk_i) init_q || !rst_ni || ref_ok);
  Copies_A :
  assert property (@(posedge clk_i) init_q || !rst_ni || copies_ok);
  Steps_A :
  assert property (@(posedge clk_i) init_q || !rst_ni || steps_ok);
  Counts_A :
  assert property (@(posedge clk_i) init_q || !rst_ni || counts_ok);

  // ---------------------------------------------------------------------------
  // Proof obligations
  // ---------------------------------------------------------------------------
  Busy_A :
  assert property (@(posedge clk_i) init_q || !rst_ni || chk_busy);
  Done_A :
  assert property (@(posedge clk_i) init_q || !rst_ni || chk_done);
  Outcome_A :
  assert property (@(posedge clk_i) init_q || !rst_ni || chk_outcome);
  Take_A :
  assert property (@(posedge clk_i) init_q || !rst_ni || chk_take);
  Request_A :
  assert property (@(posedge clk_i) init_q || !rst_ni || chk_request);
  Pulse_A :
  assert property (@(posedge clk_i) init_q || !rst_ni || chk_pulse);
  ScanCtl_A :
  assert property (@(posedge clk_i) init_q || !rst_ni || chk_scan);
  Phase_A :
  assert property (@(posedge clk_i) init_q || !rst_ni || chk_phase);
  Patterns_A :
  assert property (@(posedge clk_i) init_q || !rst_ni || chk_patterns);
  Cycles_A :
  assert property (@(posedge clk_i) init_q || !rst_ni || chk_cycles);
  DoneEdge_A :
  assert property (@(posedge clk_i) init_q || !rst_ni || chk_done_edge);
  Length_A :
  assert property (@(posedge clk_i) init_q || !rst_ni || chk_length);
  Abort_A :
  assert property (@(posedge clk_i) init_q || !rst_ni || chk_abort);
  Timeout_A :
  assert property (@(posedge clk_i) init_q || !rst_ni || chk_timeout);
  Progress_A :
  assert property (@(posedge clk_i) init_q || !rst_ni || chk_progress);

  // Reachability of the ends, so the proof is not vacuous
  Pass_C :
  cover property (@(posedge clk_i) !init_q && rst_ni && normal_end && status_o.pass &&
                  (run_q.patterns == ref_t'(2)) && (run_q.divider == ref_t'(2)) &&
                  (ack_age_q == ref_t'(2)));
  AbortLoad_C :
  cover property (@(posedge clk_i) !init_q && rst_ni && abort_seen_q && taken_q &&
                  (status_o.patterns_done == PatternW'(1)));
  Timeout_C :
  cover property (@(posedge clk_i) !init_q && rst_ni && status_o.done &&
                  (status_o.err == LbErrTimeout) && (run_q.timeout == ref_t'(ProofTimeout)));

  assign checks_o = '0;
  assign errors_o = '0;
`else
  // ---------------------------------------------------------------------------
  // Concurrent form for simulation
  // ---------------------------------------------------------------------------
  // Counters read by the testbench, so a failed check fails the test
  logic [31:0] checks_q = '0;
  logic [31:0] errors_q = '0;

  always @(posedge clk_i) begin
    if (rst_ni && status_o.done) begin
      checks_q <= checks_q + 32'd1;
    end
  end

  `define BGW_CHECK(name, prop) \
    name: assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
      else begin errors_q <= errors_q + 32'd1; $error("%m: assertion %s failed", `"name`"); end

  `BGW_CHECK(Busy_A, chk_busy)
  `BGW_CHECK(Done_A, chk_done)
  `BGW_CHECK(Outcome_A, chk_outcome)
  `BGW_CHECK(Take_A, chk_take)
  `BGW_CHECK(Request_A, chk_request)
  `BGW_CHECK(Pulse_A, chk_pulse)
  `BGW_CHECK(ScanCtl_A, chk_scan)
  `BGW_CHECK(Phase_A, chk_phase)
  `BGW_CHECK(Patterns_A, chk_patterns)
  `BGW_CHECK(Cycles_A, chk_cycles)
  `BGW_CHECK(DoneEdge_A, chk_done_edge)
  `BGW_CHECK(Length_A, chk_length)
  `BGW_CHECK(Abort_A, chk_abort)
  `BGW_CHECK(Timeout_A, chk_timeout)
  `BGW_CHECK(Progress_A, chk_progress)

  // The table reference covers MaxPatterns patterns
  `BGW_CHECK(RunSize_A, !start_now || (patterns_i <= PatternW'(MaxPatterns)))

  `undef BGW_CHECK

  assign checks_o = checks_q;
  assign errors_o = errors_q;
`endif

endmodule
