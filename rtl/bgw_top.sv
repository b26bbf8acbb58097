// =============================================================================
// bgw_top.sv
// Self-test and self-repair controller of one cache slice
// =============================================================================

`include "bgw_assert.svh"

module bgw_top
  import bgw_pkg::*;
#(
    parameter logic [31:0] IdCode = 32'h0000_0001
) (
    // Core clock and reset
    input logic clk_i,
    input logic rst_ni,

    // APB4 slave
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [  RegAddrW-1:0] paddr_i,
    input  logic [  RegDataW-1:0] pwdata_i,
    input  logic [RegDataW/8-1:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic [  RegDataW-1:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,
    output logic                  irq_o,

    // IEEE 1149.1 test access port
    input  logic tck_i,
    input  logic trst_ni,
    input  logic tms_i,
    input  logic tdi_i,
    output logic tdo_o,
    output logic tdo_en_o,

    // Boot
    input  logic boot_en_i,
    output logic bisr_done_o,
    output logic bisr_pass_o,

    // Test path to and from the collars
    output bgw_test_req_t                test_req_o,
    input  bgw_fail_t     [NumSlots-1:0] fail_i,

    // Repair chains
    output logic                 rep_sdi_o,
    output logic [NumGroups-1:0] rep_shift_o,
    output logic [NumGroups-1:0] rep_update_o,
    input  logic [NumGroups-1:0] rep_sdo_i,

    // Fuse array
    output logic                 fuse_rd_req_o,
    output logic [FuseAddrW-1:0] fuse_rd_addr_o,
    input  logic                 fuse_rd_ack_i,
    input  logic [FuseWordW-1:0] fuse_rd_data_i,
    output logic                 fuse_pg_req_o,
    output logic [FuseAddrW-1:0] fuse_pg_addr_o,
    output logic [FuseWordW-1:0] fuse_pg_data_o,
    input  logic                 fuse_pg_ack_i
);

  // ---------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------
  logic rst_core_n;
  logic rst_tck_n;

  // The core reset asserts and releases only at rising edges of clk_i, so a
  // reset never cuts an update strobe or changes a fuse or collar request
  // between two edges. It therefore takes effect only while clk_i runs.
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
  bgw_reg_req_t                     tap_req;
  bgw_reg_rsp_t                     tap_rsp;
  logic            [TapStatusW-1:0] tap_status;

  bgw_elem_t       [  NumElems-1:0] prog;
  logic            [  ElemIdxW-1:0] last_elem;
  logic            [    NumBgs-1:0] bg_mask;
  logic                             start_valid;
  logic                             start_ready;
  logic            [    GroupW-1:0] start_group;
  logic                             abort;
  logic                             march_busy;

  logic            [  NumSlots-1:0] idle_free;
  logic            [  NumSlots-1:0] eos;
  logic            [  NumSlots-1:0] eos_abort;
  logic            [  NumSlots-1:0] spares_valid;
  bgw_spares_t     [  NumSlots-1:0] spares;

  logic            [  NumSlots-1:0] bank_valid;
  logic            [  NumSlots-1:0] bank_release;
  bgw_bank_hdr_t   [  NumSlots-1:0] bank_hdr;
  bgw_parent_t                      bank_parent   [NumSlots][ NumParents];
  bgw_child_t                       bank_child    [NumSlots][NumChildren];

  logic            [  NumSlots-1:0] result_valid;
  logic            [  NumSlots-1:0] result_ready;
  bgw_result_t     [  NumSlots-1:0] result;

  logic                             rep_cmd_valid;
  logic                             rep_cmd_ready;
  bgw_rep_cmd_e                     rep_cmd;
  logic            [    GroupW-1:0] rep_group;
  logic                             rep_apply;
  logic                             rep_done;
  bgw_rep_status_t                  rep_status;
  logic                             image_valid;

  logic                             win_req;
  logic            [    MacroW-1:0] win_macro;
  logic            [  WinWordW-1:0] win_word;
  logic                             win_ack;
  logic            [  RegDataW-1:0] win_rdata;

  // ---------------------------------------------------------------------------
  // Register file and scheduler
  // ---------------------------------------------------------------------------
  bgw_regs u_regs (
      .clk_i          (clk_i),
      .rst_ni         (rst_core_n),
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
      .tap_req_i      (tap_req),
      .tap_rsp_o      (tap_rsp),
      .tap_status_o   (tap_status),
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
      .test_req_i     (test_req_o),
      .fail_i         (fail_i),
      .idle_free_i    (idle_free),
      .eos_i          (eos),
      .eos_abort_i    (eos_abort),
      .rep_cmd_valid_o(rep_cmd_valid),
      .rep_cmd_ready_i(rep_cmd_ready),
      .rep_cmd_o      (rep_cmd),
      .rep_group_o    (rep_group),
      .rep_apply_o    (rep_apply),
      .rep_done_i     (rep_done),
      .rep_status_i   (rep_status),
      .image_valid_i  (image_valid),
      .win_req_o      (win_req),
      .win_macro_o    (win_macro),
      .win_word_o     (win_word),
      .win_ack_i      (win_ack),
      .win_rdata_i    (win_rdata)
  );

  // ---------------------------------------------------------------------------
  // March engine
  // ---------------------------------------------------------------------------
  bgw_march u_march (
      .clk_i        (clk_i),
      .rst_ni       (rst_core_n),
      .prog_i       (prog),
      .last_elem_i  (last_elem),
      .bg_mask_i    (bg_mask),
      .start_valid_i(start_valid),
      .start_ready_o(start_ready),
      .start_group_i(start_group),
      .abort_i      (abort),
      .req_o        (test_req_o),
      .busy_o       (march_busy)
  );

  // ---------------------------------------------------------------------------
  // Collection and analysis, one pair per slot
  // ---------------------------------------------------------------------------
  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_slot
    bgw_collect u_collect (
        .clk_i         (clk_i),
        .rst_ni        (rst_core_n),
        .fail_i        (fail_i[slot]),
        .spares_valid_i(spares_valid[slot]),
        .spares_i      (spares[slot]),
        .idle_free_o   (idle_free[slot]),
        .eos_o         (eos[slot]),
        .eos_abort_o   (eos_abort[slot]),
        .bank_valid_o  (bank_valid[slot]),
        .bank_hdr_o    (bank_hdr[slot]),
        .bank_parent_o (bank_parent[slot]),
        .bank_child_o  (bank_child[slot]),
        .bank_release_i(bank_release[slot])
    );

    bgw_analyze u_analyze (
        .clk_i         (clk_i),
        .rst_ni        (rst_core_n),
        .bank_valid_i  (bank_valid[slot]),
        .bank_hdr_i    (bank_hdr[slot]),
        .bank_parent_i (bank_parent[slot]),
        .bank_child_i  (bank_child[slot]),
        .bank_release_o(bank_release[slot]),
        .result_valid_o(result_valid[slot]),
        .result_o      (result[slot]),
        .result_ready_i(result_ready[slot])
    );
  end

  // ---------------------------------------------------------------------------
  // Repair image, chains and fuses
  // ---------------------------------------------------------------------------
  bgw_repair u_repair (
      .clk_i         (clk_i),
      .rst_ni        (rst_core_n),
      .cmd_valid_i   (rep_cmd_valid),
      .cmd_ready_o   (rep_cmd_ready),
      .cmd_i         (rep_cmd),
      .cmd_group_i   (rep_group),
      .cmd_apply_i   (rep_apply),
      .done_o        (rep_done),
      .status_o      (rep_status),
      .image_valid_o (image_valid),
      .spares_valid_o(spares_valid),
      .spares_o      (spares),
      .spares_ready_i(idle_free),
      .result_valid_i(result_valid),
      .result_i      (result),
      .result_ready_o(result_ready),
      .win_req_i     (win_req),
      .win_macro_i   (win_macro),
      .win_word_i    (win_word),
      .win_ack_o     (win_ack),
      .win_rdata_o   (win_rdata),
      .rep_sdi_o     (rep_sdi_o),
      .rep_shift_o   (rep_shift_o),
      .rep_update_o  (rep_update_o),
      .rep_sdo_i     (rep_sdo_i),
      .fuse_rd_req_o (fuse_rd_req_o),
      .fuse_rd_addr_o(fuse_rd_addr_o),
      .fuse_rd_ack_i (fuse_rd_ack_i),
      .fuse_rd_data_i(fuse_rd_data_i),
      .fuse_pg_req_o (fuse_pg_req_o),
      .fuse_pg_addr_o(fuse_pg_addr_o),
      .fuse_pg_data_o(fuse_pg_data_o),
      .fuse_pg_ack_i (fuse_pg_ack_i)
  );

  // ---------------------------------------------------------------------------
  // Test access port
  // ---------------------------------------------------------------------------
  bgw_tap #(
      .IdCode(IdCode)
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
  `BGW_ASSERT_KNOWN(a_test_req_known, test_req_o, clk_i, rst_core_n)
  `BGW_ASSERT_KNOWN(a_irq_known, irq_o, clk_i, rst_core_n)
  `BGW_ASSERT(a_pslverr_with_pready, pslverr_o |-> pready_o, clk_i, rst_core_n)

  // Registered spares handshake
  `BGW_ASSERT(a_spares_all_slots, (spares_valid == '0) || (spares_valid == '1), clk_i, rst_core_n)
  `BGW_ASSERT(a_spares_into_free_banks, (|spares_valid) |-> ((&idle_free) && $past(&idle_free)),
              clk_i, rst_core_n)

endmodule
