// =============================================================================
// bgw_regs.sv
// APB register file, session scheduler and boot sequence
// =============================================================================

`include "bgw_assert.svh"

module bgw_regs
  import bgw_pkg::*;
(
  input  logic                       clk_i,
  input  logic                       rst_ni,

  // APB4 slave
  input  logic                       psel_i,
  input  logic                       penable_i,
  input  logic                       pwrite_i,
  input  logic [RegAddrW-1:0]        paddr_i,
  input  logic [RegDataW-1:0]        pwdata_i,
  input  logic [RegDataW/8-1:0]      pstrb_i,
  input  logic [2:0]                 pprot_i,
  output logic [RegDataW-1:0]        prdata_o,
  output logic                       pready_o,
  output logic                       pslverr_o,

  // Register access from the TAP, core domain
  input  bgw_reg_req_t               tap_req_i,
  output bgw_reg_rsp_t               tap_rsp_o,
  output logic [TapStatusW-1:0]      tap_status_o,

  // Interrupt and boot
  output logic                       irq_o,
  input  logic                       boot_en_i,
  output logic                       bisr_done_o,
  output logic                       bisr_pass_o,

  // March engine
  output bgw_elem_t [NumElems-1:0]   prog_o,
  output logic [ElemIdxW-1:0]        last_elem_o,
  output logic [NumBgs-1:0]          bg_mask_o,
  output logic                       start_valid_o,
  input  logic                       start_ready_i,
  output logic [GroupW-1:0]          start_group_o,
  output logic                       abort_o,
  input  logic                       march_busy_i,

  // Test path, observed for the cycle count
  input  bgw_test_req_t              test_req_i,
  input  bgw_fail_t [NumSlots-1:0]   fail_i,

  // Collection
  input  logic [NumSlots-1:0]        idle_free_i,
  input  logic [NumSlots-1:0]        eos_i,
  input  logic [NumSlots-1:0]        eos_abort_i,

  // Repair unit
  output logic                       rep_cmd_valid_o,
  input  logic                       rep_cmd_ready_i,
  output bgw_rep_cmd_e               rep_cmd_o,
  output logic [GroupW-1:0]          rep_group_o,
  output logic                       rep_apply_o,
  input  logic                       rep_done_i,
  input  bgw_rep_status_t            rep_status_i,
  input  logic                       image_valid_i,

  // Repair window
  output logic                       win_req_o,
  output logic [MacroW-1:0]          win_macro_o,
  output logic [WinWordW-1:0]        win_word_o,
  input  logic                       win_ack_i,
  input  logic [RegDataW-1:0]        win_rdata_i
);

endmodule
