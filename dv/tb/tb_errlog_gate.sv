// =============================================================================
// tb_errlog_gate.sv
// Synthesized error logger under the RTL top's name
// =============================================================================

// The netlist is read with its module renamed to bgw_errlog_top_netlist, and
// this module takes the RTL top's name and parameter, so tb_errlog runs on it
// unchanged. The netlist is synthesized at the product's counter width only,
// so any other width stops the simulation at time zero.
module bgw_errlog_top
  import bgw_el_pkg::*;
#(
    parameter int unsigned CounterW = bgw_el_pkg::CounterW
) (
    input logic clk_i,
    input logic por_ni,
    input logic rst_ni,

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

    // ECC reports of the slice
    input logic           data_err_valid_i,
    input bgw_el_report_t data_err_i,
    input logic           tag_err_valid_i,
    input bgw_el_report_t tag_err_i,

    // Eviction requests
    output logic                  retire_req_o,
    output logic [      SetW-1:0] retire_set_o,
    output logic [      WayW-1:0] retire_way_o,
    output logic [RetireIdxW-1:0] retire_tag_o,
    input  logic                  retire_ack_i,
    input  logic [RetireIdxW-1:0] retire_ack_tag_i,

    // Retired ways of a set
    input  logic [   SetW-1:0] lookup_set_i,
    output logic [NumWays-1:0] lookup_mask_o
);

  // ---------------------------------------------------------------------------
  // Synthesized parameter
  // ---------------------------------------------------------------------------
  localparam int unsigned SynthCounterW = 48;

  initial begin
    if (CounterW != SynthCounterW) begin
      $fatal(1, "harness counter width %0d differs from the netlist's %0d", CounterW,
             SynthCounterW);
    end
  end

  // ---------------------------------------------------------------------------
  // Netlist
  // ---------------------------------------------------------------------------
  bgw_errlog_top_netlist u_netlist (
      .clk_i           (clk_i),
      .por_ni          (por_ni),
      .rst_ni          (rst_ni),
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
      .fatal_o         (fatal_o),
      .data_err_valid_i(data_err_valid_i),
      .data_err_i      (data_err_i),
      .tag_err_valid_i (tag_err_valid_i),
      .tag_err_i       (tag_err_i),
      .retire_req_o    (retire_req_o),
      .retire_set_o    (retire_set_o),
      .retire_way_o    (retire_way_o),
      .retire_tag_o    (retire_tag_o),
      .retire_ack_i    (retire_ack_i),
      .retire_ack_tag_i(retire_ack_tag_i),
      .lookup_set_i    (lookup_set_i),
      .lookup_mask_o   (lookup_mask_o)
  );

endmodule
