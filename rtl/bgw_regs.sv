// =============================================================================
// bgw_regs.sv
// APB register file, session scheduler and boot sequence
// =============================================================================

`include "bgw_assert.svh"

module bgw_regs
  import bgw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB4 slave
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [  RegAddrW-1:0] paddr_i,
    input  logic [  RegDataW-1:0] pwdata_i,
    input  logic [RegDataW/8-1:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic [  RegDataW-1:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,

    // Register access from the TAP, core domain
    input  bgw_reg_req_t                  tap_req_i,
    output bgw_reg_rsp_t                  tap_rsp_o,
    output logic         [TapStatusW-1:0] tap_status_o,

    // Interrupt and boot
    output logic irq_o,
    input  logic boot_en_i,
    output logic bisr_done_o,
    output logic bisr_pass_o,

    // March engine
    output bgw_elem_t [NumElems-1:0] prog_o,
    output logic      [ElemIdxW-1:0] last_elem_o,
    output logic      [  NumBgs-1:0] bg_mask_o,
    output logic                     start_valid_o,
    input  logic                     start_ready_i,
    output logic      [  GroupW-1:0] start_group_o,
    output logic                     abort_o,
    input  logic                     march_busy_i,

    // Test path, observed for the cycle count
    input bgw_test_req_t                test_req_i,
    input bgw_fail_t     [NumSlots-1:0] fail_i,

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
    input  bgw_rep_status_t              rep_status_i,
    input  logic                         image_valid_i,

    // Repair window
    output logic                win_req_o,
    output logic [  MacroW-1:0] win_macro_o,
    output logic [WinWordW-1:0] win_word_o,
    input  logic                win_ack_i,
    input  logic [RegDataW-1:0] win_rdata_i
);

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  localparam logic [RegAddrW-1:0] OffId = RegAddrW'('h0000);
  localparam logic [RegAddrW-1:0] OffCtrl = RegAddrW'('h0004);
  localparam logic [RegAddrW-1:0] OffCmd = RegAddrW'('h0008);
  localparam logic [RegAddrW-1:0] OffStatus = RegAddrW'('h000C);
  localparam logic [RegAddrW-1:0] OffError = RegAddrW'('h0010);
  localparam logic [RegAddrW-1:0] OffGroupMask = RegAddrW'('h0014);
  localparam logic [RegAddrW-1:0] OffBgMask = RegAddrW'('h0018);
  localparam logic [RegAddrW-1:0] OffProgLen = RegAddrW'('h001C);
  localparam logic [RegAddrW-1:0] OffCycles = RegAddrW'('h0020);
  localparam logic [RegAddrW-1:0] OffIrqStatus = RegAddrW'('h0024);
  localparam logic [RegAddrW-1:0] OffIrqEnable = RegAddrW'('h0028);
  localparam logic [RegAddrW-1:0] OffSummary = RegAddrW'('h002C);
  localparam logic [RegAddrW-1:0] OffElem = RegAddrW'('h0100);

  localparam logic [RegDataW-1:0] IdValue = 32'h4247_5701;

  localparam int unsigned ByteW = 2;
  localparam int unsigned ElemLo = ByteW;
  localparam int unsigned ElemHi = ElemLo + ElemIdxW;
  localparam int unsigned WinBit = RegAddrW - 1;
  localparam int unsigned WinWordLo = ByteW;
  localparam int unsigned WinMacroLo = WinWordLo + WinWordW;
  localparam int unsigned NumIrqs = 3;
  localparam int unsigned CmdW = 3;
  localparam int unsigned ElemOpsLo = 8;
  localparam int unsigned ElemOpsW = 2 * MaxOps;
  localparam int unsigned ElemCtrlW = 1 + 2 + OpIdxW;

  localparam logic [CmdW-1:0] CmdRun = 3'd1;
  localparam logic [CmdW-1:0] CmdLoad = 3'd2;
  localparam logic [CmdW-1:0] CmdProgram = 3'd3;
  localparam logic [CmdW-1:0] CmdAbort = 3'd4;

  localparam int unsigned IrqDone = 0;
  localparam int unsigned IrqError = 1;
  localparam int unsigned IrqIrreparable = 2;

  // Field positions
  localparam int unsigned StBusy = 0;
  localparam int unsigned StDone = 1;
  localparam int unsigned StPass = 2;
  localparam int unsigned StImageValid = 3;
  localparam int unsigned StError = 4;
  localparam int unsigned StBootDone = 5;
  localparam int unsigned StAborted = 6;
  localparam int unsigned StGroupLo = 8;
  localparam int unsigned ErrCodeW = $bits(bgw_err_e);
  localparam int unsigned ErrEntryLo = 8;
  localparam int unsigned SumFault = 0;
  localparam int unsigned SumRepaired = 1;
  localparam int unsigned SumIrrep = 2;
  localparam int unsigned SumRetestsLo = 8;
  localparam int unsigned RetestSatW = 8;

  // ---------------------------------------------------------------------------
  // Reset program, March C-
  // ---------------------------------------------------------------------------
  localparam bgw_op_t OpR0 = '{inverse: 1'b0, write: 1'b0};
  localparam bgw_op_t OpW0 = '{inverse: 1'b0, write: 1'b1};
  localparam bgw_op_t OpR1 = '{inverse: 1'b1, write: 1'b0};
  localparam bgw_op_t OpW1 = '{inverse: 1'b1, write: 1'b1};

  function automatic bgw_elem_t reset_elem(input int unsigned index);
    bgw_elem_t elem;
    elem       = '0;
    elem.order = OrderColFast;
    unique case (index)
      0: begin
        elem.ops[0] = OpW0;
      end
      1: begin
        elem.ops[0]  = OpR0;
        elem.ops[1]  = OpW1;
        elem.last_op = OpIdxW'(1);
      end
      2: begin
        elem.ops[0]  = OpR1;
        elem.ops[1]  = OpW0;
        elem.last_op = OpIdxW'(1);
      end
      3: begin
        elem.dir     = DirDown;
        elem.ops[0]  = OpR0;
        elem.ops[1]  = OpW1;
        elem.last_op = OpIdxW'(1);
      end
      4: begin
        elem.dir     = DirDown;
        elem.ops[0]  = OpR1;
        elem.ops[1]  = OpW0;
        elem.last_op = OpIdxW'(1);
      end
      5: begin
        elem.ops[0] = OpR0;
      end
      default: begin
        elem = '0;
      end
    endcase
    return elem;
  endfunction

  // ---------------------------------------------------------------------------
  // Port selection
  // ---------------------------------------------------------------------------
  typedef enum logic {
    WinIdle = 1'b0,
    WinBusy = 1'b1
  } win_e;

  win_e                win_state_q;
  logic                win_tap_q;

  logic                apb_access;
  logic                tap_in_window;
  logic                acc_valid;
  logic                acc_write;
  logic [RegAddrW-1:0] acc_addr;
  logic [RegDataW-1:0] acc_wdata;
  logic                acc_strb_ok;

  assign tap_in_window = (win_state_q == WinBusy) && win_tap_q;

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  logic                aligned;
  logic                sel_id;
  logic                sel_ctrl;
  logic                sel_cmd;
  logic                sel_status;
  logic                sel_error;
  logic                sel_group_mask;
  logic                sel_bg_mask;
  logic                sel_prog_len;
  logic                sel_cycles;
  logic                sel_irq_status;
  logic                sel_irq_enable;
  logic                sel_summary;
  logic                sel_elem;
  logic                sel_win;
  logic [ElemIdxW-1:0] elem_index;
  logic [  MacroW-1:0] acc_macro;
  logic [WinWordW-1:0] acc_word;

  assign aligned        = acc_addr[ByteW-1:0] == '0;
  assign elem_index     = acc_addr[ElemHi-1:ElemLo];
  assign acc_macro      = acc_addr[WinBit-1:WinMacroLo];
  assign acc_word       = acc_addr[WinMacroLo-1:WinWordLo];

  assign sel_id         = acc_addr == OffId;
  assign sel_ctrl       = acc_addr == OffCtrl;
  assign sel_cmd        = acc_addr == OffCmd;
  assign sel_status     = acc_addr == OffStatus;
  assign sel_error      = acc_addr == OffError;
  assign sel_group_mask = acc_addr == OffGroupMask;
  assign sel_bg_mask    = acc_addr == OffBgMask;
  assign sel_prog_len   = acc_addr == OffProgLen;
  assign sel_cycles     = acc_addr == OffCycles;
  assign sel_irq_status = acc_addr == OffIrqStatus;
  assign sel_irq_enable = acc_addr == OffIrqEnable;
  assign sel_summary    = acc_addr == OffSummary;
  assign sel_elem       = aligned && (acc_addr[RegAddrW-1:ElemHi] == OffElem[RegAddrW-1:ElemHi]);
  assign sel_win        = aligned && acc_addr[WinBit] && (acc_macro <= MacroW'(NumMacros - 1));

  // ---------------------------------------------------------------------------
  // Access rules
  // ---------------------------------------------------------------------------
  logic busy;
  logic mapped;
  logic read_only;
  logic protect;
  logic cmd_known;
  logic cmd_needs_idle;
  logic cmd_needs_image;
  logic cmd_refused;
  logic image_refused;
  logic wr_err;
  logic acc_err;
  logic acc_win_read;
  logic acc_fire;
  logic commit;

  assign mapped = sel_id || sel_ctrl || sel_cmd || sel_status || sel_error || sel_group_mask
               || sel_bg_mask || sel_prog_len || sel_cycles || sel_irq_status
               || sel_irq_enable || sel_summary || sel_elem || sel_win;

  assign read_only = sel_id || sel_status || sel_error || sel_cycles || sel_summary || sel_win;
  assign protect = sel_ctrl || sel_group_mask || sel_bg_mask || sel_prog_len || sel_elem;

  assign cmd_known = (acc_wdata >= RegDataW'(CmdRun)) && (acc_wdata <= RegDataW'(CmdAbort));
  assign cmd_needs_idle = acc_wdata != RegDataW'(CmdAbort);
  assign cmd_needs_image = (acc_wdata == RegDataW'(CmdRun)) || (acc_wdata == RegDataW'(CmdProgram));
  assign cmd_refused     = !cmd_known || (cmd_needs_idle && busy)
                        || (cmd_needs_image && !image_valid_i);

  assign wr_err = !acc_strb_ok || !mapped || read_only || (protect && busy)
               || (sel_cmd && cmd_refused);

  assign acc_err = acc_write ? wr_err : !mapped;
  assign acc_win_read = !acc_write && sel_win;
  assign acc_fire = acc_valid && !acc_win_read;
  assign commit = acc_fire && acc_write && !wr_err;

  // A refused RUN or FUSE_PROGRAM records its cause only when it was refused
  // for the image alone
  assign image_refused = acc_fire && acc_write && acc_strb_ok && sel_cmd && cmd_known
                      && cmd_needs_image && !busy && !image_valid_i;

  // ---------------------------------------------------------------------------
  // Configuration registers
  // ---------------------------------------------------------------------------
  logic                      repair_en_q;
  logic      [NumGroups-1:0] group_mask_q;
  logic      [   NumBgs-1:0] bg_mask_q;
  logic      [ ElemIdxW-1:0] prog_len_q;
  bgw_elem_t [ NumElems-1:0] elem_q;
  logic      [  NumIrqs-1:0] irq_enable_q;
  logic      [  NumIrqs-1:0] irq_status_q;
  logic      [  NumIrqs-1:0] irq_set;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      repair_en_q  <= 1'b1;
      group_mask_q <= '1;
      bg_mask_q    <= NumBgs'(1);
      prog_len_q   <= ElemIdxW'(5);
      irq_enable_q <= '0;
      irq_status_q <= '0;
      for (int e = 0; e < NumElems; e++) begin
        elem_q[e] <= reset_elem(e);
      end
    end else begin
      if (commit && sel_ctrl) begin
        repair_en_q <= acc_wdata[0];
      end
      if (commit && sel_group_mask) begin
        group_mask_q <= acc_wdata[NumGroups-1:0];
      end
      if (commit && sel_bg_mask) begin
        bg_mask_q <= acc_wdata[NumBgs-1:0];
      end
      if (commit && sel_prog_len) begin
        prog_len_q <= acc_wdata[ElemIdxW-1:0];
      end
      if (commit && sel_irq_enable) begin
        irq_enable_q <= acc_wdata[NumIrqs-1:0];
      end
      if (commit && sel_elem) begin
        elem_q[elem_index] <= {acc_wdata[ElemOpsLo+:ElemOpsW], acc_wdata[ElemCtrlW-1:0]};
      end

      // Write one to clear, an event in the same cycle wins
      irq_status_q <= (irq_status_q & ~((commit && sel_irq_status) ? acc_wdata[NumIrqs-1:0]
                                                                    : '0)) | irq_set;
    end
  end

  assign prog_o      = elem_q;
  assign last_elem_o = prog_len_q;
  assign bg_mask_o   = bg_mask_q;
  assign irq_o       = |(irq_status_q & irq_enable_q);

  // ---------------------------------------------------------------------------
  // Scheduler
  // ---------------------------------------------------------------------------
  logic                         cmd_write;
  logic                         done;
  logic                         pass;
  logic                         boot_done;
  logic                         aborted;
  logic     [       GroupW-1:0] group;
  bgw_err_e                     err_code;
  logic     [FuseEntryIdxW-1:0] err_entry;
  logic                         sum_fault;
  logic                         sum_repaired;
  logic                         sum_irreparable;
  logic     [   RetestSatW-1:0] sum_retests;
  logic                         first_op;
  logic                         req_marker;
  logic     [     RegDataW-1:0] cycles;

  assign cmd_write = commit && sel_cmd;

  bgw_sched_track u_track (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .test_req_i  (test_req_i),
      .fail_i      (fail_i),
      .first_op_o  (first_op),
      .req_marker_o(req_marker),
      .cycles_o    (cycles)
  );

  bgw_sched #(
      .RetestSatW(RetestSatW)
  ) u_sched (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cmd_run_i        (cmd_write && (acc_wdata[CmdW-1:0] == CmdRun)),
      .cmd_load_i       (cmd_write && (acc_wdata[CmdW-1:0] == CmdLoad)),
      .cmd_program_i    (cmd_write && (acc_wdata[CmdW-1:0] == CmdProgram)),
      .cmd_abort_i      (cmd_write && (acc_wdata[CmdW-1:0] == CmdAbort)),
      .image_refused_i  (image_refused),
      .repair_en_i      (repair_en_q),
      .group_mask_i     (group_mask_q),
      .boot_en_i        (boot_en_i),
      .busy_o           (busy),
      .done_o           (done),
      .pass_o           (pass),
      .boot_done_o      (boot_done),
      .aborted_o        (aborted),
      .group_o          (group),
      .err_code_o       (err_code),
      .err_entry_o      (err_entry),
      .sum_fault_o      (sum_fault),
      .sum_repaired_o   (sum_repaired),
      .sum_irreparable_o(sum_irreparable),
      .sum_retests_o    (sum_retests),
      .irq_done_o       (irq_set[IrqDone]),
      .irq_error_o      (irq_set[IrqError]),
      .irq_irreparable_o(irq_set[IrqIrreparable]),
      .bisr_done_o      (bisr_done_o),
      .bisr_pass_o      (bisr_pass_o),
      .start_valid_o    (start_valid_o),
      .start_ready_i    (start_ready_i),
      .start_group_o    (start_group_o),
      .abort_o          (abort_o),
      .march_busy_i     (march_busy_i),
      .req_active_i     (test_req_i.active),
      .first_op_i       (first_op),
      .req_group_i      (test_req_i.group),
      .req_marker_i     (req_marker),
      .idle_free_i      (idle_free_i),
      .eos_i            (eos_i),
      .eos_abort_i      (eos_abort_i),
      .rep_cmd_valid_o  (rep_cmd_valid_o),
      .rep_cmd_ready_i  (rep_cmd_ready_i),
      .rep_cmd_o        (rep_cmd_o),
      .rep_group_o      (rep_group_o),
      .rep_apply_o      (rep_apply_o),
      .rep_done_i       (rep_done_i),
      .rep_status_i     (rep_status_i)
  );

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  logic                err_flag;
  logic [RegDataW-1:0] status_word;
  logic [RegDataW-1:0] rd_data;

  assign err_flag = err_code != ErrNone;

  always_comb begin
    status_word                    = '0;
    status_word[StBusy]            = busy;
    status_word[StDone]            = done;
    status_word[StPass]            = pass;
    status_word[StImageValid]      = image_valid_i;
    status_word[StError]           = err_flag;
    status_word[StBootDone]        = boot_done;
    status_word[StAborted]         = aborted;
    status_word[StGroupLo+:GroupW] = group;
  end

  always_comb begin
    rd_data = '0;
    unique case (1'b1)
      sel_id:         rd_data = IdValue;
      sel_ctrl:       rd_data[0] = repair_en_q;
      sel_status:     rd_data = status_word;
      sel_error: begin
        rd_data[ErrCodeW-1:0]              = err_code;
        rd_data[ErrEntryLo+:FuseEntryIdxW] = err_entry;
      end
      sel_group_mask: rd_data[NumGroups-1:0] = group_mask_q;
      sel_bg_mask:    rd_data[NumBgs-1:0] = bg_mask_q;
      sel_prog_len:   rd_data[ElemIdxW-1:0] = prog_len_q;
      sel_cycles:     rd_data = cycles;
      sel_irq_status: rd_data[NumIrqs-1:0] = irq_status_q;
      sel_irq_enable: rd_data[NumIrqs-1:0] = irq_enable_q;
      sel_summary: begin
        rd_data[SumFault]                 = sum_fault;
        rd_data[SumRepaired]              = sum_repaired;
        rd_data[SumIrrep]                 = sum_irreparable;
        rd_data[SumRetestsLo+:RetestSatW] = sum_retests;
      end
      sel_elem: begin
        rd_data[ElemCtrlW-1:0]       = elem_q[elem_index][ElemCtrlW-1:0];
        rd_data[ElemOpsLo+:ElemOpsW] = elem_q[elem_index].ops;
      end
      default:        rd_data = '0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Repair window
  // ---------------------------------------------------------------------------
  // One request at a time. An APB window read that finds a TAP read in
  // progress is retried in every cycle of its access phase until the window
  // is free.
  logic                win_start;
  logic [  MacroW-1:0] win_macro_q;
  logic [WinWordW-1:0] win_word_q;
  logic                win_done;

  assign win_start = acc_valid && acc_win_read && (win_state_q == WinIdle);
  assign win_done  = (win_state_q == WinBusy) && win_ack_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_state_q <= WinIdle;
      win_tap_q   <= 1'b0;
      win_macro_q <= '0;
      win_word_q  <= '0;
    end else begin
      if (win_start) begin
        win_state_q <= WinBusy;
        win_tap_q   <= !apb_access;
        win_macro_q <= acc_macro;
        win_word_q  <= acc_word;
      end else if (win_done) begin
        win_state_q <= WinIdle;
      end
    end
  end

  assign win_req_o   = win_state_q == WinBusy;
  assign win_macro_o = win_macro_q;
  assign win_word_o  = win_word_q;

  // ---------------------------------------------------------------------------
  // Access port
  // ---------------------------------------------------------------------------
  // TAP status
  logic [TapStatusW-1:0] tap_status;

  assign tap_status = {
    bisr_pass_o, bisr_done_o, boot_done, err_flag, image_valid_i, pass, done, busy
  };

  // A window read is answered from win_rdata_i when the window acknowledges
  // it, so it takes the port's path for later reads.
  bgw_reg_port #(
      .ApbAddrW (RegAddrW),
      .StatusW  (TapStatusW),
      .LateReads(1'b1)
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
      .late_read_i  (acc_win_read),
      .late_idle_i  (win_state_q == WinIdle),
      .late_tap_i   (tap_in_window),
      .late_done_i  (win_done),
      .late_rdata_i (win_rdata_i)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `BGW_ASSERT(
      a_no_program_write_busy,
      commit && busy |-> !(sel_ctrl || sel_group_mask || sel_bg_mask || sel_prog_len || sel_elem),
      clk_i, rst_ni)
  `BGW_ASSERT(a_program_stable_busy, busy |=> $stable(elem_q) && $stable(prog_len_q) && $stable
                                     (bg_mask_q), clk_i, rst_ni)
  `BGW_ASSERT(a_cmd_only_idle, cmd_write && (acc_wdata[CmdW-1:0] != CmdAbort) |-> !busy, clk_i,
              rst_ni)
  `BGW_ASSERT(
      a_cmd_needs_image,
      cmd_write && ((acc_wdata[CmdW-1:0] == CmdRun) || (acc_wdata[CmdW-1:0] == CmdProgram)) |-> image_valid_i,
      clk_i, rst_ni)
  `BGW_ASSERT(a_win_held, win_req_o && !win_ack_i |=> win_req_o && $stable(win_macro_o) && $stable
                          (win_word_o), clk_i, rst_ni)
  `BGW_ASSERT(a_win_ack_with_req, win_ack_i |-> win_req_o, clk_i, rst_ni)
  `BGW_ASSERT(a_win_macro_range, win_req_o |-> win_macro_o <= MacroW'(NumMacros - 1), clk_i, rst_ni)
  `BGW_ASSERT_KNOWN(a_irq_known, irq_o, clk_i, rst_ni)
  `BGW_ASSERT_KNOWN(a_win_req_known, win_req_o, clk_i, rst_ni)

  `BGW_COVER(c_win_wait_apb, apb_access && acc_win_read && win_tap_q && win_req_o, clk_i, rst_ni)

endmodule
