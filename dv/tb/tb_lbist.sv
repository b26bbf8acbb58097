// =============================================================================
// tb_lbist.sv
// Logic test harness: subsystem, slice model, clock monitor
// =============================================================================

module tb_lbist #(
    parameter int unsigned         MaxLen       = 32,
    parameter logic        [ 31:0] IdCode       = 32'h0000_0003,
    parameter logic        [ 63:0] BootSeed     = 64'h0000_0000_0000_0001,
    parameter logic        [ 23:0] BootPatterns = 24'd1024,
    parameter logic        [ 10:0] BootShiftLen = 11'd1024,
    parameter logic        [  3:0] BootDivider  = 4'd1,
    parameter logic        [  2:0] BootCapture  = 3'd2,
    parameter logic        [  3:0] BootSettle   = 4'd4,
    parameter logic        [ 15:0] BootTimeout  = 16'd4096,
    parameter logic        [ 63:0] BootExpect   = 64'h0,
    parameter logic        [255:0] BootMask     = '0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic tck_i,
    input logic trst_ni,
    input logic test_clk_i,

    // APB, named for the cocotb bus driver
    input  logic        apb_psel,
    input  logic        apb_penable,
    input  logic        apb_pwrite,
    input  logic [ 7:0] apb_paddr,
    input  logic [31:0] apb_pwdata,
    input  logic [ 3:0] apb_pstrb,
    input  logic [ 2:0] apb_pprot,
    output logic [31:0] apb_prdata,
    output logic        apb_pready,
    output logic        apb_pslverr,
    output logic        irq_o,

    // Boot
    input  logic boot_en_i,
    output logic lbist_done_o,
    output logic lbist_pass_o,

    // Tester and TAP
    input  logic       tester_se_i,
    input  logic       tester_update_i,
    input  logic [7:0] tester_si_i,
    output logic [7:0] tester_so_o,
    input  logic       tms_i,
    input  logic       tdi_i,
    output logic       tdo_o,
    output logic       tdo_en_o,

    // Slice side, watched
    input  logic         slice_rst_ni,
    output logic         scan_clk_o,
    output logic         scan_en_o,
    output logic [255:0] chain_si_o,
    output logic [255:0] chain_so_i,
    output logic         test_mode_o,
    output logic         quiesce_req_o,
    output logic         quiesce_ack_i,

    // Slice model controls
    input  logic [      15:0] quiesce_delay_i,
    output logic [      31:0] quiesce_pulses_o,
    input  logic              fault_we_i,
    input  logic [       2:0] fault_index_i,
    input  logic [       2:0] fault_kind_i,
    input  logic [      19:0] fault_cell_i,
    input  logic [       7:0] fault_chain_i,
    input  logic [       9:0] fault_position_i,
    input  logic [     255:0] x_chains_i,
    input  logic              x_literal_i,
    input  logic [      31:0] x_seed_i,
    input  logic [       7:0] probe_chain_i,
    output logic [MaxLen-1:0] probe_cells_o,
    output logic [      31:0] shifts_o,
    output logic [      31:0] captures_o,

    // Monitors
    input  logic        monitor_en_i,
    output logic [31:0] clock_errors_o,
    output logic [31:0] core_pulses_o,
    output logic [31:0] tester_pulses_o,
    input  logic        edge_log_i,
    output logic [31:0] cycle_o,
    output logic [15:0] max_len_o
);

  assign max_len_o = 16'(MaxLen);

  // Power-on: the core reset takes effect only at clk_i edges, so from the
  // random start state it is held in effect until the clock has run three
  // edges with rst_ni low, as after the specification's four edges. The
  // coverage models start from zero, which is already in reset, and a netlist
  // starts from X, which the core reset clears once it takes effect.
`ifndef VERILATOR
`ifndef BGW_GATE_NETLIST
  initial begin
    force u_top.rst_core_n = 1'b0;
    repeat (3) @(posedge clk_i);
    #0.1 release u_top.rst_core_n;
  end
