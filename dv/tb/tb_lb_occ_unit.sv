// =============================================================================
// tb_lb_occ_unit.sv
// Clock controller with its core reset synchronizer
// =============================================================================

module tb_lb_occ_unit
  import bgw_lb_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                slice_rst_ni,
    input  logic                test_clk_i,
    input  logic [         1:0] mode_i,
    input  logic [CaptureW-1:0] capture_i,
    input  logic [ SettleW-1:0] settle_i,
    input  logic                take_i,
    input  logic                pulse_i,
    input  logic                tester_se_i,
    output logic                scan_clk_o,
    output logic                test_mode_o,
    output logic                slice_taken_o,
    output logic                slice_in_reset_o,
    output logic                burst_busy_o,

    // Internal state seen by the test
    output logic core_rst_no,
    output logic clk_sel_o,
    output logic core_en_o,
    output logic tester_en_o
);

  logic     rst_core_n;
  lb_mode_e mode;

  assign mode = lb_mode_e'(mode_i);

  bgw_rst_sync u_rst_sync_core (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_core_n)
  );

  bgw_lb_occ u_occ (
      .clk_i           (clk_i),
      .rst_ni          (rst_core_n),
      .slice_rst_ni    (slice_rst_ni),
      .test_clk_i      (test_clk_i),
      .mode_i          (mode),
      .capture_i       (capture_i),
      .settle_i        (settle_i),
      .take_i          (take_i),
      .pulse_i         (pulse_i),
      .tester_se_i     (tester_se_i),
      .scan_clk_o      (scan_clk_o),
      .test_mode_o     (test_mode_o),
      .slice_taken_o   (slice_taken_o),
      .slice_in_reset_o(slice_in_reset_o),
      .burst_busy_o    (burst_busy_o)
  );

  assign core_rst_no = rst_core_n;
  assign clk_sel_o   = u_occ.tester_sel_q;
  assign core_en_o   = u_occ.core_en;
  assign tester_en_o = u_occ.tester_en_q;

endmodule
