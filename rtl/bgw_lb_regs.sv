// =============================================================================
// bgw_lb_regs.sv
// Logic test register file and run start
// =============================================================================

`include "bgw_assert.svh"

module bgw_lb_regs
  import bgw_pkg::*;
  import bgw_lb_pkg::*;
#(
    parameter logic [    LfsrW-1:0] BootSeed     = 64'h0000_0000_0000_0001,
    parameter logic [ PatternW-1:0] BootPatterns = 24'd1024,
    parameter logic [ShiftLenW-1:0] BootShiftLen = 11'd1024,
    parameter logic [ DividerW-1:0] BootDivider  = 4'd1,
    parameter logic [ CaptureW-1:0] BootCapture  = 3'd2,
    parameter logic [  SettleW-1:0] BootSettle   = 4'd4,
    parameter logic [ TimeoutW-1:0] BootTimeout  = 16'd4096,
    parameter logic [    MisrW-1:0] BootExpect   = 64'h0,
    parameter logic [NumChains-1:0] BootMask     = '0
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4 slave
    input  logic                 psel_i,
    input  logic                 penable_i,
    input  logic                 pwrite_i,
    input  logic [  LbAddrW-1:0] paddr_i,
    input  logic [  LbDataW-1:0] pwdata_i,
    input  logic [LbDataW/8-1:0] pstrb_i,
    input  logic [          2:0] pprot_i,
    output logic [  LbDataW-1:0] prdata_o,
    output logic                 pready_o,
    output logic                 pslverr_o,
    output logic                 irq_o,

    // Register access from the TAP, core domain
    input  bgw_reg_req_t                    tap_req_i,
    output bgw_reg_rsp_t                    tap_rsp_o,
    output logic         [LbTapStatusW-1:0] tap_status_o,

    // Boot
    input  logic boot_en_i,
    output logic lbist_done_o,
    output logic lbist_pass_o,

    // Sequencer and scan units
    output lb_cfg_t                        cfg_o,
    output lb_mode_e                       mode_o,
    output logic           [NumChains-1:0] mask_o,
    output logic                           start_o,
    output logic                           abort_o,
    input  lb_seq_status_t                 seq_status_i,
    input  logic           [    MisrW-1:0] misr_i,
    input  logic                           slice_taken_i,
    input  logic                           slice_in_reset_i,
    input  logic                           slice_rst_ni
);

  // ---------------------------------------------------------------------------
  // Field positions
  // ---------------------------------------------------------------------------
  localparam int unsigned ModeW = $bits(lb_mode_e);
  localparam int unsigned PhaseW = $bits(lb_phase_e);
  localparam int unsigned ErrCodeW = $bits(lb_err_e);
  localparam int unsigned HalfW = LbDataW;
  localparam int unsigned CyclesHiW = CycleW - LbDataW;
  localparam int unsigned NumIrqs = 3;

  localparam int unsigned StBusy = 0;
  localparam int unsigned StDone = 1;
  localparam int unsigned StPass = 2;
  localparam int unsigned StFail = 3;
  localparam int unsigned StAborted = 4;
  localparam int unsigned StError = 5;
  localparam int unsigned StTestMode = 6;
  localparam int unsigned StBootDone = 7;
  localparam int unsigned StPhaseLo = 8;
  localparam int unsigned StFlagsW = 8;

  localparam int unsigned ClkDividerLo = 0;
  localparam int unsigned ClkCaptureLo = 8;
  localparam int unsigned ClkSettleLo = 16;

  localparam int unsigned IrqDone = 0;
  localparam int unsigned IrqFail = 1;
  localparam int unsigned IrqError = 2;

  localparam logic [LbAddrW-1:0] MaskStride = LbAddrW'(4);

  // ---------------------------------------------------------------------------
  // Boot configuration
  // ---------------------------------------------------------------------------
  localparam lb_cfg_t BootCfg = '{
      seed: BootSeed,
      patterns: BootPatterns,
      shift_len: BootShiftLen,
      divider: BootDivider,
      capture: BootCapture,
      settle: BootSettle,
      timeout: BootTimeout,
      expect_sig: BootExpect
  };

  // The boot run starts without a range check, so a bad default is caught here
  if (!cfg_valid(BootCfg)) begin : g_boot_check
    $error("boot configuration outside the ranges of a START");
  end

  // ---------------------------------------------------------------------------
  // Port selection
  // ---------------------------------------------------------------------------
  logic                 apb_access;
  logic                 acc_valid;
  logic                 acc_write;
  logic [ RegAddrW-1:0] acc_addr;
  logic [  LbDataW-1:0] acc_wdata;
  logic                 acc_strb_ok;

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  logic [  LbAddrW-1:0] offset;
  logic                 in_page;
  logic                 sel_id;
  logic                 sel_mode;
  logic                 sel_cmd;
  logic                 sel_status;
  logic                 sel_error;
  logic                 sel_seed_lo;
  logic                 sel_seed_hi;
  logic                 sel_patterns;
  logic                 sel_shift_len;
  logic                 sel_clocking;
  logic                 sel_timeout;
  logic                 sel_expect_lo;
  logic                 sel_expect_hi;
  logic                 sel_misr_lo;
  logic                 sel_misr_hi;
  logic                 sel_patterns_done;
  logic                 sel_cycles_lo;
  logic                 sel_cycles_hi;
  logic                 sel_irq_status;
  logic                 sel_irq_enable;
  logic [MaskWords-1:0] sel_mask;
  logic                 sel_mask_any;

  assign offset            = acc_addr[LbAddrW-1:0];
  assign in_page           = acc_addr[RegAddrW-1:LbAddrW] == '0;

  assign sel_id            = in_page && (offset == LbRegId);
  assign sel_mode          = in_page && (offset == LbRegMode);
  assign sel_cmd           = in_page && (offset == LbRegCmd);
  assign sel_status        = in_page && (offset == LbRegStatus);
  assign sel_error         = in_page && (offset == LbRegError);
  assign sel_seed_lo       = in_page && (offset == LbRegSeedLo);
  assign sel_seed_hi       = in_page && (offset == LbRegSeedHi);
  assign sel_patterns      = in_page && (offset == LbRegPatterns);
  assign sel_shift_len     = in_page && (offset == LbRegShiftLen);
  assign sel_clocking      = in_page && (offset == LbRegClocking);
  assign sel_timeout       = in_page && (offset == LbRegTimeout);
  assign sel_expect_lo     = in_page && (offset == LbRegExpectLo);
  assign sel_expect_hi     = in_page && (offset == LbRegExpectHi);
  assign sel_misr_lo       = in_page && (offset == LbRegMisrLo);
  assign sel_misr_hi       = in_page && (offset == LbRegMisrHi);
  assign sel_patterns_done = in_page && (offset == LbRegPatternsDone);
  assign sel_cycles_lo     = in_page && (offset == LbRegCyclesLo);
  assign sel_cycles_hi     = in_page && (offset == LbRegCyclesHi);
  assign sel_irq_status    = in_page && (offset == LbRegIrqStatus);
  assign sel_irq_enable    = in_page && (offset == LbRegIrqEnable);

  for (genvar k = 0; k < MaskWords; k++) begin : g_mask_sel
    assign sel_mask[k] = in_page && (offset == LbRegMask0 + LbAddrW'(k) * MaskStride);
  end

  assign sel_mask_any = |sel_mask;

  // ---------------------------------------------------------------------------
  // Access rules
  // ---------------------------------------------------------------------------
  logic     busy;
  logic     busy_q;
  lb_mode_e mode_q;
  lb_cfg_t  cfg_q;
  lb_mode_e mode_value;
  logic     mapped;
  logic     read_only;
  logic     protect;
  logic     cmd_start;
  logic     cmd_abort;
  logic     start_mode_bad;
  logic     start_range_bad;
  logic     cmd_refused;
  logic     mode_refused;
  logic     wr_err;
  logic     acc_err;
  logic     commit;
  logic     start_accept;
  logic     abort_accept;
  logic     start_error;
  lb_err_e  start_error_code;

  assign mapped = sel_id || sel_mode || sel_cmd || sel_status || sel_error || sel_seed_lo
               || sel_seed_hi || sel_patterns || sel_shift_len || sel_clocking || sel_timeout
               || sel_expect_lo || sel_expect_hi || sel_misr_lo || sel_misr_hi
               || sel_patterns_done || sel_cycles_lo || sel_cycles_hi || sel_irq_status
               || sel_irq_enable || sel_mask_any;

  assign read_only = sel_id || sel_status || sel_error || sel_misr_lo || sel_misr_hi
                  || sel_patterns_done || sel_cycles_lo || sel_cycles_hi;

  assign protect = sel_mode || sel_seed_lo || sel_seed_hi || sel_patterns || sel_shift_len
                || sel_clocking || sel_timeout || sel_expect_lo || sel_expect_hi || sel_mask_any;

  // Commands
  assign cmd_start = acc_wdata == LbCmdStart;
  assign cmd_abort = acc_wdata == LbCmdAbort;
  assign start_mode_bad = mode_q != LbModeLbist;
  assign start_range_bad = !cfg_valid(cfg_q);
  assign cmd_refused     = !(cmd_start || cmd_abort)
                        || (cmd_start && (busy || start_mode_bad || start_range_bad));

  // Tester modes only through the TAP
  assign mode_value = lb_mode_e'(acc_wdata[ModeW-1:0]);
  assign mode_refused = sel_mode && apb_access && is_tester_mode(mode_value);

  assign wr_err = !acc_strb_ok || !mapped || read_only || (protect && busy) || mode_refused
               || (sel_cmd && cmd_refused);

  assign acc_err = acc_write ? wr_err : !mapped;
  assign commit = acc_valid && acc_write && !wr_err;
  assign start_accept = commit && sel_cmd && cmd_start;
  assign abort_accept = commit && sel_cmd && cmd_abort;

  // A START refused for its mode or ranges records why, one refused as busy does not
  assign start_error = acc_valid && acc_write && acc_strb_ok && sel_cmd && cmd_start && !busy
                    && (start_mode_bad || start_range_bad);
  assign start_error_code = start_mode_bad ? LbErrMode : LbErrRange;

  // ---------------------------------------------------------------------------
  // Configuration registers
  // ---------------------------------------------------------------------------
  logic     [NumChains-1:0] mask_q;
  logic     [  NumIrqs-1:0] irq_enable_q;
  lb_mode_e                 mode_d;
  logic                     boot_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q        <= BootCfg;
      mask_q       <= BootMask;
      irq_enable_q <= '0;
    end else begin
      if (commit && sel_seed_lo) begin
        cfg_q.seed[0+:HalfW] <= acc_wdata;
      end
      if (commit && sel_seed_hi) begin
        cfg_q.seed[HalfW+:HalfW] <= acc_wdata;
      end
      if (commit && sel_patterns) begin
        cfg_q.patterns <= acc_wdata[PatternW-1:0];
      end
      if (commit && sel_shift_len) begin
        cfg_q.shift_len <= acc_wdata[ShiftLenW-1:0];
      end
      if (commit && sel_clocking) begin
        cfg_q.divider <= acc_wdata[ClkDividerLo+:DividerW];
        cfg_q.capture <= acc_wdata[ClkCaptureLo+:CaptureW];
        cfg_q.settle  <= acc_wdata[ClkSettleLo+:SettleW];
      end
      if (commit && sel_timeout) begin
        cfg_q.timeout <= acc_wdata[TimeoutW-1:0];
      end
      if (commit && sel_expect_lo) begin
        cfg_q.expect_sig[0+:HalfW] <= acc_wdata;
      end
      if (commit && sel_expect_hi) begin
        cfg_q.expect_sig[HalfW+:HalfW] <= acc_wdata;
      end
      for (int k = 0; k < MaskWords; k++) begin
        if (commit && sel_mask[k]) begin
          mask_q[k*LbDataW+:LbDataW] <= acc_wdata;
        end
      end
      if (commit && sel_irq_enable) begin
        irq_enable_q <= acc_wdata[NumIrqs-1:0];
      end
    end
  end

  // Mode, with a slice reset returning a tester mode to functional
  always_comb begin
    mode_d = mode_q;
    if (boot_start) begin
      mode_d = LbModeLbist;
    end else if (commit && sel_mode) begin
      mode_d = mode_value;
    end
    if (slice_in_reset_i && is_tester_mode(mode_d)) begin
      mode_d = LbModeFunc;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q <= LbModeFunc;
    end else begin
      mode_q <= mode_d;
    end
  end

  // The register returns to functional one edge after the core sees the slice
  // reset, so a read masks it from the edge at which slice_in_reset_i rises
  lb_mode_e mode_view;

  assign mode_view = (slice_in_reset_i && is_tester_mode(mode_q)) ? LbModeFunc : mode_q;

  // The scan units take the mode from a register of its own, which carries the
  // mask from that same edge. It needs the value that slice_in_reset_i takes at
  // the next edge, which is the first stage of the clock controller's slice
  // reset synchronizer. That stage is copied here, on the same reset and clock.
  logic     slice_rst_copy_n;
  logic     slice_reset_next_q;
  lb_mode_e unit_mode_q;

  bgw_rst_sync u_rst_sync_slice (
      .clk_i (clk_i),
      .rst_ni(slice_rst_ni),
      .rst_no(slice_rst_copy_n)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slice_reset_next_q <= 1'b0;
      unit_mode_q        <= LbModeFunc;
    end else begin
      slice_reset_next_q <= !slice_rst_copy_n;
      if ((slice_reset_next_q || slice_in_reset_i) && is_tester_mode(mode_d)) begin
        unit_mode_q <= LbModeFunc;
      end else begin
        unit_mode_q <= mode_d;
      end
    end
  end

  assign cfg_o  = cfg_q;
  assign mask_o = mask_q;
  assign mode_o = unit_mode_q;

  // ---------------------------------------------------------------------------
  // Run control
  // ---------------------------------------------------------------------------
  // The reset value of boot_armed_q marks the first cycle after the reset, so
  // BUSY and MODE read the boot run's values from that cycle on.
  logic                   boot_armed_q;
  logic                   boot_run_q;
  logic                   run_start;
  logic                   start_q;
  logic                   abort_q;
  logic                   done_q;
  logic                   pass_q;
  logic                   fail_q;
  logic                   aborted_q;
  lb_err_e                err_code_q;
  logic                   lbist_done_q;
  logic                   lbist_pass_q;
  logic                   run_end;
  logic                   run_compared;
  logic                   late_slice_reset;
  logic                   run_error;
  logic     [NumIrqs-1:0] irq_set;
  logic     [NumIrqs-1:0] irq_clear;
  logic     [NumIrqs-1:0] irq_status_q;
  logic                   irq_q;
  lb_mode_e               mode_read;

  assign boot_start = boot_armed_q && boot_en_i;
  assign busy       = busy_q || boot_start;
  assign mode_read  = boot_start ? LbModeLbist : mode_view;
  assign run_start  = start_accept || boot_start;
  assign run_end    = seq_status_i.done;

  // A slice reset that fell in the cycles before the last unload edge reaches
  // the core one edge after the sequencer's compare, so it replaces the
  // compare's outcome here. The synchronizer is too slow for the sequencer.
  assign run_compared     = seq_status_i.pass || seq_status_i.fail;
  assign late_slice_reset = run_end && run_compared && slice_in_reset_i;
  assign run_error        = (seq_status_i.err == LbErrTimeout)
                         || (seq_status_i.err == LbErrSliceReset) || late_slice_reset;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      boot_armed_q <= 1'b1;
      boot_run_q   <= 1'b0;
      busy_q       <= 1'b0;
      start_q      <= 1'b0;
      abort_q      <= 1'b0;
    end else begin
      boot_armed_q <= 1'b0;
      start_q      <= run_start;

      // An abort at the edge that ends the run has nothing left to stop
      abort_q      <= abort_accept && busy_q && !run_end;

      if (run_start) begin
        busy_q <= 1'b1;
      end else if (run_end) begin
        busy_q <= 1'b0;
      end

      if (boot_start) begin
        boot_run_q <= 1'b1;
      end else if (run_end) begin
        boot_run_q <= 1'b0;
      end
    end
  end

  assign start_o = start_q;
  assign abort_o = abort_q;

  // Outcome
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q       <= 1'b0;
      pass_q       <= 1'b0;
      fail_q       <= 1'b0;
      aborted_q    <= 1'b0;
      err_code_q   <= LbErrNone;
      lbist_done_q <= 1'b0;
      lbist_pass_q <= 1'b0;
    end else begin
      if (run_start) begin
        done_q     <= 1'b0;
        pass_q     <= 1'b0;
        fail_q     <= 1'b0;
        aborted_q  <= 1'b0;
        err_code_q <= LbErrNone;
      end else if (run_end) begin
        done_q    <= 1'b1;
        pass_q    <= seq_status_i.pass && !late_slice_reset;
        fail_q    <= seq_status_i.fail && !late_slice_reset;
        aborted_q <= seq_status_i.aborted;
        if (late_slice_reset) begin
          err_code_q <= LbErrSliceReset;
        end else if (seq_status_i.err != LbErrNone) begin
          err_code_q <= seq_status_i.err;
        end
      end else if (start_error) begin
        err_code_q <= start_error_code;
      end

      if (run_end && boot_run_q) begin
        lbist_done_q <= 1'b1;
        lbist_pass_q <= seq_status_i.pass && !late_slice_reset;
      end
    end
  end

  assign lbist_done_o = lbist_done_q;
  assign lbist_pass_o = lbist_pass_q;

  // ---------------------------------------------------------------------------
  // Interrupt
  // ---------------------------------------------------------------------------
  always_comb begin
    irq_set           = '0;
    irq_set[IrqDone]  = run_end;
    irq_set[IrqFail]  = run_end && seq_status_i.fail && !late_slice_reset;
    irq_set[IrqError] = run_end && run_error;
  end

  assign irq_clear = (commit && sel_irq_status) ? acc_wdata[NumIrqs-1:0] : '0;

  // Write one to clear, an event in the same cycle wins
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      irq_q        <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq_o = irq_q;

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  // The sequencer clears its counts at the edge after start_o, so they read
  // as zero in the cycle between.
  logic [ LbDataW-1:0] status_word;
  logic [PatternW-1:0] patterns_done;
  logic [  CycleW-1:0] cycles;
  logic [ LbDataW-1:0] mask_word;
  logic [ LbDataW-1:0] rd_data;

  assign patterns_done = start_q ? '0 : seq_status_i.patterns_done;
  assign cycles        = start_q ? '0 : seq_status_i.cycles;

  always_comb begin
    status_word                    = '0;
    status_word[StBusy]            = busy;
    status_word[StDone]            = done_q;
    status_word[StPass]            = pass_q;
    status_word[StFail]            = fail_q;
    status_word[StAborted]         = aborted_q;
    status_word[StError]           = err_code_q != LbErrNone;
    status_word[StTestMode]        = slice_taken_i;
    status_word[StBootDone]        = lbist_done_q;
    status_word[StPhaseLo+:PhaseW] = seq_status_i.phase;
  end

  always_comb begin
    mask_word = '0;
    for (int k = 0; k < MaskWords; k++) begin
      if (sel_mask[k]) begin
        mask_word = mask_q[k*LbDataW+:LbDataW];
      end
    end
  end

  always_comb begin
    rd_data = '0;
    unique case (1'b1)
      sel_id:            rd_data = LbIdValue;
      sel_mode:          rd_data[ModeW-1:0] = mode_read;
      sel_status:        rd_data = status_word;
      sel_error:         rd_data[ErrCodeW-1:0] = err_code_q;
      sel_seed_lo:       rd_data = cfg_q.seed[0+:HalfW];
      sel_seed_hi:       rd_data = cfg_q.seed[HalfW+:HalfW];
      sel_patterns:      rd_data[PatternW-1:0] = cfg_q.patterns;
      sel_shift_len:     rd_data[ShiftLenW-1:0] = cfg_q.shift_len;
      sel_clocking: begin
        rd_data[ClkDividerLo+:DividerW] = cfg_q.divider;
        rd_data[ClkCaptureLo+:CaptureW] = cfg_q.capture;
        rd_data[ClkSettleLo+:SettleW]   = cfg_q.settle;
      end
      sel_timeout:       rd_data[TimeoutW-1:0] = cfg_q.timeout;
      sel_expect_lo:     rd_data = cfg_q.expect_sig[0+:HalfW];
      sel_expect_hi:     rd_data = cfg_q.expect_sig[HalfW+:HalfW];
      sel_misr_lo:       rd_data = misr_i[0+:HalfW];
      sel_misr_hi:       rd_data = misr_i[HalfW+:HalfW];
      sel_patterns_done: rd_data[PatternW-1:0] = patterns_done;
      sel_cycles_lo:     rd_data = cycles[0+:HalfW];
      sel_cycles_hi:     rd_data[CyclesHiW-1:0] = cycles[HalfW+:CyclesHiW];
      sel_irq_status:    rd_data[NumIrqs-1:0] = irq_status_q;
      sel_irq_enable:    rd_data[NumIrqs-1:0] = irq_enable_q;
      sel_mask_any:      rd_data = mask_word;
      default:           rd_data = '0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Access port
  // ---------------------------------------------------------------------------
  // TAP status
  logic [LbTapStatusW-1:0] tap_status;

  assign tap_status = {mode_read, status_word[StFlagsW-1:0]};

  bgw_reg_port #(
      .ApbAddrW (LbAddrW),
      .StatusW  (LbTapStatusW),
      .LateReads(1'b0)
  ) u_port (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .psel_i       (psel_i),
      .penable_i    (penable_i),
      .pwrite_i     (pwrite_i),
      .paddr_i      (paddr_i),
      .pwdata_i     (pwdata_i),
      .pstrb_i      (pstrb_i),
      .pprot_i      (pprot_i),
      .prdata_o     (prdata_o),
      .pready_o     (pready_o),
      .pslverr_o    (pslverr_o),
      .tap_req_i    (tap_req_i),
      .tap_rsp_o    (tap_rsp_o),
      .status_i     (tap_status),
      .tap_status_o (tap_status_o),
      .acc_valid_o  (acc_valid),
      .acc_apb_o    (apb_access),
      .acc_write_o  (acc_write),
      .acc_addr_o   (acc_addr),
      .acc_wdata_o  (acc_wdata),
      .acc_strb_ok_o(acc_strb_ok),
      .acc_err_i    (acc_err),
      .rd_data_i    (rd_data),
      .late_read_i  (1'b0),
      .late_idle_i  (1'b0),
      .late_tap_i   (1'b0),
      .late_done_i  (1'b0),
      .late_rdata_i ('0)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // Tester modes
  `BGW_ASSERT(a_no_apb_tester_mode, commit && sel_mode && apb_access |-> !is_tester_mode(mode_value
                                    ), clk_i, rst_ni)

  // Run commands and the sequencer
  `BGW_ASSERT(a_start_pulse, start_o |=> !start_o, clk_i, rst_ni)
  `BGW_ASSERT(a_abort_pulse, abort_o |=> !abort_o, clk_i, rst_ni)
  `BGW_ASSERT(a_start_idle, start_o |-> !seq_status_i.busy && !abort_o, clk_i, rst_ni)
  `BGW_ASSERT(a_start_checked, start_o |-> mode_q == LbModeLbist && cfg_valid(cfg_q), clk_i, rst_ni)
  `BGW_ASSERT(a_abort_in_run, abort_o |-> busy_q, clk_i, rst_ni)
  `BGW_ASSERT(a_busy_covers_seq, seq_status_i.busy |-> busy_q, clk_i, rst_ni)
  `BGW_ASSERT(a_done_in_run, seq_status_i.done |-> busy_q && !seq_status_i.busy, clk_i, rst_ni)
  `BGW_ASSERT(a_done_after_busy, $fell(seq_status_i.busy) |-> seq_status_i.done, clk_i, rst_ni)
  `BGW_ASSERT(a_busy_mode, busy_q |-> mode_q == LbModeLbist, clk_i, rst_ni)
  `BGW_ASSERT(a_cfg_stable_busy, busy_q |=> $stable(cfg_q) && $stable(mask_q) && $stable(mode_q),
              clk_i, rst_ni)
  `BGW_ASSERT(a_no_tester_mode_slice_reset, slice_in_reset_i |=> !is_tester_mode(mode_q), clk_i,
              rst_ni)
  `BGW_ASSERT(a_no_tester_mode_seen, slice_in_reset_i |-> !is_tester_mode(mode_o), clk_i, rst_ni)
  `BGW_ASSERT(a_unit_mode_view, mode_o == mode_view, clk_i, rst_ni)
  `BGW_ASSERT(a_boot_kept, lbist_done_o |=> lbist_done_o && $stable(lbist_pass_o), clk_i, rst_ni)
  `BGW_ASSERT(a_pass_fail_exclusive, !(pass_q && fail_q), clk_i, rst_ni)

  `BGW_ASSERT_KNOWN(a_irq_known, irq_o, clk_i, rst_ni)
  `BGW_ASSERT_KNOWN(a_start_known, start_o, clk_i, rst_ni)
  `BGW_ASSERT_KNOWN(a_abort_known, abort_o, clk_i, rst_ni)
  `BGW_ASSERT_KNOWN(a_mode_known, mode_o, clk_i, rst_ni)

  `BGW_COVER(c_abort_before_seq_busy, abort_o && !seq_status_i.busy, clk_i, rst_ni)
  `BGW_COVER(c_irq_event_and_clear, |(irq_set & irq_clear), clk_i, rst_ni)

endmodule
