// =============================================================================
// tb_lb_seq_unit.sv
// LBIST sequencer with flat ports for unit tests
// =============================================================================

module tb_lb_seq_unit
  import bgw_lb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Configuration fields
    input logic [ PatternW-1:0] patterns_i,
    input logic [ShiftLenW-1:0] shift_len_i,
    input logic [ DividerW-1:0] divider_i,
    input logic [ CaptureW-1:0] capture_i,
    input logic [  SettleW-1:0] settle_i,
    input logic [ TimeoutW-1:0] timeout_i,
    input logic [    MisrW-1:0] expect_i,
    input logic [    LfsrW-1:0] seed_i,

    // Commands and slice
    input  logic start_i,
    input  logic abort_i,
    input  logic slice_taken_i,
    input  logic slice_in_reset_i,
    output logic quiesce_req_o,
    input  logic quiesce_ack_i,
    output logic take_o,
    output logic pulse_o,

    // Scan controls
    output logic             scan_en_o,
    output logic             lfsr_load_o,
    output logic             lfsr_shift_o,
    output logic             misr_clear_o,
    output logic             misr_shift_o,
    input  logic [MisrW-1:0] misr_i,

    // Status fields
    output logic                busy_o,
    output logic [         3:0] phase_o,
    output logic                done_o,
    output logic                pass_o,
    output logic                fail_o,
    output logic                aborted_o,
    output logic [         2:0] err_o,
    output logic [PatternW-1:0] patterns_done_o,
    output logic [  CycleW-1:0] cycles_o
);

  lb_cfg_t        cfg;
  lb_scan_ctl_t   scan_ctl;
  lb_seq_status_t status;

  always_comb begin
    cfg            = '0;
    cfg.seed       = seed_i;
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
      .slice_taken_i   (slice_taken_i),
      .slice_in_reset_i(slice_in_reset_i),
      .quiesce_req_o   (quiesce_req_o),
      .quiesce_ack_i   (quiesce_ack_i),
      .take_o          (take_o),
      .pulse_o         (pulse_o),
      .scan_ctl_o      (scan_ctl),
      .misr_i          (misr_i),
      .status_o        (status)
  );

  assign scan_en_o       = scan_ctl.scan_en;
  assign lfsr_load_o     = scan_ctl.lfsr_load;
  assign lfsr_shift_o    = scan_ctl.lfsr_shift;
  assign misr_clear_o    = scan_ctl.misr_clear;
  assign misr_shift_o    = scan_ctl.misr_shift;

  assign busy_o          = status.busy;
  assign phase_o         = status.phase;
  assign done_o          = status.done;
  assign pass_o          = status.pass;
  assign fail_o          = status.fail;
  assign aborted_o       = status.aborted;
  assign err_o           = status.err;
  assign patterns_done_o = status.patterns_done;
  assign cycles_o        = status.cycles;

endmodule
