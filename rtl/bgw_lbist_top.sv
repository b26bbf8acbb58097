// =============================================================================
// bgw_lbist_top.sv
// Logic BIST and scan compression of one cache slice
// =============================================================================

`include "bgw_assert.svh"

module bgw_lbist_top
  import bgw_pkg::*;
  import bgw_lb_pkg::*;
#(
    parameter logic [31:0]           IdCode       = 32'h0000_0003,
    parameter logic [LfsrW-1:0]      BootSeed     = 64'h0000_0000_0000_0001,
    parameter logic [PatternW-1:0]   BootPatterns = 24'd1024,
    parameter logic [ShiftLenW-1:0]  BootShiftLen = 11'd1024,
    parameter logic [DividerW-1:0]   BootDivider  = 4'd1,
    parameter logic [CaptureW-1:0]   BootCapture  = 3'd2,
    parameter logic [SettleW-1:0]    BootSettle   = 4'd4,
    parameter logic [TimeoutW-1:0]   BootTimeout  = 16'd4096,
    parameter logic [MisrW-1:0]      BootExpect   = 64'h0,
    parameter logic [NumChains-1:0]  BootMask     = '0
) (
    // Clocks and resets
    input logic clk_i,
    input logic rst_ni,
    input logic tck_i,
    input logic trst_ni,
    input logic test_clk_i,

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

    // Boot
    input  logic boot_en_i,
    output logic lbist_done_o,
    output logic lbist_pass_o,

    // Tester
    input  logic                   tester_se_i,
    input  logic                   tester_update_i,
    input  logic [NumChannels-1:0] tester_si_i,
    output logic [NumChannels-1:0] tester_so_o,
    input  logic                   tms_i,
    input  logic                   tdi_i,
    output logic                   tdo_o,
    output logic                   tdo_en_o,

    // Slice
    input  logic                 slice_rst_ni,
    output logic                 scan_clk_o,
    output logic                 scan_en_o,
    output logic [NumChains-1:0] chain_si_o,
    input  logic [NumChains-1:0] chain_so_i,
    output logic                 test_mode_o,
    output logic                 quiesce_req_o,
    input  logic                 quiesce_ack_i
);

  // ---------------------------------------------------------------------------
  // Reset synchronizers
  // ---------------------------------------------------------------------------
  // The core reset asserts and releases at rising edges of clk_i, so that no
  // register of the core domain changes between edges. Every strobe into the
  // clock controller's slice-side registers, both gate enables and the
  // multiplexer select come from that domain: the register file, the
  // sequencer, the clock controller and the TAP's core side.
  logic rst_core_n;
  logic rst_tck_n;

  bgw_rst_sync_edge u_rst_sync_core (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_core_n)
  );

  bgw_rst_sync u_rst_sync_tck (
      .clk_i (tck_i),
      .rst_ni(trst_ni),
      .rst_no(rst_tck_n)
  );

  // ---------------------------------------------------------------------------
  // Interconnect
  // ---------------------------------------------------------------------------
  bgw_reg_req_t                      tap_req;
  bgw_reg_rsp_t                      tap_rsp;
  logic           [LbTapStatusW-1:0] tap_status;
  lb_cfg_t                           cfg;
  lb_mode_e                          mode;
  logic           [   NumChains-1:0] mask;
  logic                              start;
  logic                              abort;
  lb_seq_status_t                    seq_status;
  lb_scan_ctl_t                      scan_ctl;
  logic                              take;
  logic                              pulse;
  logic                              slice_in_reset;
  logic                              slice_taken;
  logic                              burst_busy;
  logic           [       MisrW-1:0] misr;
  logic                              scan_clk;
  logic                              scan_en_tester;

  // ---------------------------------------------------------------------------
  // Register file
  // ---------------------------------------------------------------------------
  bgw_lb_regs #(
      .BootSeed    (BootSeed),
      .BootPatterns(BootPatterns),
      .BootShiftLen(BootShiftLen),
      .BootDivider (BootDivider),
      .BootCapture (BootCapture),
      .BootSettle  (BootSettle),
      .BootTimeout (BootTimeout),
      .BootExpect  (BootExpect),
      .BootMask    (BootMask)
  ) u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_core_n),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .paddr_i         (paddr_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .pprot_i         (pprot_i),
      .prdata_o        (prdata_o),
      .pready_o        (pready_o),
      .pslverr_o       (pslverr_o),
      .irq_o           (irq_o),
      .tap_req_i       (tap_req),
      .tap_rsp_o       (tap_rsp),
      .tap_status_o    (tap_status),
      .boot_en_i       (boot_en_i),
      .lbist_done_o    (lbist_done_o),
      .lbist_pass_o    (lbist_pass_o),
      .cfg_o           (cfg),
      .mode_o          (mode),
      .mask_o          (mask),
      .start_o         (start),
      .abort_o         (abort),
      .seq_status_i    (seq_status),
      .misr_i          (misr),
      .slice_taken_i   (slice_taken),
      .slice_in_reset_i(slice_in_reset),
      .slice_rst_ni    (slice_rst_ni)
  );

  // ---------------------------------------------------------------------------
  // LBIST sequencer
  // ---------------------------------------------------------------------------
  bgw_lb_seq u_seq (
      .clk_i           (clk_i),
      .rst_ni          (rst_core_n),
      .cfg_i           (cfg),
      .start_i         (start),
      .abort_i         (abort),
      .slice_taken_i   (slice_taken),
      .slice_in_reset_i(slice_in_reset),
      .quiesce_req_o   (quiesce_req_o),
      .quiesce_ack_i   (quiesce_ack_i),
      .take_o          (take),
      .pulse_o         (pulse),
      .scan_ctl_o      (scan_ctl),
      .misr_i          (misr),
      .status_o        (seq_status)
  );

  // ---------------------------------------------------------------------------
  // Clock controller
  // ---------------------------------------------------------------------------
  bgw_lb_occ u_occ (
      .clk_i           (clk_i),
      .rst_ni          (rst_core_n),
      .slice_rst_ni    (slice_rst_ni),
      .test_clk_i      (test_clk_i),
      .mode_i          (mode),
      .capture_i       (cfg.capture),
      .settle_i        (cfg.settle),
      .take_i          (take),
      .pulse_i         (pulse),
      .tester_se_i     (tester_se_i),
      .scan_clk_o      (scan_clk),
      .test_mode_o     (test_mode_o),
      .slice_taken_o   (slice_taken),
      .slice_in_reset_o(slice_in_reset),
      .burst_busy_o    (burst_busy)
  );

  assign scan_clk_o = scan_clk;

  // ---------------------------------------------------------------------------
  // Pattern generator and decompressor
  // ---------------------------------------------------------------------------
  bgw_lb_decomp u_decomp (
      .scan_clk_i     (scan_clk),
      .rst_ni         (rst_core_n),
      .mode_i         (mode),
      .seed_i         (cfg.seed),
      .lfsr_load_i    (scan_ctl.lfsr_load),
      .lfsr_shift_i   (scan_ctl.lfsr_shift),
      .tester_se_i    (tester_se_i),
      .tester_update_i(tester_update_i),
      .tester_si_i    (tester_si_i),
      .chain_so_i     (chain_so_i),
      .chain_si_o     (chain_si_o)
  );

  // ---------------------------------------------------------------------------
  // Compactor and signature register
  // ---------------------------------------------------------------------------
  bgw_lb_compact u_compact (
      .scan_clk_i  (scan_clk),
      .rst_ni      (rst_core_n),
      .mode_i      (mode),
      .mask_i      (mask),
      .misr_clear_i(scan_ctl.misr_clear),
      .misr_shift_i(scan_ctl.misr_shift),
      .chain_so_i  (chain_so_i),
      .misr_o      (misr),
      .tester_so_o (tester_so_o)
  );

  // ---------------------------------------------------------------------------
  // Scan enable: the tester drives it directly in its own modes
  // ---------------------------------------------------------------------------
  assign scan_en_tester = is_tester_mode(mode) && tester_se_i;
  assign scan_en_o      = scan_ctl.scan_en || scan_en_tester;

  // ---------------------------------------------------------------------------
  // Test access port
  // ---------------------------------------------------------------------------
  bgw_tap #(
      .IdCode (IdCode),
      .StatusW(LbTapStatusW)
  ) u_tap (
      .tck_i    (tck_i),
      .trst_ni  (rst_tck_n),
      .tms_i    (tms_i),
      .tdi_i    (tdi_i),
      .tdo_o    (tdo_o),
      .tdo_en_o (tdo_en_o),
      .clk_i    (clk_i),
      .rst_ni   (rst_core_n),
      .reg_req_o(tap_req),
      .reg_rsp_i(tap_rsp),
      .status_i (tap_status)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `BGW_ASSERT(a_scan_en_one_owner, !(scan_ctl.scan_en && is_tester_mode(mode)), clk_i, rst_core_n)
  `BGW_ASSERT(a_no_run_in_tester_mode, seq_status.busy |-> !is_tester_mode(mode), clk_i,
              rst_core_n)
  `BGW_ASSERT(a_no_burst_in_run, seq_status.busy |-> !burst_busy, clk_i, rst_core_n)
  `BGW_ASSERT_KNOWN(a_test_mode_known, test_mode_o, clk_i, rst_core_n)

endmodule
