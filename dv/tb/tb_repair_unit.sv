// =============================================================================
// tb_repair_unit.sv
// Repair unit with fuse array and chain models
// =============================================================================

module tb_repair_unit
  import bgw_pkg::*;
#(
    parameter int unsigned FuseRdLatency = 3,
    parameter int unsigned FusePgLatency = 5
) (
    input logic clk_i,
    input logic rst_ni,

    // Commands
    input  logic                               cmd_valid_i,
    output logic                               cmd_ready_o,
    input  logic [                        2:0] cmd_i,
    input  logic [                 GroupW-1:0] cmd_group_i,
    input  logic                               cmd_apply_i,
    output logic                               done_o,
    output logic [$bits(bgw_rep_status_t)-1:0] status_o,
    output logic                               image_valid_o,

    // Spares and results
    output logic [                    NumSlots-1:0] spares_valid_o,
    output logic [NumSlots*$bits(bgw_spares_t)-1:0] spares_o,
    input  logic [                    NumSlots-1:0] result_valid_i,
    input  logic [NumSlots*$bits(bgw_result_t)-1:0] result_i,
    output logic [                    NumSlots-1:0] result_ready_o,

    // Window
    input  logic                win_req_i,
    input  logic [  MacroW-1:0] win_macro_i,
    input  logic [WinWordW-1:0] win_word_i,
    output logic                win_ack_o,
    output logic [RegDataW-1:0] win_rdata_o,

    // Chain observation and faults
    input  logic [NumGroups-1:0] chain_flip_i,
    input  logic [   GroupW-1:0] probe_group_i,
    output logic [   ChainW-1:0] probe_shift_o,
    output logic [   ChainW-1:0] probe_active_o,
    output logic [NumGroups-1:0] rep_shift_o,
    output logic [NumGroups-1:0] rep_update_o,

    // Fuse port observation and backdoor
    output logic                 fuse_pg_req_o,
    output logic [FuseAddrW-1:0] fuse_pg_addr_o,
    output logic [FuseWordW-1:0] fuse_pg_data_o,
    output logic                 fuse_pg_ack_o,
    output logic                 fuse_rd_req_o,
    output logic                 fuse_rd_ack_o,
    output logic [FuseAddrW-1:0] fuse_rd_addr_o,
    input  logic                 bd_we_i,
    input  logic [FuseAddrW-1:0] bd_addr_i,
    input  logic [FuseWordW-1:0] bd_data_i,
    input  logic                 bd_refuse_we_i,
    input  logic [FuseWordW-1:0] bd_refuse_i,
    output logic [FuseWordW-1:0] bd_rdata_o,
    output logic [         31:0] fuse_errors_o
);

  logic                            rep_sdi;
  logic            [NumGroups-1:0] rep_shift;
  logic            [NumGroups-1:0] rep_update;
  logic            [NumGroups-1:0] rep_sdo;
  logic                            fuse_rd_req;
  logic            [FuseAddrW-1:0] fuse_rd_addr;
  logic                            fuse_rd_ack;
  logic            [FuseWordW-1:0] fuse_rd_data;
  logic                            fuse_pg_req;
  logic            [FuseAddrW-1:0] fuse_pg_addr;
  logic            [FuseWordW-1:0] fuse_pg_data;
  logic                            fuse_pg_ack;
  bgw_rep_status_t                 status;
  bgw_spares_t     [ NumSlots-1:0] spares;
  bgw_result_t     [ NumSlots-1:0] result;

  assign result   = result_i;
  assign status_o = status;
  assign spares_o = spares;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  bgw_repair u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cmd_valid_i   (cmd_valid_i),
      .cmd_ready_o   (cmd_ready_o),
      .cmd_i         (bgw_rep_cmd_e'(cmd_i)),
      .cmd_group_i   (cmd_group_i),
      .cmd_apply_i   (cmd_apply_i),
      .done_o        (done_o),
      .status_o      (status),
      .image_valid_o (image_valid_o),
      .spares_valid_o(spares_valid_o),
      .spares_o      (spares),
      .spares_ready_i('1),
      .result_valid_i(result_valid_i),
      .result_i      (result),
      .result_ready_o(result_ready_o),
      .win_req_i     (win_req_i),
      .win_macro_i   (win_macro_i),
      .win_word_i    (win_word_i),
      .win_ack_o     (win_ack_o),
      .win_rdata_o   (win_rdata_o),
      .rep_sdi_o     (rep_sdi),
      .rep_shift_o   (rep_shift),
      .rep_update_o  (rep_update),
      .rep_sdo_i     (rep_sdo),
      .fuse_rd_req_o (fuse_rd_req),
      .fuse_rd_addr_o(fuse_rd_addr),
      .fuse_rd_ack_i (fuse_rd_ack),
      .fuse_rd_data_i(fuse_rd_data),
      .fuse_pg_req_o (fuse_pg_req),
      .fuse_pg_addr_o(fuse_pg_addr),
      .fuse_pg_data_o(fuse_pg_data),
      .fuse_pg_ack_i (fuse_pg_ack)
  );

  // ---------------------------------------------------------------------------
  // Fuse array
  // ---------------------------------------------------------------------------
  bgw_fuse_model #(
      .RdLatency(FuseRdLatency),
      .PgLatency(FusePgLatency)
  ) u_fuse (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rd_req_i      (fuse_rd_req),
      .rd_addr_i     (fuse_rd_addr),
      .rd_ack_o      (fuse_rd_ack),
      .rd_data_o     (fuse_rd_data),
      .pg_req_i      (fuse_pg_req),
      .pg_addr_i     (fuse_pg_addr),
      .pg_data_i     (fuse_pg_data),
      .pg_ack_o      (fuse_pg_ack),
      .bd_we_i       (bd_we_i),
      .bd_addr_i     (bd_addr_i),
      .bd_data_i     (bd_data_i),
      .bd_refuse_we_i(bd_refuse_we_i),
      .bd_refuse_i   (bd_refuse_i),
      .bd_rdata_o    (bd_rdata_o)
  );

  assign fuse_errors_o  = u_fuse.protocol_errors;
  assign fuse_pg_req_o  = fuse_pg_req;
  assign fuse_pg_addr_o = fuse_pg_addr;
  assign fuse_pg_data_o = fuse_pg_data;
  assign fuse_pg_ack_o  = fuse_pg_ack;
  assign fuse_rd_req_o  = fuse_rd_req;
  assign fuse_rd_ack_o  = fuse_rd_ack;
  assign fuse_rd_addr_o = fuse_rd_addr;

  // ---------------------------------------------------------------------------
  // Repair chains, slot 0 at bit 0, entering at slot 7 bit 75
  // ---------------------------------------------------------------------------
  // Two-state, so the macros power up with cleared registers
  bit [NumGroups-1:0][ChainW-1:0] chain_q;
  bit [NumGroups-1:0][ChainW-1:0] active_q;

  for (genvar g = 0; g < NumGroups; g++) begin : g_chain
    assign rep_sdo[g] = chain_q[g][0] ^ chain_flip_i[g];

    always_ff @(posedge clk_i) begin
      if (rep_shift[g]) begin
        chain_q[g] <= {rep_sdi, chain_q[g][ChainW-1:1]};
      end
      if (rep_update[g]) begin
        active_q[g] <= chain_q[g];
      end
    end
  end

  assign probe_shift_o  = chain_q[probe_group_i];
  assign probe_active_o = active_q[probe_group_i];
  assign rep_shift_o    = rep_shift;
  assign rep_update_o   = rep_update;

endmodule
