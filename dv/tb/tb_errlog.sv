// =============================================================================
// tb_errlog.sv
// Error logger top with flat ports
// =============================================================================

module tb_errlog
  import bgw_el_pkg::*;
#(
    parameter int unsigned CounterW = 48
) (
    input logic clk_i,
    input logic por_ni,
    input logic rst_ni,

    // APB4
    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic [11:0] paddr_i,
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    input  logic [ 2:0] pprot_i,
    output logic [31:0] prdata_o,
    output logic        pready_o,
    output logic        pslverr_o,
    output logic        irq_o,
    output logic        fatal_o,

    // Reports
    input logic        data_err_valid_i,
    input logic [42:0] data_err_i,
    input logic        tag_err_valid_i,
    input logic [42:0] tag_err_i,

    // Retirement and lookup
    output logic        retire_req_o,
    output logic [10:0] retire_set_o,
    output logic [ 3:0] retire_way_o,
    output logic [ 5:0] retire_tag_o,
    input  logic        retire_ack_i,
    input  logic [ 5:0] retire_ack_tag_i,
    input  logic [10:0] lookup_set_i,
    output logic [15:0] lookup_mask_o
);

  bgw_errlog_top #(
      .CounterW(CounterW)
  ) u_top (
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
      .data_err_i      (bgw_el_report_t'(data_err_i)),
      .tag_err_valid_i (tag_err_valid_i),
      .tag_err_i       (bgw_el_report_t'(tag_err_i)),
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
