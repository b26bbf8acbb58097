// =============================================================================
// bgw_el_regs.sv
// Error logger register file, interrupt and fatal output
// =============================================================================

`include "bgw_assert.svh"

module bgw_el_regs
  import bgw_el_pkg::*;
(
    input logic clk_i,
    input logic por_ni,
    input logic warm_ni,
    input logic warm_enter_i,

    // APB4 slave
    input  logic                 psel_i,
    input  logic                 penable_i,
    input  logic                 pwrite_i,
    input  logic [  ElAddrW-1:0] paddr_i,
    input  logic [  ElDataW-1:0] pwdata_i,
    input  logic [ElDataW/8-1:0] pstrb_i,
    input  logic [          2:0] pprot_i,
    output logic [  ElDataW-1:0] prdata_o,
    output logic                 pready_o,
    output logic                 pslverr_o,
    output logic                 irq_o,
    output logic                 fatal_o,

    // Configuration
    output logic                data_en_o,
    output logic                tag_en_o,
    output logic                retire_ue_o,
    output logic [  CountW-1:0] threshold_o,
    output logic [    CapW-1:0] way_cap_o,
    output logic [   LeakW-1:0] leak_period_o,
    output logic                leak_restart_o,
    output logic [TimeoutW-1:0] timeout_o,
    output logic                unpark_o,

    // Ingress
    input logic                  data_in_valid_i,
    input bgw_el_report_t        data_in_report_i,
    input logic                  tag_in_valid_i,
    input bgw_el_report_t        tag_in_report_i,
    input bgw_el_port_counters_t data_counters_i,
    input bgw_el_port_counters_t tag_counters_i,
    input logic                  data_lost_i,
    input logic                  tag_lost_i,
    input logic                  saturate_i,

    // Injection
    output logic           inject_valid_o,
    output bgw_el_report_t inject_report_o,
    output logic           inject_tag_port_o,
    input  logic           inject_take_i,

    // Software commands
    output logic                                cmd_valid_o,
    output bgw_el_cmd_t                         cmd_o,
    input  logic                                cmd_take_i,
    input  logic                                cmd_done_i,
    input  bgw_el_cmd_result_e                  cmd_result_i,
    input  logic               [RetireIdxW-1:0] cmd_index_i,

    // Tracker
    input  logic                                  untracked_i,
    input  logic                [SmallCountW-1:0] untracked_count_i,
    output logic                [  TrackIdxW-1:0] track_index_o,
    input  bgw_el_track_entry_t                   track_entry_i,

    // Retire unit
    input  logic                                  refused_i,
    input  logic                                  timed_out_i,
    input  logic                                  stale_ack_i,
    input  logic                [SmallCountW-1:0] stale_count_i,
    input  logic                                  request_i,
    output logic                [ RetireIdxW-1:0] table_index_o,
    input  bgw_el_table_entry_t                   table_entry_i,
    input  logic                                  table_owed_i,
    input  logic                                  table_outstanding_i,

    // Log
    input  bgw_el_first_t                       first_ue_i,
    input  bgw_el_first_t                       first_ce_i,
    output logic              [            1:0] first_clear_o,
    output logic                                log_pop_o,
    input  logic                                log_head_valid_i,
    input  bgw_el_log_entry_t                   log_head_i,
    input  logic              [  LogCountW-1:0] log_count_i,
    input  logic              [      TimeW-1:0] time_i,
    input  logic                                event_written_i,
    input  logic                                event_dropped_i,
    input  logic              [SmallCountW-1:0] lost_events_i
);

  // ---------------------------------------------------------------------------
  // Field positions
  // ---------------------------------------------------------------------------
  localparam int unsigned WordAddrW = ElAddrW - 2;
  localparam int unsigned HalfW = ElDataW;
  localparam int unsigned LeakHiW = LeakW - HalfW;
  localparam int unsigned CtrlW = 6;

  localparam int unsigned CtrlDataEn = 0;
  localparam int unsigned CtrlTagEn = 1;
  localparam int unsigned CtrlRetireUe = 2;
  localparam int unsigned CtrlFatalData = 4;
  localparam int unsigned CtrlFatalTag = 5;
  localparam logic [CtrlW-1:0] CtrlMask = 6'h37;
  localparam logic [CtrlW-1:0] CtrlReset = 6'h27;

  localparam int unsigned StFatal = 0;
  localparam int unsigned StInjectBusy = 1;
  localparam int unsigned StCmdBusy = 2;
  localparam int unsigned StRequest = 3;
  localparam int unsigned StLogEmpty = 4;

  localparam int unsigned InjectUncorr = 31;
  localparam int unsigned InjectTagPort = 30;

  localparam int unsigned CmdOpLo = 0;
  localparam int unsigned CmdBusy = 0;
  localparam int unsigned CmdDone = 1;
  localparam int unsigned CmdResultLo = 4;
  localparam int unsigned CmdIndexLo = 8;

  localparam int unsigned OpW = $bits(bgw_el_op_e);
  localparam int unsigned ResultW = $bits(bgw_el_cmd_result_e);
  localparam logic [OpW-1:0] OpInvalid = 2'd3;

  // ---------------------------------------------------------------------------
  // APB request
  // ---------------------------------------------------------------------------
  // The setup phase is registered and the access performed from those
  // registers, so no APB input reaches logic beyond a register.
  logic                 req_q;
  logic                 req_write_q;
  logic [WordAddrW-1:0] req_addr_q;
  logic [  ElDataW-1:0] req_wdata_q;
  logic                 req_strb_ok_q;
  logic                 pready_q;
  logic                 capture;
  logic                 perform;

  // Writes that pulse into other units are decoded at capture, so each pulse
  // leaves a register through one gate and the tracker keeps its cycle.
  logic                 req_unpark_q;
  logic                 req_leak_q;
  logic                 req_pop_q;
  logic [          1:0] req_first_clear_q;
  logic [WordAddrW-1:0] setup_addr;
  logic                 setup_write_ok;
  logic                 setup_field_ok;

  assign capture        = psel_i && !req_q && !pready_q;

  // A transfer due at the warm reset's first edge is held back and performed
  // once after the reset, because a pop or clear at that edge would otherwise
  // be performed twice.
  assign perform        = req_q && !warm_enter_i;

  assign setup_addr     = paddr_i[ElAddrW-1:2];
  assign setup_write_ok = pwrite_i && pstrb_i == '1;
  assign setup_field_ok = pwdata_i[CountW-1:0] != '0;

  always_ff @(posedge clk_i or negedge warm_ni) begin
    if (!warm_ni) begin
      req_unpark_q      <= 1'b0;
      req_leak_q        <= 1'b0;
      req_pop_q         <= 1'b0;
      req_first_clear_q <= '0;
    end else if (capture) begin
      req_unpark_q <= setup_write_ok && setup_field_ok
                   && (setup_addr == ElRegThreshold[ElAddrW-1:2]
                   || setup_addr == ElRegWayCap[ElAddrW-1:2]);
      req_leak_q <= setup_write_ok && (setup_addr == ElRegLeakLo[ElAddrW-1:2]
                 || setup_addr == ElRegLeakHi[ElAddrW-1:2]);
      req_pop_q <= setup_write_ok && setup_addr == ElRegLogPop[ElAddrW-1:2] && pwdata_i[0];
      req_first_clear_q <= (setup_write_ok && setup_addr == ElRegFirstClear[ElAddrW-1:2])
                         ? pwdata_i[1:0] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge warm_ni) begin
    if (!warm_ni) begin
      req_q         <= 1'b0;
      req_write_q   <= 1'b0;
      req_addr_q    <= '0;
      req_wdata_q   <= '0;
      req_strb_ok_q <= 1'b0;
    end else begin
      if (capture) begin
        req_q         <= 1'b1;
        req_write_q   <= pwrite_i;
        req_addr_q    <= paddr_i[ElAddrW-1:2];
        req_wdata_q   <= pwdata_i;
        req_strb_ok_q <= pstrb_i == '1;
      end else if (perform) begin
        req_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  logic sel_id;
  logic sel_ctrl;
  logic sel_threshold;
  logic sel_way_cap;
  logic sel_leak_lo;
  logic sel_leak_hi;
  logic sel_timeout;
  logic sel_status;
  logic sel_irq_status;
  logic sel_irq_enable;
  logic sel_fatal;
  logic sel_first_clear;
  logic sel_log_pop;
  logic sel_inject0;
  logic sel_inject1;
  logic sel_cmd;
  logic sel_cmd_status;
  logic sel_table_index;
  logic sel_track_index;

  assign sel_id          = req_addr_q == ElRegId[ElAddrW-1:2];
  assign sel_ctrl        = req_addr_q == ElRegCtrl[ElAddrW-1:2];
  assign sel_threshold   = req_addr_q == ElRegThreshold[ElAddrW-1:2];
  assign sel_way_cap     = req_addr_q == ElRegWayCap[ElAddrW-1:2];
  assign sel_leak_lo     = req_addr_q == ElRegLeakLo[ElAddrW-1:2];
  assign sel_leak_hi     = req_addr_q == ElRegLeakHi[ElAddrW-1:2];
  assign sel_timeout     = req_addr_q == ElRegTimeout[ElAddrW-1:2];
  assign sel_status      = req_addr_q == ElRegStatus[ElAddrW-1:2];
  assign sel_irq_status  = req_addr_q == ElRegIrqStatus[ElAddrW-1:2];
  assign sel_irq_enable  = req_addr_q == ElRegIrqEnable[ElAddrW-1:2];
  assign sel_fatal       = req_addr_q == ElRegFatal[ElAddrW-1:2];
  assign sel_first_clear = req_addr_q == ElRegFirstClear[ElAddrW-1:2];
  assign sel_log_pop     = req_addr_q == ElRegLogPop[ElAddrW-1:2];
  assign sel_inject0     = req_addr_q == ElRegInject0[ElAddrW-1:2];
  assign sel_inject1     = req_addr_q == ElRegInject1[ElAddrW-1:2];
  assign sel_cmd         = req_addr_q == ElRegCmd[ElAddrW-1:2];
  assign sel_cmd_status  = req_addr_q == ElRegCmdStatus[ElAddrW-1:2];
  assign sel_table_index = req_addr_q == ElRegTableIndex[ElAddrW-1:2];
  assign sel_track_index = req_addr_q == ElRegTrackIndex[ElAddrW-1:2];

  // ---------------------------------------------------------------------------
  // Access rules
  // ---------------------------------------------------------------------------
  logic               inject_valid_q;
  logic               cmd_busy_q;
  logic               writable;
  logic               own_hit;
  logic               unit_hit;
  logic               value_bad;
  logic               write_err;
  logic               acc_err;
  logic               commit;
  logic [ElDataW-1:0] wdata;

  assign wdata = req_wdata_q;

  assign writable = sel_ctrl || sel_threshold || sel_way_cap || sel_leak_lo || sel_leak_hi
                 || sel_timeout || sel_irq_status || sel_irq_enable || sel_fatal
                 || sel_first_clear || sel_log_pop || sel_inject0 || sel_inject1 || sel_cmd
                 || sel_table_index || sel_track_index;

  assign own_hit = writable || sel_id || sel_status || sel_cmd_status;

  assign value_bad = (sel_threshold && wdata[CountW-1:0] == '0)
                  || (sel_way_cap && wdata[CapW-1:0] == '0)
                  || (sel_timeout && wdata[TimeoutW-1:0] == '0)
                  || (sel_cmd && (wdata[CmdOpLo+:OpW] == OpInvalid || cmd_busy_q))
                  || (sel_inject1 && inject_valid_q);

  assign write_err = !req_strb_ok_q || !writable || value_bad;
  assign acc_err = req_write_q ? write_err : !(own_hit || unit_hit);
  assign commit = perform && req_write_q && !write_err;

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  logic [     CtrlW-1:0] ctrl_q;
  logic [    CountW-1:0] threshold_q;
  logic [      CapW-1:0] way_cap_q;
  logic [     LeakW-1:0] leak_q;
  logic [  TimeoutW-1:0] timeout_q;
  logic [   NumIrqs-1:0] irq_enable_q;
  logic [RetireIdxW-1:0] table_index_q;
  logic [ TrackIdxW-1:0] track_index_q;

  always_ff @(posedge clk_i or negedge warm_ni) begin
    if (!warm_ni) begin
      ctrl_q        <= CtrlReset;
      threshold_q   <= ThresholdReset;
      way_cap_q     <= WayCapReset;
      leak_q        <= LeakReset;
      timeout_q     <= TimeoutReset;
      irq_enable_q  <= '0;
      table_index_q <= '0;
      track_index_q <= '0;
    end else begin
      if (commit && sel_ctrl) begin
        ctrl_q <= wdata[CtrlW-1:0] & CtrlMask;
      end
      if (commit && sel_threshold) begin
        threshold_q <= wdata[CountW-1:0];
      end
      if (commit && sel_way_cap) begin
        way_cap_q <= wdata[CapW-1:0];
      end
      if (commit && sel_leak_lo) begin
        leak_q[HalfW-1:0] <= wdata;
      end
      if (commit && sel_leak_hi) begin
        leak_q[HalfW+:LeakHiW] <= wdata[LeakHiW-1:0];
      end
      if (commit && sel_timeout) begin
        timeout_q <= wdata[TimeoutW-1:0];
      end
      if (commit && sel_irq_enable) begin
        irq_enable_q <= wdata[NumIrqs-1:0];
      end
      if (commit && sel_table_index) begin
        table_index_q <= wdata[RetireIdxW-1:0];
      end
      if (commit && sel_track_index) begin
        track_index_q <= wdata[TrackIdxW-1:0];
      end
    end
  end

  assign data_en_o      = ctrl_q[CtrlDataEn];
  assign tag_en_o       = ctrl_q[CtrlTagEn];
  assign retire_ue_o    = ctrl_q[CtrlRetireUe];
  assign threshold_o    = threshold_q;
  assign way_cap_o      = way_cap_q;
  assign leak_period_o  = leak_q;
  assign timeout_o      = timeout_q;
  assign table_index_o  = table_index_q;
  assign track_index_o  = track_index_q;

  // Pulses in the cycle that ends at the write's performing edge
  assign unpark_o       = perform && req_unpark_q;
  assign leak_restart_o = perform && req_leak_q;
  assign log_pop_o      = perform && req_pop_q;
  assign first_clear_o  = perform ? req_first_clear_q : '0;

  // ---------------------------------------------------------------------------
  // Injection
  // ---------------------------------------------------------------------------
  // INJECT0 can be rewritten while an injection waits, so the report sent is
  // copied at the INJECT1 write.
  logic           [ElDataW-1:0] inject0_q;
  logic           [ElDataW-1:0] inject1_q;
  bgw_el_report_t               inject_report_q;
  logic                         inject_tag_port_q;
  logic           [ElDataW-1:0] inject0_mask;
  logic           [ElDataW-1:0] inject1_mask;
  logic                         inject_send;

  always_comb begin
    inject0_mask                         = '0;
    inject0_mask[InjectUncorr]           = 1'b1;
    inject0_mask[InjectTagPort]          = 1'b1;
    inject0_mask[ElFieldSetLo+:SetW]     = '1;
    inject0_mask[ElFieldWayLo+:WayW]     = '1;
    inject0_mask[ElFieldMacroLo+:MacroW] = '1;
    inject1_mask                         = '0;
    inject1_mask[ElFieldBitLo+:BitW]     = '1;
    inject1_mask[ElFieldWordLo+:WordW]   = '1;
  end

  assign inject_send = commit && sel_inject1;

  always_ff @(posedge clk_i or negedge warm_ni) begin
    if (!warm_ni) begin
      inject0_q         <= '0;
      inject1_q         <= '0;
      inject_report_q   <= '0;
      inject_tag_port_q <= 1'b0;
      inject_valid_q    <= 1'b0;
    end else begin
      if (commit && sel_inject0) begin
        inject0_q <= wdata & inject0_mask;
      end
      if (inject_send) begin
        inject1_q                     <= wdata & inject1_mask;
        inject_report_q.uncorrectable <= inject0_q[InjectUncorr];
        inject_report_q.set           <= inject0_q[ElFieldSetLo+:SetW];
        inject_report_q.way           <= inject0_q[ElFieldWayLo+:WayW];
        inject_report_q.macro         <= inject0_q[ElFieldMacroLo+:MacroW];
        inject_report_q.word          <= wdata[ElFieldWordLo+:WordW];
        inject_report_q.bit_index     <= wdata[ElFieldBitLo+:BitW];
        inject_tag_port_q             <= inject0_q[InjectTagPort];
      end
      if (inject_send) begin
        inject_valid_q <= 1'b1;
      end else if (inject_take_i) begin
        inject_valid_q <= 1'b0;
      end
    end
  end

  assign inject_valid_o    = inject_valid_q;
  assign inject_report_o   = inject_report_q;
  assign inject_tag_port_o = inject_tag_port_q;

  // ---------------------------------------------------------------------------
  // Software commands
  // ---------------------------------------------------------------------------
  bgw_el_cmd_t                         cmd_q;
  logic                                cmd_valid_q;
  logic                                cmd_done_q;
  bgw_el_cmd_result_e                  cmd_result_q;
  logic               [RetireIdxW-1:0] cmd_index_q;
  logic                                cmd_start;

  assign cmd_start = commit && sel_cmd;

  always_ff @(posedge clk_i or negedge warm_ni) begin
    if (!warm_ni) begin
      cmd_q        <= '0;
      cmd_valid_q  <= 1'b0;
      cmd_busy_q   <= 1'b0;
      cmd_done_q   <= 1'b0;
      cmd_result_q <= CmdOk;
      cmd_index_q  <= '0;
    end else begin
      if (cmd_start) begin
        cmd_q.op       <= bgw_el_op_e'(wdata[CmdOpLo+:OpW]);
        cmd_q.line.set <= wdata[ElFieldSetLo+:SetW];
        cmd_q.line.way <= wdata[ElFieldWayLo+:WayW];
      end

      if (cmd_start) begin
        cmd_valid_q <= 1'b1;
      end else if (cmd_take_i) begin
        cmd_valid_q <= 1'b0;
      end

      // A command taken before a warm reset still reports its result
      if (cmd_done_i) begin
        cmd_busy_q   <= 1'b0;
        cmd_done_q   <= 1'b1;
        cmd_result_q <= cmd_result_i;
        cmd_index_q  <= cmd_index_i;
      end
      if (cmd_start) begin
        cmd_busy_q <= 1'b1;
        cmd_done_q <= 1'b0;
      end
    end
  end

  assign cmd_valid_o = cmd_valid_q;
  assign cmd_o       = cmd_q;

  // ---------------------------------------------------------------------------
  // Interrupt
  // ---------------------------------------------------------------------------
  logic [NumIrqs-1:0] irq_set;
  logic [NumIrqs-1:0] irq_clear;
  logic [NumIrqs-1:0] irq_status_q;
  logic               irq_q;
  logic               data_uncorr;
  logic               tag_uncorr;

  assign data_uncorr = data_in_valid_i && data_in_report_i.uncorrectable;
  assign tag_uncorr  = tag_in_valid_i && tag_in_report_i.uncorrectable;

  always_comb begin
    irq_set               = '0;
    irq_set[IrqEvent]     = event_written_i;
    irq_set[IrqDataLost]  = data_lost_i;
    irq_set[IrqTagLost]   = tag_lost_i;
    irq_set[IrqRefused]   = refused_i;
    irq_set[IrqTimeout]   = timed_out_i;
    irq_set[IrqLogDrop]   = event_dropped_i;
    irq_set[IrqUncorr]    = data_uncorr || tag_uncorr;
    irq_set[IrqCmdDone]   = cmd_done_i;
    irq_set[IrqStaleAck]  = stale_ack_i;
    irq_set[IrqUntracked] = untracked_i;
    irq_set[IrqSaturated] = saturate_i;
  end

  assign irq_clear = (commit && sel_irq_status) ? wdata[NumIrqs-1:0] : '0;

  // Sticky across the warm reset, a cause at the edge of its clear wins
  always_ff @(posedge clk_i or negedge por_ni) begin
    if (!por_ni) begin
      irq_status_q <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
    end
  end

  always_ff @(posedge clk_i or negedge warm_ni) begin
    if (!warm_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq_o = irq_q;

  // ---------------------------------------------------------------------------
  // Fatal output
  // ---------------------------------------------------------------------------
  logic fatal_q;
  logic fatal_set;
  logic fatal_clear;

  assign fatal_set = (data_uncorr && ctrl_q[CtrlFatalData]) || (tag_uncorr && ctrl_q[CtrlFatalTag]);
  assign fatal_clear = commit && sel_fatal && wdata[0];

  always_ff @(posedge clk_i or negedge warm_ni) begin
    if (!warm_ni) begin
      fatal_q <= 1'b0;
    end else begin
      fatal_q <= fatal_set || (fatal_q && !fatal_clear);
    end
  end

  assign fatal_o = fatal_q;

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  logic [ElDataW-1:0] status_word;
  logic [ElDataW-1:0] cmd_word;
  logic [ElDataW-1:0] cmd_status_word;
  logic [ElDataW-1:0] own_data;
  logic [ElDataW-1:0] unit_data;
  logic [ElDataW-1:0] rd_data;

  always_comb begin
    status_word               = '0;
    status_word[StFatal]      = fatal_q;
    status_word[StInjectBusy] = inject_valid_q;
    status_word[StCmdBusy]    = cmd_busy_q;
    status_word[StRequest]    = request_i;
    status_word[StLogEmpty]   = log_count_i == '0;
  end

  always_comb begin
    cmd_word                                = '0;
    cmd_word[CmdOpLo+:OpW]                  = cmd_q.op;
    cmd_word[ElFieldSetLo+:SetW]            = cmd_q.line.set;
    cmd_word[ElFieldWayLo+:WayW]            = cmd_q.line.way;
    cmd_status_word                         = '0;
    cmd_status_word[CmdBusy]                = cmd_busy_q;
    cmd_status_word[CmdDone]                = cmd_done_q;
    cmd_status_word[CmdResultLo+:ResultW]   = cmd_result_q;
    cmd_status_word[CmdIndexLo+:RetireIdxW] = cmd_index_q;
  end

  always_comb begin
    own_data = '0;
    unique case (1'b1)
      sel_id:          own_data = ElIdValue;
      sel_ctrl:        own_data[CtrlW-1:0] = ctrl_q;
      sel_threshold:   own_data[CountW-1:0] = threshold_q;
      sel_way_cap:     own_data[CapW-1:0] = way_cap_q;
      sel_leak_lo:     own_data = leak_q[HalfW-1:0];
      sel_leak_hi:     own_data[LeakHiW-1:0] = leak_q[HalfW+:LeakHiW];
      sel_timeout:     own_data[TimeoutW-1:0] = timeout_q;
      sel_status:      own_data = status_word;
      sel_irq_status:  own_data[NumIrqs-1:0] = irq_status_q;
      sel_irq_enable:  own_data[NumIrqs-1:0] = irq_enable_q;
      sel_fatal:       own_data[0] = fatal_q;
      sel_inject0:     own_data = inject0_q;
      sel_inject1:     own_data = inject1_q;
      sel_cmd:         own_data = cmd_word;
      sel_cmd_status:  own_data = cmd_status_word;
      sel_table_index: own_data[RetireIdxW-1:0] = table_index_q;
      sel_track_index: own_data[TrackIdxW-1:0] = track_index_q;
      default:         own_data = '0;
    endcase
  end

  bgw_el_regs_read u_read (
      .clk_i              (clk_i),
      .warm_ni            (warm_ni),
      .read_i             (perform && !req_write_q),
      .addr_i             (req_addr_q),
      .hit_o              (unit_hit),
      .data_o             (unit_data),
      .data_counters_i    (data_counters_i),
      .tag_counters_i     (tag_counters_i),
      .time_i             (time_i),
      .untracked_count_i  (untracked_count_i),
      .stale_count_i      (stale_count_i),
      .lost_events_i      (lost_events_i),
      .first_ue_i         (first_ue_i),
      .first_ce_i         (first_ce_i),
      .log_head_valid_i   (log_head_valid_i),
      .log_head_i         (log_head_i),
      .log_count_i        (log_count_i),
      .table_entry_i      (table_entry_i),
      .table_owed_i       (table_owed_i),
      .table_outstanding_i(table_outstanding_i),
      .track_entry_i      (track_entry_i)
  );

  assign rd_data = own_data | unit_data;

  // ---------------------------------------------------------------------------
  // APB response
  // ---------------------------------------------------------------------------
  logic               pslverr_q;
  logic [ElDataW-1:0] prdata_q;

  always_ff @(posedge clk_i or negedge warm_ni) begin
    if (!warm_ni) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else begin
      pready_q  <= perform;
      pslverr_q <= perform && acc_err;
      prdata_q  <= (perform && !req_write_q && !acc_err) ? rd_data : '0;
    end
  end

  assign pready_o  = pready_q;
  assign pslverr_o = pslverr_q;
  assign prdata_o  = prdata_q;

  // ---------------------------------------------------------------------------
  // Unused inputs
  // ---------------------------------------------------------------------------
  logic unused_inputs;

  assign unused_inputs = ^{pprot_i, penable_i, paddr_i[1:0], data_in_report_i, tag_in_report_i};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // APB transfers
  `BGW_ASSUME(m_apb_setup, psel_i && !penable_i |=> psel_i && penable_i, clk_i, warm_ni)
  `BGW_ASSUME(m_apb_held, psel_i && penable_i && !pready_o |=> psel_i && penable_i && $stable
                          (pwrite_i) && $stable(paddr_i) && $stable(pwdata_i) && $stable(pstrb_i),
              clk_i, warm_ni)
  `BGW_ASSERT(a_pready_access, pready_o |-> psel_i && penable_i, clk_i, warm_ni)
  `BGW_ASSERT(a_pready_pulse, pready_o |=> !pready_o, clk_i, warm_ni)
  `BGW_ASSERT(a_pslverr_ready, pslverr_o |-> pready_o, clk_i, warm_ni)
  // The release edge samples the reset still low, so the antecedent carries it
  `BGW_ASSERT(a_setup_taken, warm_ni && psel_i && !penable_i |=> req_q, clk_i, warm_ni)
  `BGW_ASSERT(a_one_wait, perform |=> pready_o, clk_i, warm_ni)
  `BGW_ASSERT(a_req_access, req_q |-> psel_i && penable_i, clk_i, warm_ni)
  `BGW_ASSERT(
      a_req_matches,
      req_q |-> req_write_q == pwrite_i && req_addr_q == paddr_i[ElAddrW-1:2] && req_wdata_q == pwdata_i && req_strb_ok_q == (pstrb_i == '1),
      clk_i, warm_ni)
  `BGW_ASSERT(a_prdata_idle, !pready_o |-> prdata_o == '0, clk_i, warm_ni)
  `BGW_ASSERT(a_one_hit, !(own_hit && unit_hit), clk_i, warm_ni)

  // Pulses decoded at capture agree with the access rules
  `BGW_ASSERT(a_unpark_rule, unpark_o == (commit && (sel_threshold || sel_way_cap)), clk_i, warm_ni)
  `BGW_ASSERT(a_leak_rule, leak_restart_o == (commit && (sel_leak_lo || sel_leak_hi)), clk_i,
              warm_ni)
  `BGW_ASSERT(a_pop_rule, log_pop_o == (commit && sel_log_pop && wdata[0]), clk_i, warm_ni)
  `BGW_ASSERT(a_first_clear_rule, first_clear_o == ((commit && sel_first_clear) ? wdata[1:0] : '0),
              clk_i, warm_ni)

  // Handshakes with the tracker and the retire unit
  `BGW_ASSERT(a_cmd_held, cmd_valid_o && !cmd_take_i |=> cmd_valid_o && $stable(cmd_o), clk_i,
              warm_ni)
  `BGW_ASSERT(a_cmd_take_valid, cmd_take_i |-> cmd_valid_o, clk_i, warm_ni)
  `BGW_ASSERT(a_cmd_valid_busy, cmd_valid_o |-> cmd_busy_q, clk_i, warm_ni)
  `BGW_ASSERT(a_cmd_op_known, cmd_valid_o |-> cmd_o.op != OpInvalid, clk_i, warm_ni)
  `BGW_ASSERT(a_inject_held, inject_valid_o && !inject_take_i |=> inject_valid_o && $stable
                             ({inject_report_o, inject_tag_port_o}), clk_i, warm_ni)
  `BGW_ASSERT(a_inject_take_valid, inject_take_i |-> inject_valid_o, clk_i, warm_ni)

  // Interrupt and fatal output
  `BGW_ASSERT(a_irq_raised, |(irq_status_q & irq_enable_q) |=> irq_o, clk_i, warm_ni)
  `BGW_ASSERT(a_irq_lowered, !(|(irq_status_q & irq_enable_q)) |=> !irq_o, clk_i, warm_ni)
  `BGW_ASSERT(a_irq_cause_kept, |irq_set |=> |irq_status_q, clk_i, por_ni)
  `BGW_ASSERT(a_fatal_wins, fatal_set |=> fatal_o, clk_i, warm_ni)
  `BGW_ASSERT(a_config_legal, threshold_q != '0 && way_cap_q != '0 && timeout_q != '0, clk_i,
              warm_ni)

  `BGW_ASSERT_KNOWN(a_pready_known, pready_o, clk_i, warm_ni)
  `BGW_ASSERT_KNOWN(a_irq_known, irq_o, clk_i, warm_ni)
  `BGW_ASSERT_KNOWN(a_fatal_known, fatal_o, clk_i, warm_ni)
  `BGW_ASSERT_KNOWN(a_cmd_valid_known, cmd_valid_o, clk_i, warm_ni)
  `BGW_ASSERT_KNOWN(a_inject_valid_known, inject_valid_o, clk_i, warm_ni)

  `BGW_COVER(c_irq_cause_and_clear, |(irq_set & irq_clear), clk_i, por_ni)
  `BGW_COVER(c_fatal_set_and_clear, fatal_set && fatal_clear, clk_i, warm_ni)
  `BGW_COVER(c_held_at_warm_entry, req_q && warm_enter_i, clk_i, warm_ni)

endmodule
