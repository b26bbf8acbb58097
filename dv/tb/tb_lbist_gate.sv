// =============================================================================
// tb_lbist_gate.sv
// Synthesized subsystem under the RTL top's name
// =============================================================================

// The netlist is read with its module renamed to bgw_lbist_top_netlist, and
// this module takes the RTL top's name and parameters, so the logic test
// harness runs on it unchanged. The netlist holds the default parameters
// only, so any other value stops the simulation at time zero.
module bgw_lbist_top
  import bgw_lb_pkg::*;
#(
    parameter logic [31:0]          IdCode       = 32'h0000_0003,
    parameter logic [LfsrW-1:0]     BootSeed     = 64'h0000_0000_0000_0001,
    parameter logic [PatternW-1:0]  BootPatterns = 24'd1024,
    parameter logic [ShiftLenW-1:0] BootShiftLen = 11'd1024,
    parameter logic [DividerW-1:0]  BootDivider  = 4'd1,
    parameter logic [CaptureW-1:0]  BootCapture  = 3'd2,
    parameter logic [SettleW-1:0]   BootSettle   = 4'd4,
    parameter logic [TimeoutW-1:0]  BootTimeout  = 16'd4096,
    parameter logic [MisrW-1:0]     BootExpect   = 64'h0,
    parameter logic [NumChains-1:0] BootMask     = '0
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
  // Synthesized parameters
  // ---------------------------------------------------------------------------
  localparam logic [31:0]          SynthIdCode       = 32'h0000_0003;
  localparam logic [LfsrW-1:0]     SynthBootSeed     = 64'h0000_0000_0000_0001;
  localparam logic [PatternW-1:0]  SynthBootPatterns = 24'd1024;
  localparam logic [ShiftLenW-1:0] SynthBootShiftLen = 11'd1024;
  localparam logic [DividerW-1:0]  SynthBootDivider  = 4'd1;
  localparam logic [CaptureW-1:0]  SynthBootCapture  = 3'd2;
  localparam logic [SettleW-1:0]   SynthBootSettle   = 4'd4;
  localparam logic [TimeoutW-1:0]  SynthBootTimeout  = 16'd4096;
  localparam logic [MisrW-1:0]     SynthBootExpect   = 64'h0;
  localparam logic [NumChains-1:0] SynthBootMask     = '0;

  initial begin
    if (IdCode !== SynthIdCode || BootSeed !== SynthBootSeed
        || BootPatterns !== SynthBootPatterns || BootShiftLen !== SynthBootShiftLen
        || BootDivider !== SynthBootDivider || BootCapture !== SynthBootCapture
        || BootSettle !== SynthBootSettle || BootTimeout !== SynthBootTimeout
        || BootExpect !== SynthBootExpect || BootMask !== SynthBootMask) begin
      $fatal(1, "harness parameters differ from those of the synthesized netlist");
    end
  end

  // ---------------------------------------------------------------------------
  // Netlist
  // ---------------------------------------------------------------------------
  bgw_lbist_top_netlist u_netlist (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tck_i          (tck_i),
      .trst_ni        (trst_ni),
      .test_clk_i     (test_clk_i),
      .psel_i         (psel_i),
      .penable_i      (penable_i),
      .pwrite_i       (pwrite_i),
      .paddr_i        (paddr_i),
      .pwdata_i       (pwdata_i),
      .pstrb_i        (pstrb_i),
      .pprot_i        (pprot_i),
      .prdata_o       (prdata_o),
      .pready_o       (pready_o),
      .pslverr_o      (pslverr_o),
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

endmodule
