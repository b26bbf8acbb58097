// =============================================================================
// tb_regs_unit.sv
// Register file and March engine with a fixed-latency return path
// =============================================================================

module tb_regs_unit
  import bgw_pkg::*;
#(
    parameter  int unsigned ReturnLat  = 8,
    parameter  int unsigned CollectLat = 3,
    localparam int unsigned ReqW       = $bits(bgw_test_req_t),
    localparam int unsigned StatusW    = $bits(bgw_rep_status_t)
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [RegAddrW-1:0] paddr_i,
    input  logic [RegDataW-1:0] pwdata_i,
    input  logic [         3:0] pstrb_i,
    output logic [RegDataW-1:0] prdata_o,
    output logic                pready_o,
    output logic                pslverr_o,

    // TAP register access, core side
    input  logic                  tap_valid_i,
    input  logic                  tap_write_i,
    input  logic [  RegAddrW-1:0] tap_addr_i,
    input  logic [  RegDataW-1:0] tap_wdata_i,
    output logic                  tap_ready_o,
    output logic                  tap_err_o,
    output logic [  RegDataW-1:0] tap_rdata_o,
    output logic [TapStatusW-1:0] tap_status_o,

    // Interrupt and boot
    output logic irq_o,
    input  logic boot_en_i,
    output logic bisr_done_o,
    output logic bisr_pass_o,

    // Engine, observed
    output logic [  ReqW-1:0] test_req_o,
    output logic              start_valid_o,
    output logic              start_ready_o,
    output logic [GroupW-1:0] start_group_o,
    output logic              abort_o,

    // Collection, modeled by the test
    input  logic idle_free_i,
    output logic eos_o,
    output logic eos_abort_o,

    // Repair unit, modeled by the test
    output logic                rep_cmd_valid_o,
    input  logic                rep_cmd_ready_i,
    output logic [         2:0] rep_cmd_o,
    output logic [  GroupW-1:0] rep_group_o,
    output logic                rep_apply_o,
    input  logic                rep_done_i,
    input  logic [ StatusW-1:0] rep_status_i,
    input  logic                image_valid_i,
    output logic                win_req_o,
    output logic [  MacroW-1:0] win_macro_o,
    output logic [WinWordW-1:0] win_word_o,
    input  logic                win_ack_i,
    input  logic [RegDataW-1:0] win_rdata_i
);

  bgw_reg_req_t                 tap_req;
  bgw_reg_rsp_t                 tap_rsp;
  bgw_elem_t     [NumElems-1:0] prog;
  logic          [ElemIdxW-1:0] last_elem;
  logic          [  NumBgs-1:0] bg_mask;
  logic                         start_valid;
  logic                         start_ready;
  logic          [  GroupW-1:0] start_group;
  logic                         abort;
  logic                         march_busy;
  bgw_test_req_t                test_req;
  bgw_fail_t     [NumSlots-1:0] fail;
  bgw_rep_cmd_e                 rep_cmd;

  assign tap_req.valid = tap_valid_i;
  assign tap_req.write = tap_write_i;
  assign tap_req.addr  = tap_addr_i;
  assign tap_req.wdata = tap_wdata_i;
  assign tap_ready_o   = tap_rsp.ready;
  assign tap_err_o     = tap_rsp.err;
  assign tap_rdata_o   = tap_rsp.rdata;

  assign test_req_o    = test_req;
  assign start_valid_o = start_valid;
  assign start_ready_o = start_ready;
  assign start_group_o = start_group;
  assign abort_o       = abort;
  assign rep_cmd_o     = rep_cmd;

  // ---------------------------------------------------------------------------
  // Return path: markers only, the same latency on every slot
  // ---------------------------------------------------------------------------
  logic [ ReturnLat-1:0] ret_eos_q;
  logic [ ReturnLat-1:0] ret_abort_q;
  logic [CollectLat-1:0] col_eos_q;
  logic [CollectLat-1:0] col_abort_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_eos_q   <= '0;
      ret_abort_q <= '0;
      col_eos_q   <= '0;
      col_abort_q <= '0;
    end else begin
      ret_eos_q   <= {ret_eos_q[ReturnLat-2:0], test_req.eos};
      ret_abort_q <= {ret_abort_q[ReturnLat-2:0], test_req.abort};
      col_eos_q   <= {col_eos_q[CollectLat-2:0], ret_eos_q[ReturnLat-1]};
      col_abort_q <= {col_abort_q[CollectLat-2:0], ret_abort_q[ReturnLat-1]};
    end
  end

  always_comb begin
    fail = '0;
    for (int slot = 0; slot < NumSlots; slot++) begin
      fail[slot].eos   = ret_eos_q[ReturnLat-1];
      fail[slot].abort = ret_abort_q[ReturnLat-1];
    end
  end

  assign eos_o       = col_eos_q[CollectLat-1];
  assign eos_abort_o = col_abort_q[CollectLat-1];

  // ---------------------------------------------------------------------------
  // Units
  // ---------------------------------------------------------------------------
  bgw_regs u_regs (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .psel_i         (psel_i),
      .penable_i      (penable_i),
      .pwrite_i       (pwrite_i),
      .paddr_i        (paddr_i),
      .pwdata_i       (pwdata_i),
      .pstrb_i        (pstrb_i),
      .pprot_i        (3'b000),
      .prdata_o       (prdata_o),
      .pready_o       (pready_o),
      .pslverr_o      (pslverr_o),
      .tap_req_i      (tap_req),
      .tap_rsp_o      (tap_rsp),
      .tap_status_o   (tap_status_o),
      .irq_o          (irq_o),
      .boot_en_i      (boot_en_i),
      .bisr_done_o    (bisr_done_o),
      .bisr_pass_o    (bisr_pass_o),
      .prog_o         (prog),
      .last_elem_o    (last_elem),
      .bg_mask_o      (bg_mask),
      .start_valid_o  (start_valid),
      .start_ready_i  (start_ready),
      .start_group_o  (start_group),
      .abort_o        (abort),
      .march_busy_i   (march_busy),
      .test_req_i     (test_req),
      .fail_i         (fail),
      .idle_free_i    ({NumSlots{idle_free_i}}),
      .eos_i          ({NumSlots{eos_o}}),
      .eos_abort_i    ({NumSlots{eos_abort_o}}),
      .rep_cmd_valid_o(rep_cmd_valid_o),
      .rep_cmd_ready_i(rep_cmd_ready_i),
      .rep_cmd_o      (rep_cmd),
      .rep_group_o    (rep_group_o),
      .rep_apply_o    (rep_apply_o),
      .rep_done_i     (rep_done_i),
      .rep_status_i   (bgw_rep_status_t'(rep_status_i)),
      .image_valid_i  (image_valid_i),
      .win_req_o      (win_req_o),
      .win_macro_o    (win_macro_o),
      .win_word_o     (win_word_o),
      .win_ack_i      (win_ack_i),
      .win_rdata_i    (win_rdata_i)
  );

  bgw_march u_march (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .prog_i       (prog),
      .last_elem_i  (last_elem),
      .bg_mask_i    (bg_mask),
      .start_valid_i(start_valid),
      .start_ready_o(start_ready),
      .start_group_i(start_group),
      .abort_i      (abort),
      .req_o        (test_req),
      .busy_o       (march_busy)
  );

endmodule
