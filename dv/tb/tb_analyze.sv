// =============================================================================
// tb_analyze.sv
// Collection and analysis of one slot, flat ports
// =============================================================================

module tb_analyze
  import bgw_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,

  // Fail report
  input  logic                          fail_valid_i,
  input  logic [RowW-1:0]               fail_row_i,
  input  logic [FailCountW-1:0]         fail_count_i,
  input  logic [ReportIos*IoW-1:0]      fail_io_i,
  input  logic                          fail_eos_i,
  input  logic                          fail_abort_i,

  // Free spares of the next session
  input  logic                          spares_valid_i,
  input  logic [MacroW-1:0]             spares_macro_i,
  input  logic [SpareCntW-1:0]          spares_ar_i,
  input  logic [SpareCntW-1:0]          spares_ac_i,
  output logic                          idle_free_o,

  // Session end
  output logic                          eos_o,
  output logic                          eos_abort_o,

  // Frozen bank, observed only
  output logic                          bank_valid_o,
  output logic                          bank_release_o,
  output logic [MacroW-1:0]             bank_macro_o,
  output logic                          bank_any_fault_o,
  output logic                          bank_parent_overflow_o,
  output logic                          bank_child_overflow_o,
  output logic                          bank_must_overflow_o,

  // Result
  output logic                          result_valid_o,
  output logic [MacroW-1:0]             result_macro_o,
  output logic [2:0]                    result_status_o,
  output logic                          result_finished_o,
  output logic [SpareRows-1:0]          result_row_en_o,
  output logic [SpareRows*RowW-1:0]     result_rows_o,
  output logic [SpareIos-1:0]           result_io_en_o,
  output logic [SpareIos*IoW-1:0]       result_ios_o,
  input  logic                          result_ready_i
);

  // ---------------------------------------------------------------------------
  // Input packing
  // ---------------------------------------------------------------------------
  bgw_fail_t     fail;
  bgw_spares_t   spares;

  always_comb begin
    fail        = '0;
    fail.valid  = fail_valid_i;
    fail.row    = fail_row_i;
    fail.count  = fail_count_i;
    fail.io     = fail_io_i;
    fail.eos    = fail_eos_i;
    fail.abort  = fail_abort_i;
  end

  always_comb begin
    spares        = '0;
    spares.macro  = spares_macro_i;
    spares.ar     = spares_ar_i;
    spares.ac     = spares_ac_i;
  end

  // ---------------------------------------------------------------------------
  // Collection and analysis, wired as in the top level
  // ---------------------------------------------------------------------------
  logic          bank_valid;
  logic          bank_release;
  bgw_bank_hdr_t bank_hdr;
  bgw_parent_t   bank_parent [NumParents];
  bgw_child_t    bank_child  [NumChildren];
  bgw_result_t   result;

  bgw_collect u_collect (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .fail_i         (fail),
    .spares_valid_i (spares_valid_i),
    .spares_i       (spares),
    .idle_free_o    (idle_free_o),
    .eos_o          (eos_o),
    .eos_abort_o    (eos_abort_o),
    .bank_valid_o   (bank_valid),
    .bank_hdr_o     (bank_hdr),
    .bank_parent_o  (bank_parent),
    .bank_child_o   (bank_child),
    .bank_release_i (bank_release)
  );

  bgw_analyze u_analyze (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .bank_valid_i   (bank_valid),
    .bank_hdr_i     (bank_hdr),
    .bank_parent_i  (bank_parent),
    .bank_child_i   (bank_child),
    .bank_release_o (bank_release),
    .result_valid_o (result_valid_o),
    .result_o       (result),
    .result_ready_i (result_ready_i)
  );

  // ---------------------------------------------------------------------------
  // Observation ports
  // ---------------------------------------------------------------------------
  assign bank_valid_o           = bank_valid;
  assign bank_release_o         = bank_release;
  assign bank_macro_o           = bank_hdr.spares.macro;
  assign bank_any_fault_o       = bank_hdr.any_fault;
  assign bank_parent_overflow_o = bank_hdr.parent_overflow;
  assign bank_child_overflow_o  = bank_hdr.child_overflow;
  assign bank_must_overflow_o   = bank_hdr.must_overflow;

  assign result_macro_o         = result.macro;
  assign result_status_o        = result.status;
  assign result_finished_o      = result.finished;
  assign result_row_en_o        = result.row_en;
  assign result_rows_o          = result.rows;
  assign result_io_en_o         = result.io_en;
  assign result_ios_o           = result.ios;

endmodule