`endif
`endif

  // ---------------------------------------------------------------------------
  // Subsystem
  // ---------------------------------------------------------------------------
  bgw_lbist_top #(
      .IdCode      (IdCode),
      .BootSeed    (BootSeed),
      .BootPatterns(BootPatterns),
      .BootShiftLen(BootShiftLen),
      .BootDivider (BootDivider),
      .BootCapture (BootCapture),
      .BootSettle  (BootSettle),
      .BootTimeout (BootTimeout),
      .BootExpect  (BootExpect),
      .BootMask    (BootMask)
  ) u_top (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tck_i          (tck_i),
      .trst_ni        (trst_ni),
      .test_clk_i     (test_clk_i),
      .psel_i         (apb_psel),
      .penable_i      (apb_penable),
      .pwrite_i       (apb_pwrite),
      .paddr_i        (apb_paddr),
      .pwdata_i       (apb_pwdata),
      .pstrb_i        (apb_pstrb),
      .pprot_i        (apb_pprot),
      .prdata_o       (apb_prdata),
      .pready_o       (apb_pready),
      .pslverr_o      (apb_pslverr),
      .irq_o          (irq_o),
      .boot_en_i      (boot_en_i),
      .lbist_done_o   (lbist_done_o),
      .lbist_pass_o   (lbist_pass_o),
      .tester_se_i    (tester_se_i),
      .tester_update_i(tester_update_i),
      .tester_si_i    (tester_si_i),
      .tester_so_o    (tester_so_o),
      .tms_i          (tms_i),
      .tdi_i          (tdi_i),
      .tdo_o          (tdo_o),
      .tdo_en_o       (tdo_en_o),
      .slice_rst_ni   (slice_rst_ni),
      .scan_clk_o     (scan_clk_o),
      .scan_en_o      (scan_en_o),
      .chain_si_o     (chain_si_o),
      .chain_so_i     (chain_so_i),
      .test_mode_o    (test_mode_o),
      .quiesce_req_o  (quiesce_req_o),
      .quiesce_ack_i  (quiesce_ack_i)
  );

  // ---------------------------------------------------------------------------
  // Slice model
  // ---------------------------------------------------------------------------
  bgw_lb_slice_model #(
      .MaxLen(MaxLen)
  ) u_slice (
      .clk_i           (clk_i),
      .slice_rst_ni    (slice_rst_ni),
      .scan_clk_i      (scan_clk_o),
      .scan_en_i       (scan_en_o),
      .test_mode_i     (test_mode_o),
      .chain_si_i      (chain_si_o),
      .chain_so_o      (chain_so_i),
      .quiesce_req_i   (quiesce_req_o),
      .quiesce_ack_o   (quiesce_ack_i),
      .quiesce_delay_i (quiesce_delay_i),
      .quiesce_pulses_o(quiesce_pulses_o),
      .fault_we_i      (fault_we_i),
      .fault_index_i   (fault_index_i),
      .fault_kind_i    (fault_kind_i),
      .fault_cell_i    (fault_cell_i),
      .fault_chain_i   (fault_chain_i),
      .fault_position_i(fault_position_i),
      .x_chains_i      (x_chains_i),
      .x_literal_i     (x_literal_i),
      .x_seed_i        (x_seed_i),
      .probe_chain_i   (probe_chain_i),
      .probe_cells_o   (probe_cells_o),
      .shifts_o        (shifts_o),
      .captures_o      (captures_o)
  );

  // ---------------------------------------------------------------------------
  // Clock monitor
  // ---------------------------------------------------------------------------
  logic [31:0] phase_errors;
  logic [31:0] edge_errors;

  bgw_lb_clock_monitor u_clock_monitor (
      .clk_i          (clk_i),
      .test_clk_i     (test_clk_i),
      .scan_clk_i     (scan_clk_o),
      .enable_i       (monitor_en_i),
      .errors_o       (phase_errors),
      .core_pulses_o  (core_pulses_o),
      .tester_pulses_o(tester_pulses_o)
  );

  // Gate enables, select and slice-side strobes change only at clk_i edges.
  // A synthesized netlist keeps none of these signals, so there the monitor is
  // left out and only the clock monitor counts errors.
`ifdef BGW_GATE_NETLIST
  assign edge_errors = '0;
`else
  bgw_lb_edge_monitor u_edge_monitor (
      .clk_i           (clk_i),
      .test_clk_i      (test_clk_i),
      .rst_ni          (rst_ni),
      .enable_i        (monitor_en_i),
      .slice_rst_n_i   (u_top.u_occ.slice_rst_n),
      .slice_in_reset_i(u_top.u_occ.slice_in_reset),
      .tester_mode_i   (u_top.u_occ.tester_mode),
      .core_en_i       (u_top.u_occ.core_en),
      .tester_en_i     (u_top.u_occ.tester_en_q),
      .select_i        (u_top.u_occ.tester_sel_q),
      .slice_state_i   ({u_top.u_occ.func_owner_q, u_top.u_occ.test_mode_q,
                         u_top.u_occ.tester_sel_q}),
      .strobes_i       ({u_top.u_occ.take_strobe, u_top.u_occ.sel_core_strobe,
                         u_top.u_occ.sel_tester_strobe}),
      .errors_o        (edge_errors)
  );
`endif

  assign clock_errors_o = phase_errors + edge_errors;

  // ---------------------------------------------------------------------------
  // Edge log: one line for each core edge while edge_log_i is high
  // ---------------------------------------------------------------------------
  // Line for edge n: n, a scan pulse at n, then scan_en_o, quiesce_req_o,
  // quiesce_ack_i, test_mode_o, apb_pready and irq_o as held in the cycle
  // that ends at n. The values are read as edge n rises, before any register
  // updates, and written at the falling edge after it.
  logic    [31:0] cycle_q;
  realtime        core_rise;
  realtime        scan_rise;
  logic    [ 5:0] held_q;
  integer         edge_file;

  assign cycle_o = cycle_q;

  initial begin
    cycle_q   = '0;
    held_q    = '0;
    core_rise = -1.0;
    scan_rise = -2.0;
    edge_file = $fopen("lbist_edges.log", "w");
  end

  always @(posedge clk_i) begin
    core_rise = $realtime;
    held_q    = {scan_en_o, quiesce_req_o, quiesce_ack_i, test_mode_o, apb_pready, irq_o};
    cycle_q <= cycle_q + 32'd1;
  end

  always @(posedge scan_clk_o) scan_rise = $realtime;

  always @(negedge clk_i) begin
    if (edge_log_i === 1'b1) begin
      $fdisplay(edge_file, "%0d %0d %b", cycle_q, (scan_rise == core_rise), held_q);
    end
  end

  always @(negedge edge_log_i) $fflush(edge_file);

endmodule
