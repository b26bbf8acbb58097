// =============================================================================
// tb_lb_regs_unit.sv
// Logic test register file with flat ports
// =============================================================================

module tb_lb_regs_unit
  import bgw_pkg::*;
  import bgw_lb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB4
    input  logic                 psel_i,
    input  logic                 penable_i,
    input  logic                 pwrite_i,
    input  logic [  LbAddrW-1:0] paddr_i,
    input  logic [  LbDataW-1:0] pwdata_i,
    input  logic [LbDataW/8-1:0] pstrb_i,
    output logic [  LbDataW-1:0] prdata_o,
    output logic                 pready_o,
    output logic                 pslverr_o,
    output logic                 irq_o,

    // TAP register access, core side
    input  logic                    tap_valid_i,
    input  logic                    tap_write_i,
    input  logic [    RegAddrW-1:0] tap_addr_i,
    input  logic [    RegDataW-1:0] tap_wdata_i,
    output logic                    tap_ready_o,
    output logic                    tap_err_o,
    output logic [    RegDataW-1:0] tap_rdata_o,
    output logic [LbTapStatusW-1:0] tap_status_o,

    // Boot
    input  logic boot_en_i,
    output logic lbist_done_o,
    output logic lbist_pass_o,

    // Configuration, observed
    output logic [    LfsrW-1:0] seed_o,
    output logic [ PatternW-1:0] patterns_o,
    output logic [ShiftLenW-1:0] shift_len_o,
    output logic [ DividerW-1:0] divider_o,
    output logic [ CaptureW-1:0] capture_o,
    output logic [  SettleW-1:0] settle_o,
    output logic [ TimeoutW-1:0] timeout_o,
    output logic [    MisrW-1:0] expect_o,
    output logic [          1:0] mode_o,
    output logic [NumChains-1:0] mask_o,
    output logic                 start_o,
    output logic                 abort_o,

    // Sequencer and scan units, modeled by the test
    input logic                seq_busy_i,
    input logic [         3:0] seq_phase_i,
    input logic                seq_done_i,
    input logic                seq_pass_i,
    input logic                seq_fail_i,
    input logic                seq_aborted_i,
    input logic [         2:0] seq_err_i,
    input logic [PatternW-1:0] seq_patterns_done_i,
    input logic [  CycleW-1:0] seq_cycles_i,
    input logic [   MisrW-1:0] misr_i,
    input logic                slice_taken_i,
    input logic                slice_rst_ni
);

  // The slice reset reaches the register file as in bgw_lbist_top: raw, and
  // through the clock controller's synchronizers
  logic slice_rst_n;
  logic slice_in_reset;

  bgw_rst_sync u_rst_sync_slice (
      .clk_i (clk_i),
      .rst_ni(slice_rst_ni),
      .rst_no(slice_rst_n)
  );

  bgw_sync #(
      .Width   (1),
      .ResetVal(1'b0)
  ) u_sync_slice_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (!slice_rst_n),
      .q_o   (slice_in_reset)
  );

  bgw_reg_req_t   tap_req;
  bgw_reg_rsp_t   tap_rsp;
  lb_cfg_t        cfg;
  lb_mode_e       mode;
  lb_seq_status_t seq_status;

  // ---------------------------------------------------------------------------
  // Flat ports
  // ---------------------------------------------------------------------------
  assign tap_req.valid            = tap_valid_i;
  assign tap_req.write            = tap_write_i;
  assign tap_req.addr             = tap_addr_i;
  assign tap_req.wdata            = tap_wdata_i;
  assign tap_ready_o              = tap_rsp.ready;
  assign tap_err_o                = tap_rsp.err;
  assign tap_rdata_o              = tap_rsp.rdata;

  assign seed_o                   = cfg.seed;
  assign patterns_o               = cfg.patterns;
  assign shift_len_o              = cfg.shift_len;
  assign divider_o                = cfg.divider;
  assign capture_o                = cfg.capture;
  assign settle_o                 = cfg.settle;
  assign timeout_o                = cfg.timeout;
  assign expect_o                 = cfg.expect_sig;
  assign mode_o                   = mode;

  assign seq_status.busy          = seq_busy_i;
  assign seq_status.phase         = lb_phase_e'(seq_phase_i);
  assign seq_status.done          = seq_done_i;
  assign seq_status.pass          = seq_pass_i;
  assign seq_status.fail          = seq_fail_i;
  assign seq_status.aborted       = seq_aborted_i;
  assign seq_status.err           = lb_err_e'(seq_err_i);
  assign seq_status.patterns_done = seq_patterns_done_i;
  assign seq_status.cycles        = seq_cycles_i;

  // ---------------------------------------------------------------------------
  // Register file
  // ---------------------------------------------------------------------------
  bgw_lb_regs #(
      .BootSeed    (64'h0123_4567_89AB_CDEF),
      .BootPatterns(24'd1024),
      .BootShiftLen(11'd100),
      .BootDivider (4'd2),
      .BootCapture (3'd3),
      .BootSettle  (4'd5),
      .BootTimeout (16'd300),
      .BootExpect  (64'hFEDC_BA98_7654_3210),
      .BootMask    ({8{32'hA5A5_0F0F}})
  ) u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .paddr_i         (paddr_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .pprot_i         (3'b000),
      .prdata_o        (prdata_o),
      .pready_o        (pready_o),
      .pslverr_o       (pslverr_o),
      .irq_o           (irq_o),
      .tap_req_i       (tap_req),
      .tap_rsp_o       (tap_rsp),
      .tap_status_o    (tap_status_o),
      .boot_en_i       (boot_en_i),
      .lbist_done_o    (lbist_done_o),
      .lbist_pass_o    (lbist_pass_o),
      .cfg_o           (cfg),
      .mode_o          (mode),
      .mask_o          (mask_o),
      .start_o         (start_o),
      .abort_o         (abort_o),
      .seq_status_i    (seq_status),
      .misr_i          (misr_i),
      .slice_taken_i   (slice_taken_i),
      .slice_in_reset_i(slice_in_reset),
      .slice_rst_ni    (slice_rst_ni)
  );

endmodule
