// =============================================================================
// bgw_sched.sv
// Session scheduler, repair commands and boot sequence
// =============================================================================

`include "bgw_assert.svh"

module bgw_sched
  import bgw_pkg::*;
#(
    parameter int unsigned RetestSatW = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Accepted commands from the register file
    input logic                 cmd_run_i,
    input logic                 cmd_load_i,
    input logic                 cmd_program_i,
    input logic                 cmd_abort_i,
    input logic                 image_refused_i,
    input logic                 repair_en_i,
    input logic [NumGroups-1:0] group_mask_i,
    input logic                 boot_en_i,

    // Status
    output logic                         busy_o,
    output logic                         done_o,
    output logic                         pass_o,
    output logic                         boot_done_o,
    output logic                         aborted_o,
    output logic     [       GroupW-1:0] group_o,
    output bgw_err_e                     err_code_o,
    output logic     [FuseEntryIdxW-1:0] err_entry_o,
    output logic                         sum_fault_o,
    output logic                         sum_repaired_o,
    output logic                         sum_irreparable_o,
    output logic     [   RetestSatW-1:0] sum_retests_o,
    output logic                         irq_done_o,
    output logic                         irq_error_o,
    output logic                         irq_irreparable_o,
    output logic                         bisr_done_o,
    output logic                         bisr_pass_o,

    // March engine
    output logic              start_valid_o,
    input  logic              start_ready_i,
    output logic [GroupW-1:0] start_group_o,
    output logic              abort_o,
    input  logic              march_busy_i,
    input  logic              req_active_i,
    input  logic              first_op_i,
    input  logic [GroupW-1:0] req_group_i,
    input  logic              req_marker_i,

    // Collection
    input logic [NumSlots-1:0] idle_free_i,
    input logic [NumSlots-1:0] eos_i,
    input logic [NumSlots-1:0] eos_abort_i,

    // Repair unit
    output logic                         rep_cmd_valid_o,
    input  logic                         rep_cmd_ready_i,
    output bgw_rep_cmd_e                 rep_cmd_o,
    output logic            [GroupW-1:0] rep_group_o,
    output logic                         rep_apply_o,
    input  logic                         rep_done_i,
    input  bgw_rep_status_t              rep_status_i
);

  localparam int unsigned QueueDepth = 2;
  localparam int unsigned QueueCntW = 2;
  localparam int unsigned SettleCycles = 3;
  localparam int unsigned SettleW = 2;
  localparam int unsigned RetestCap = NumMacros * (SpareRows + SpareIos);
  localparam int unsigned RetestCntW = $clog2(RetestCap + 1);

  typedef enum logic [1:0] {
    ModeIdle    = 2'd0,
    ModeLoad    = 2'd1,
    ModeRun     = 2'd2,
    ModeProgram = 2'd3
  } mode_e;

  typedef enum logic [2:0] {
    AbortNone       = 3'd0,
    AbortPulse      = 3'd1,
    AbortSettle     = 3'd2,
    AbortCleanStart = 3'd3,
    AbortDrain      = 3'd4,
    AbortRetest     = 3'd5
  } abort_e;

  typedef enum logic [1:0] {
    RepIdle = 2'd0,
    RepReq  = 2'd1,
    RepWait = 2'd2
  } rep_e;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic                             boot_armed_q;
  logic                             boot_start;
  logic                             busy_q;
  mode_e                            mode_q;
  logic                             boot_q;
  logic                             abort_q;
  abort_e                           abort_state_q;
  logic         [      SettleW-1:0] settle_q;
  logic                             apply_q;

  logic         [    NumGroups-1:0] remaining_q;
  logic         [    NumGroups-1:0] retest_q;
  logic         [   RetestCntW-1:0] retest_cnt_q;
  logic         [   RetestSatW-1:0] retest_run_q;
  logic                             run_irreparable_q;
  logic                             run_untested_q;

  logic                             done_q;
  logic                             pass_q;
  logic                             boot_done_q;
  logic                             aborted_q;
  logic         [       GroupW-1:0] group_q;
  bgw_err_e                         err_code_q;
  logic         [FuseEntryIdxW-1:0] err_entry_q;
  logic                             sum_fault_q;
  logic                             sum_repaired_q;
  logic                             bisr_done_q;
  logic                             bisr_pass_q;

  logic                             start_pending_q;
  logic         [       GroupW-1:0] start_group_q;
  logic                             start_retest_q;
  logic                             start_slot_q;
  logic         [              1:0] live_q;
  logic         [              1:0] live_retest_q;
  logic         [              1:0] req_cnt_q;
  logic         [              1:0] ret_cnt_q;

  rep_e                             rep_state_q;
  bgw_rep_cmd_e                     rep_cmd_q;
  logic         [       GroupW-1:0] rep_group_q;
  logic                             rep_apply_q;
  logic                             rep_retest_q;
  logic                             issued_q;

  logic                             load_end;
  logic                             program_end;
  logic                             run_end;
  logic                             abort_end;
  logic                             finish;
  logic                             boot_to_run;
  logic                             abort_retest;
  logic                             run_start;
  logic                             cmd_start;
  logic                             err_new;
  logic                             err_after;

  // ---------------------------------------------------------------------------
  // Boot request
  // ---------------------------------------------------------------------------
  // The block counts as busy in the first cycle after reset when boot_en_i is
  // high, so that a protected write in that cycle is refused.
  assign boot_start = boot_armed_q && boot_en_i;
  assign busy_o     = busy_q || boot_start;

  // ---------------------------------------------------------------------------
  // Returned markers
  // ---------------------------------------------------------------------------
  logic [NumSlots-1:0] eos_seen_q;
  logic                eos_abort_seen_q;
  logic                ret_session;
  logic                ret_abort;

  assign ret_session = &(eos_seen_q | eos_i);
  assign ret_abort   = eos_abort_seen_q || |(eos_i & eos_abort_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eos_seen_q       <= '0;
      eos_abort_seen_q <= 1'b0;
    end else if (ret_session) begin
      eos_seen_q       <= '0;
      eos_abort_seen_q <= 1'b0;
    end else begin
      eos_seen_q       <= eos_seen_q | eos_i;
      eos_abort_seen_q <= ret_abort;
    end
  end

  // ---------------------------------------------------------------------------
  // Prepared sessions, oldest first, until their marker returns
  // ---------------------------------------------------------------------------
  logic [QueueDepth-1:0][GroupW-1:0] prep_group_q;
  logic [QueueDepth-1:0]             prep_retest_q;
  logic [QueueDepth-1:0]             prep_started_q;
  logic                              prep_wr_q;
  logic                              prep_rd_q;
  logic [ QueueCntW-1:0]             prep_cnt_q;
  logic                              prep_push;
  logic                              prep_pop;
  logic [    GroupW-1:0]             prep_head;
  logic                              prep_head_retest;

  assign prep_pop = ret_session && (prep_cnt_q != '0);
  assign prep_head = prep_group_q[prep_rd_q];
  assign prep_head_retest = prep_retest_q[prep_rd_q];

  // ---------------------------------------------------------------------------
  // Closed sessions waiting for Merge or Abort
  // ---------------------------------------------------------------------------
  logic [QueueDepth-1:0][GroupW-1:0] closed_group_q;
  logic [QueueDepth-1:0]             closed_abort_q;
  logic [QueueDepth-1:0]             closed_apply_q;
  logic                              closed_wr_q;
  logic                              closed_rd_q;
  logic [ QueueCntW-1:0]             closed_cnt_q;
  logic                              closed_pop;

  // ---------------------------------------------------------------------------
  // Next group: queued retests first, then the mask in ascending order
  // ---------------------------------------------------------------------------
  logic [ NumGroups-1:0]             next_pool;
  logic                              next_is_retest;
  logic [    GroupW-1:0]             next_group;

  assign next_is_retest = |retest_q;
  assign next_pool      = next_is_retest ? retest_q : remaining_q;

  always_comb begin
    next_group = '0;
    for (int g = NumGroups - 1; g >= 0; g--) begin
      if (next_pool[g]) begin
        next_group = GroupW'(g);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Repair command issue
  // ---------------------------------------------------------------------------
  logic rep_done;
  logic want_load;
  logic want_program;
  logic want_close;
  logic want_prepare;
  logic issue;
  logic start_fire;
  logic prep_fail;

  assign rep_done   = rep_done_i && ((rep_state_q == RepWait) ||
                                     ((rep_state_q == RepReq) && rep_cmd_ready_i));
  assign start_fire = start_valid_o && start_ready_i;

  // An abort taken in the cycle a load or programming would be issued wins
  assign want_load = (mode_q == ModeLoad) && !issued_q && !abort_q && !cmd_abort_i;
  assign want_program = (mode_q == ModeProgram) && !issued_q && !abort_q && !cmd_abort_i;
  assign want_close = closed_cnt_q != '0;
  assign want_prepare = (mode_q == ModeRun) && (!abort_q || abort_retest) && !start_pending_q
                     && (prep_cnt_q < QueueCntW'(QueueDepth)) && (closed_cnt_q == '0)
                     && (&idle_free_i) && (|next_pool);

  assign issue = (rep_state_q == RepIdle)
              && (want_load || want_program || want_close || want_prepare);

  // A preparation that failed its chain update opened no bank, so its group
  // is left out of the run as if it had not been in the mask.
  assign prep_fail = rep_done && (rep_cmd_q == RepCmdPrepare) && rep_status_i.err;
  assign prep_push = rep_done && (rep_cmd_q == RepCmdPrepare) && !rep_status_i.err;
  assign closed_pop = rep_done && ((rep_cmd_q == RepCmdMerge) || (rep_cmd_q == RepCmdAbort));

  // ---------------------------------------------------------------------------
  // Merge outcome
  // ---------------------------------------------------------------------------
  logic merge_done;
  logic queue_retest;

  assign merge_done = rep_done && (rep_cmd_q == RepCmdMerge);
  // A merge taken before an abort still queues its retest, because every
  // soft repair is retested. Merges taken after it never apply spares.
  assign queue_retest = merge_done && rep_apply_q && rep_status_i.new_spares
                     && !rep_status_i.err && (retest_cnt_q < RetestCntW'(RetestCap));

  // ---------------------------------------------------------------------------
  // Abort sequence
  // ---------------------------------------------------------------------------
  logic live_now;
  logic marker_live;
  logic cur_retest;
  logic settled;
  logic abort_run;
  logic prepare_busy;

  // A session whose marker is on the request this cycle has already ended,
  // and the engine then holds the one behind it
  assign marker_live = req_marker_i && (live_q != '0);
  assign live_now = (live_q > 2'(req_marker_i));
  assign cur_retest = marker_live ? live_retest_q[1] : live_retest_q[0];
  assign prepare_busy = (rep_state_q != RepIdle) && (rep_cmd_q == RepCmdPrepare);
  assign settled = (settle_q == '0) && !march_busy_i && !req_active_i
                && (req_cnt_q == ret_cnt_q) && !prepare_busy;
  assign abort_retest = abort_state_q == AbortRetest;
  assign abort_run = cmd_abort_i && busy_o && !abort_q && ((mode_q == ModeRun) || boot_to_run);

  logic pulse_fire;
  logic chain_arm;
  logic chain_fire;
  logic chain_armed_q;
  logic clean_fire;

  // Stop the running session unless it is a retest
  assign pulse_fire = (abort_state_q == AbortPulse) && live_now && !cur_retest;

  // A retest keeps running. A session that is not a retest and waits behind
  // it in the engine is aborted in the cycle after the retest's last
  // operation, because the engine chains it in without a gap and any earlier
  // abort would stop the retest.
  assign chain_arm = (abort_state_q == AbortPulse) && live_now && cur_retest && !marker_live
                  && (live_q == 2'd2) && !live_retest_q[1];
  assign chain_fire = chain_armed_q && marker_live;

  // A leftover session that is not a retest is aborted in the cycle the
  // engine takes it, so the engine issues none of its operations
  assign clean_fire = (abort_state_q == AbortCleanStart) && start_fire && !start_retest_q;
  assign abort_o = pulse_fire || chain_fire || clean_fire;

  // ---------------------------------------------------------------------------
  // End of a command
  // ---------------------------------------------------------------------------
  assign load_end    = (mode_q == ModeLoad)
                    && ((rep_done && (rep_cmd_q == RepCmdLoad)) ||
                        (abort_q && !issued_q && (rep_state_q == RepIdle)));
  assign program_end = (mode_q == ModeProgram)
                    && ((rep_done && (rep_cmd_q == RepCmdProgram)) ||
                        (abort_q && !issued_q && (rep_state_q == RepIdle)));
  assign run_end     = (mode_q == ModeRun) && !abort_q && (rep_state_q == RepIdle)
                    && (prep_cnt_q == '0) && (closed_cnt_q == '0) && !start_pending_q
                    && (remaining_q == '0) && (retest_q == '0);
  assign abort_end   = (mode_q == ModeRun)
                    && ((abort_state_q == AbortDrain) || abort_retest)
                    && (rep_state_q == RepIdle) && (prep_cnt_q == '0)
                    && (closed_cnt_q == '0) && !start_pending_q && (retest_q == '0);

  assign boot_to_run = load_end && boot_q && !abort_q;
  assign finish = (load_end && !boot_to_run) || program_end || run_end || abort_end;
  assign run_start = cmd_run_i || boot_to_run;
  assign cmd_start = cmd_run_i || cmd_load_i || cmd_program_i || boot_start;

  assign err_new = rep_done && rep_status_i.err && (err_code_q == ErrNone);
  assign err_after = (err_code_q != ErrNone) || (rep_done && rep_status_i.err);

  // ---------------------------------------------------------------------------
  // Control registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      boot_armed_q  <= 1'b1;
      busy_q        <= 1'b0;
      mode_q        <= ModeIdle;
      boot_q        <= 1'b0;
      abort_q       <= 1'b0;
      abort_state_q <= AbortNone;
      settle_q      <= '0;
      chain_armed_q <= 1'b0;
      apply_q       <= 1'b0;
      issued_q      <= 1'b0;
    end else begin
      boot_armed_q <= 1'b0;

      // Command start and end
      if (cmd_start) begin
        busy_q   <= 1'b1;
        issued_q <= 1'b0;
      end
      if (boot_start || cmd_load_i) begin
        mode_q <= ModeLoad;
        boot_q <= boot_start;
      end
      if (cmd_program_i) begin
        mode_q <= ModeProgram;
      end
      if (run_start) begin
        mode_q  <= ModeRun;
        apply_q <= boot_q || repair_en_i;
      end
      if (issue && (want_load || want_program)) begin
        issued_q <= 1'b1;
      end
      if (finish) begin
        busy_q        <= 1'b0;
        mode_q        <= ModeIdle;
        boot_q        <= 1'b0;
        abort_q       <= 1'b0;
        abort_state_q <= AbortNone;
      end

      // Abort
      if (cmd_abort_i && busy_o && !finish) begin
        abort_q <= 1'b1;
      end
      if (chain_arm) begin
        chain_armed_q <= 1'b1;
      end else if (chain_fire || finish) begin
        chain_armed_q <= 1'b0;
      end
      if (abort_run && !finish) begin
        abort_state_q <= AbortPulse;
      end
      unique case (abort_state_q)
        AbortPulse: begin
          abort_state_q <= AbortSettle;
          settle_q      <= SettleW'(SettleCycles);
        end
        AbortSettle: begin
          if (settle_q != '0) begin
            settle_q <= settle_q - SettleW'(1);
          end else if (settled) begin
            abort_state_q <= (prep_cnt_q != '0) ? AbortCleanStart : AbortDrain;
          end
        end
        AbortCleanStart: begin
          if (start_fire) begin
            abort_state_q <= AbortSettle;
            settle_q      <= SettleW'(SettleCycles);
          end
        end
        AbortDrain: begin
          if (retest_q != '0) begin
            abort_state_q <= AbortRetest;
          end
        end
        default: ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Session start and marker accounting
  // ---------------------------------------------------------------------------
  logic       clean_enter;
  logic       retest_start;
  logic [1:0] live_retest_d;
  logic       live_slot;

  // A retest dropped by the engine's abort and started again is counted once
  assign retest_start = start_fire && start_retest_q && !prep_started_q[start_slot_q];

  // Retest flags of the sessions in the engine, oldest in bit 0
  assign live_slot = (live_q - 2'(marker_live)) != 2'd0;

  always_comb begin
    live_retest_d = live_retest_q;
    if (marker_live) begin
      live_retest_d = {1'b0, live_retest_q[1]};
    end
    if (start_fire) begin
      live_retest_d[live_slot] = start_retest_q;
    end
  end

  // A prepared session that never ran still holds an open collection bank.
  // It is started again, and unless it is a retest it is aborted in the cycle
  // it starts, so that its abort marker closes that bank before the block
  // goes idle.
  assign clean_enter = (abort_state_q == AbortSettle) && (settle_q == '0) && settled
                    && (prep_cnt_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_pending_q <= 1'b0;
      start_group_q   <= '0;
      start_retest_q  <= 1'b0;
      start_slot_q    <= 1'b0;
      live_q          <= '0;
      live_retest_q   <= '0;
      req_cnt_q       <= '0;
      ret_cnt_q       <= '0;
      group_q         <= '0;
      retest_run_q    <= '0;
    end else begin
      if (start_fire) begin
        start_pending_q <= 1'b0;
      end
      if (first_op_i) begin
        group_q <= req_group_i;
      end
      if (run_start) begin
        retest_run_q <= '0;
      end else if (retest_start && (retest_run_q != '1)) begin
        retest_run_q <= retest_run_q + RetestSatW'(1);
      end
      if (prep_push && (!abort_q || abort_retest)) begin
        start_pending_q <= 1'b1;
        start_group_q   <= rep_group_q;
        start_retest_q  <= rep_retest_q;
        start_slot_q    <= prep_wr_q;
      end
      if (abort_run) begin
        start_pending_q <= 1'b0;
      end
      if (clean_enter) begin
        start_pending_q <= 1'b1;
        start_group_q   <= prep_head;
        start_retest_q  <= prep_head_retest;
        start_slot_q    <= prep_rd_q;
      end

      if ((abort_state_q == AbortSettle) && (settle_q == '0) && settled) begin
        live_q <= '0;
      end else begin
        live_q <= live_q + 2'(start_fire) - 2'(req_marker_i && (live_q != '0));
      end
      live_retest_q <= live_retest_d;
      req_cnt_q <= req_cnt_q + 2'(req_marker_i);
      ret_cnt_q <= ret_cnt_q + 2'(ret_session);
    end
  end

  assign start_valid_o = start_pending_q;
  assign start_group_o = start_group_q;

  // ---------------------------------------------------------------------------
  // Session queues
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prep_group_q   <= '0;
      prep_retest_q  <= '0;
      prep_started_q <= '0;
      prep_wr_q      <= 1'b0;
      prep_rd_q      <= 1'b0;
      prep_cnt_q     <= '0;
      closed_group_q <= '0;
      closed_abort_q <= '0;
      closed_apply_q <= '0;
      closed_wr_q    <= 1'b0;
      closed_rd_q    <= 1'b0;
      closed_cnt_q   <= '0;
    end else begin
      if (start_fire) begin
        prep_started_q[start_slot_q] <= 1'b1;
      end
      if (prep_push) begin
        prep_group_q[prep_wr_q]   <= rep_group_q;
        prep_retest_q[prep_wr_q]  <= rep_retest_q;
        prep_started_q[prep_wr_q] <= 1'b0;
        prep_wr_q                 <= !prep_wr_q;
      end
      if (prep_pop) begin
        prep_rd_q                   <= !prep_rd_q;
        closed_group_q[closed_wr_q] <= prep_head;
        closed_abort_q[closed_wr_q] <= ret_abort;
        closed_apply_q[closed_wr_q] <= apply_q && !abort_q;
        closed_wr_q                 <= !closed_wr_q;
      end
      if (closed_pop) begin
        closed_rd_q <= !closed_rd_q;
      end
      prep_cnt_q   <= prep_cnt_q + QueueCntW'(prep_push) - QueueCntW'(prep_pop);
      closed_cnt_q <= closed_cnt_q + QueueCntW'(prep_pop) - QueueCntW'(closed_pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Repair command port
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rep_state_q  <= RepIdle;
      rep_cmd_q    <= RepCmdLoad;
      rep_group_q  <= '0;
      rep_apply_q  <= 1'b0;
      rep_retest_q <= 1'b0;
    end else begin
      unique case (rep_state_q)
        RepIdle: begin
          if (issue) begin
            rep_state_q  <= RepReq;
            rep_apply_q  <= 1'b0;
            rep_retest_q <= 1'b0;
            if (want_load) begin
              rep_cmd_q <= RepCmdLoad;
            end else if (want_program) begin
              rep_cmd_q <= RepCmdProgram;
            end else if (want_close) begin
              rep_cmd_q   <= closed_abort_q[closed_rd_q] ? RepCmdAbort : RepCmdMerge;
              rep_group_q <= closed_group_q[closed_rd_q];
              rep_apply_q <= closed_apply_q[closed_rd_q];
            end else begin
              rep_cmd_q    <= RepCmdPrepare;
              rep_group_q  <= next_group;
              rep_retest_q <= next_is_retest;
            end
          end
        end
        RepReq: begin
          if (rep_done) begin
            rep_state_q <= RepIdle;
          end else if (rep_cmd_ready_i) begin
            rep_state_q <= RepWait;
          end
        end
        RepWait: begin
          if (rep_done) begin
            rep_state_q <= RepIdle;
          end
        end
        default: rep_state_q <= RepIdle;
      endcase
    end
  end

  assign rep_cmd_valid_o = rep_state_q == RepReq;
  assign rep_cmd_o       = rep_cmd_q;
  assign rep_group_o     = rep_group_q;
  assign rep_apply_o     = rep_apply_q;

  // ---------------------------------------------------------------------------
  // Group queues of the run
  // ---------------------------------------------------------------------------
  logic [NumGroups-1:0] next_onehot;

  assign next_onehot = NumGroups'(1) << next_group;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remaining_q  <= '0;
      retest_q     <= '0;
      retest_cnt_q <= '0;
    end else begin
      // Retests are always empty between commands, so a run start leaves
      // retest_q alone and keeps the command decode off its input.
      if (run_start) begin
        remaining_q  <= boot_q ? '1 : group_mask_i;
        retest_cnt_q <= '0;
      end else begin
        if (issue && !want_load && !want_program && !want_close && !next_is_retest) begin
          remaining_q <= remaining_q & ~next_onehot;
        end
        if (queue_retest) begin
          retest_cnt_q <= retest_cnt_q + RetestCntW'(1);
        end
        if (abort_q) begin
          remaining_q <= '0;
        end
      end

      if (issue && !want_load && !want_program && !want_close && next_is_retest) begin
        retest_q <= retest_q & ~next_onehot;
      end
      if (queue_retest) begin
        retest_q <= retest_q | (NumGroups'(1) << rep_group_q);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Status, summary and interrupt events
  // ---------------------------------------------------------------------------
  logic run_finish;

  assign run_finish = finish && (mode_q == ModeRun);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q            <= 1'b0;
      pass_q            <= 1'b0;
      boot_done_q       <= 1'b0;
      aborted_q         <= 1'b0;
      err_code_q        <= ErrNone;
      err_entry_q       <= '0;
      sum_fault_q       <= 1'b0;
      sum_repaired_q    <= 1'b0;
      run_irreparable_q <= 1'b0;
      run_untested_q    <= 1'b0;
      bisr_done_q       <= 1'b0;
      bisr_pass_q       <= 1'b0;
    end else begin
      if (cmd_start) begin
        done_q      <= 1'b0;
        aborted_q   <= 1'b0;
        err_code_q  <= ErrNone;
        err_entry_q <= '0;
      end
      if (run_start) begin
        pass_q            <= 1'b0;
        sum_fault_q       <= 1'b0;
        sum_repaired_q    <= 1'b0;
        run_irreparable_q <= 1'b0;
        run_untested_q    <= 1'b0;
      end
      if (prep_fail) begin
        run_untested_q <= 1'b1;
      end
      if (image_refused_i) begin
        err_code_q  <= ErrImageValid;
        err_entry_q <= '0;
      end
      if (err_new) begin
        err_code_q  <= rep_status_i.code;
        err_entry_q <= rep_status_i.entry;
      end
      if (merge_done) begin
        sum_fault_q       <= sum_fault_q | rep_status_i.any_fault;
        sum_repaired_q    <= sum_repaired_q | (rep_apply_q & rep_status_i.new_spares);
        run_irreparable_q <= run_irreparable_q | rep_status_i.irreparable;
      end
      if (finish) begin
        done_q    <= 1'b1;
        aborted_q <= abort_q;
        if (run_finish && !abort_q) begin
          pass_q <= !run_irreparable_q && !run_untested_q;
        end
        if (boot_q) begin
          boot_done_q <= 1'b1;
          bisr_done_q <= 1'b1;
          bisr_pass_q <= run_finish && !abort_q && !run_irreparable_q && !run_untested_q;
        end
      end
    end
  end

  assign irq_done_o        = finish;
  assign irq_error_o       = (finish && err_after) || image_refused_i;
  assign irq_irreparable_o = run_finish && run_irreparable_q;

  assign done_o            = done_q;
  assign pass_o            = pass_q;
  assign boot_done_o       = boot_done_q;
  assign aborted_o         = aborted_q;
  assign group_o           = group_q;
  assign err_code_o        = err_code_q;
  assign err_entry_o       = err_entry_q;
  assign sum_fault_o       = sum_fault_q;
  assign sum_repaired_o    = sum_repaired_q;
  assign sum_irreparable_o = run_irreparable_q;
  assign sum_retests_o     = retest_run_q;
  assign bisr_done_o       = bisr_done_q;
  assign bisr_pass_o       = bisr_pass_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `BGW_ASSERT(a_start_held,
              start_valid_o && !start_ready_i && !abort_run |=> start_valid_o && $stable
              (start_group_o), clk_i, rst_ni)
  `BGW_ASSERT(a_abort_pulse, abort_o |=> !abort_o, clk_i, rst_ni)
  `BGW_ASSERT(a_abort_no_start, abort_o && start_valid_o |-> clean_fire, clk_i, rst_ni)
  `BGW_ASSERT(a_clean_no_op, clean_fire |=> req_marker_i && !first_op_i, clk_i, rst_ni)
  `BGW_ASSERT(a_clean_engine_idle, clean_fire |-> !march_busy_i && !req_active_i, clk_i, rst_ni)
  `BGW_ASSERT(a_rep_held,
              rep_cmd_valid_o && !rep_cmd_ready_i && !rep_done_i |=> rep_cmd_valid_o && $stable
              (rep_cmd_o) && $stable(rep_group_o) && $stable(rep_apply_o), clk_i, rst_ni)
  `BGW_ASSERT(a_rep_one_command, rep_done_i |-> rep_state_q != RepIdle, clk_i, rst_ni)
  `BGW_ASSERT(a_rep_no_overlap,
              rep_cmd_valid_o && rep_cmd_ready_i && !rep_done_i |=> !rep_cmd_valid_o, clk_i, rst_ni)
  `BGW_ASSERT(a_prep_no_overflow, prep_push && !prep_pop |-> prep_cnt_q < QueueCntW'(QueueDepth),
              clk_i, rst_ni)
  `BGW_ASSERT(a_closed_no_overflow,
              prep_pop && !closed_pop |-> closed_cnt_q < QueueCntW'(QueueDepth), clk_i, rst_ni)
  `BGW_ASSERT(a_marker_has_session, ret_session |-> prep_cnt_q != '0, clk_i, rst_ni)
  `BGW_ASSERT(a_failed_prepare_no_start, prep_fail |=> !start_valid_o, clk_i, rst_ni)
  // Every prepared session waits for the engine, runs or has its marker in flight
  `BGW_ASSERT(
      a_prepared_sessions_accounted,
      (mode_q == ModeRun) && !abort_q |-> prep_cnt_q == 2'(2'(start_pending_q) + live_q + (req_cnt_q - ret_cnt_q)),
      clk_i, rst_ni)
  `BGW_ASSERT(a_marker_once_per_slot, (eos_i & eos_seen_q) == '0, clk_i, rst_ni)
  `BGW_ASSERT(
      a_retest_bound,
      !(merge_done && rep_apply_q && rep_status_i.new_spares && !rep_status_i.err && (retest_cnt_q >= RetestCntW'(RetestCap))),
      clk_i, rst_ni)
  `BGW_ASSERT(a_retest_empty_idle, !busy_q |-> retest_q == '0, clk_i, rst_ni)
  `BGW_ASSERT(a_no_session_when_idle, !busy_q |-> !start_valid_o && !rep_cmd_valid_o, clk_i, rst_ni)
  `BGW_ASSERT(a_abort_only_in_run, abort_o |-> mode_q == ModeRun, clk_i, rst_ni)
  `BGW_ASSERT(a_cmd_start_idle, cmd_start |-> !busy_q, clk_i, rst_ni)
  `BGW_ASSERT_KNOWN(a_start_known, start_valid_o, clk_i, rst_ni)
  `BGW_ASSERT_KNOWN(a_rep_valid_known, rep_cmd_valid_o, clk_i, rst_ni)
  `BGW_ASSERT_KNOWN(a_busy_known, busy_o, clk_i, rst_ni)

  `BGW_ASSERT(a_retest_never_aborted, prep_pop && ret_abort |-> !prep_head_retest, clk_i, rst_ni)
  `BGW_ASSERT(a_chain_not_retest, chain_fire |-> !cur_retest, clk_i, rst_ni)
  `BGW_ASSERT(a_chain_no_op, chain_fire |=> req_marker_i && !first_op_i, clk_i, rst_ni)
  `BGW_ASSERT(a_chain_behind_retest, chain_armed_q |-> live_q == 2'd2, clk_i, rst_ni)

  `BGW_COVER(c_back_to_back_start, start_fire && march_busy_i, clk_i, rst_ni)
  `BGW_COVER(c_retest_queued, queue_retest, clk_i, rst_ni)
  `BGW_COVER(c_prepare_failed_in_session, prep_fail && march_busy_i, clk_i, rst_ni)
  `BGW_COVER(c_abort_cleanup, clean_enter, clk_i, rst_ni)
  `BGW_COVER(c_abort_retest, abort_retest && start_fire, clk_i, rst_ni)
  `BGW_COVER(c_abort_during_retest, abort_run && live_now && cur_retest, clk_i, rst_ni)
  `BGW_COVER(c_abort_behind_retest, chain_fire, clk_i, rst_ni)
  `BGW_COVER(c_leftover_retest, (abort_state_q == AbortCleanStart) && start_fire && start_retest_q,
             clk_i, rst_ni)
  `BGW_COVER(c_leftover_retest_unstarted, retest_start && (abort_state_q == AbortCleanStart),
             clk_i, rst_ni)

endmodule
