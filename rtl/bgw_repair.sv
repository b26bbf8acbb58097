// =============================================================================
// bgw_repair.sv
// Repair image, repair chains, fuse load and programming
// =============================================================================

`include "bgw_assert.svh"

module bgw_repair
  import bgw_pkg::*;
(
  input  logic                        clk_i,
  input  logic                        rst_ni,

  // Commands from the scheduler
  input  logic                        cmd_valid_i,
  output logic                        cmd_ready_o,
  input  bgw_rep_cmd_e                cmd_i,
  input  logic [GroupW-1:0]           cmd_group_i,
  input  logic                        cmd_apply_i,
  output logic                        done_o,
  output bgw_rep_status_t             status_o,
  output logic                        image_valid_o,

  // Free spares towards collection
  output logic [NumSlots-1:0]         spares_valid_o,
  output bgw_spares_t [NumSlots-1:0]  spares_o,

  // Analysis results
  input  logic [NumSlots-1:0]         result_valid_i,
  input  bgw_result_t [NumSlots-1:0]  result_i,
  output logic [NumSlots-1:0]         result_ready_o,

  // Register window
  input  logic                        win_req_i,
  input  logic [MacroW-1:0]           win_macro_i,
  input  logic [WinWordW-1:0]         win_word_i,
  output logic                        win_ack_o,
  output logic [RegDataW-1:0]         win_rdata_o,

  // Repair chains
  output logic                        rep_sdi_o,
  output logic [NumGroups-1:0]        rep_shift_o,
  output logic [NumGroups-1:0]        rep_update_o,
  input  logic [NumGroups-1:0]        rep_sdo_i,

  // Fuse array
  output logic                        fuse_rd_req_o,
  output logic [FuseAddrW-1:0]        fuse_rd_addr_o,
  input  logic                        fuse_rd_ack_i,
  input  logic [FuseWordW-1:0]        fuse_rd_data_i,
  output logic                        fuse_pg_req_o,
  output logic [FuseAddrW-1:0]        fuse_pg_addr_o,
  output logic [FuseWordW-1:0]        fuse_pg_data_o,
  input  logic                        fuse_pg_ack_i
);

endmodule
