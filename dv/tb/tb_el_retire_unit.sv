// =============================================================================
// tb_el_retire_unit.sv
// Retire unit with flat ports for unit tests
// =============================================================================

module tb_el_retire_unit
  import bgw_el_pkg::*;
#(
    parameter int unsigned NumEntries = NumRetire
) (
    input  logic       clk_i,
    input  logic       por_ni,
    input  logic       warm_ni,
    output logic [6:0] entries_o,

    // Configuration
    input logic [    CapW-1:0] way_cap_i,
    input logic [TimeoutW-1:0] timeout_i,

    // Tracker
    input  logic            cand_valid_i,
    input  logic [SetW-1:0] cand_set_i,
    input  logic [WayW-1:0] cand_way_i,
    input  logic [     1:0] cand_reason_i,
    output logic            cand_ready_o,
    output logic            cand_done_o,
    output logic [     1:0] cand_result_o,

    // Register file
    input  logic                  cmd_valid_i,
    input  logic [           1:0] cmd_op_i,
    input  logic [      SetW-1:0] cmd_set_i,
    input  logic [      WayW-1:0] cmd_way_i,
    output logic                  cmd_take_o,
    output logic                  cmd_done_o,
    output logic [           2:0] cmd_result_o,
    output logic [RetireIdxW-1:0] cmd_index_o,
    output logic                  unpark_o,

    // Events and status
    output logic                   event_valid_o,
    output logic [            1:0] event_kind_o,
    output logic [            1:0] event_reason_o,
    output logic [            1:0] event_cause_o,
    output logic [ RetireIdxW-1:0] event_index_o,
    output logic [       SetW-1:0] event_set_o,
    output logic [       WayW-1:0] event_way_o,
    output logic                   event_other_o,
    output logic                   refused_o,
    output logic                   timeout_o,
    output logic                   stale_ack_o,
    output logic [SmallCountW-1:0] stale_count_o,

    // Slice
    output logic                  retire_req_o,
    output logic [      SetW-1:0] retire_set_o,
    output logic [      WayW-1:0] retire_way_o,
    output logic [RetireIdxW-1:0] retire_tag_o,
    input  logic                  retire_ack_i,
    input  logic [RetireIdxW-1:0] retire_ack_tag_i,
    input  logic [      SetW-1:0] lookup_set_i,
    output logic [   NumWays-1:0] lookup_mask_o,

    // Table window
    input  logic [RetireIdxW-1:0] table_index_i,
    output logic                  table_valid_o,
    output logic [      SetW-1:0] table_set_o,
    output logic [      WayW-1:0] table_way_o,
    output logic [           1:0] table_reason_o,
    output logic                  table_unacked_o,
    output logic                  table_owed_o,
    output logic                  table_outstanding_o
);

  bgw_el_cand_t        cand;
  bgw_el_cmd_t         cmd;
  bgw_el_cand_result_e cand_result;
  bgw_el_cmd_result_e  cmd_result;
  bgw_el_event_t       event_info;
  bgw_el_table_entry_t table_entry;

  assign entries_o = 7'(NumEntries);

  always_comb begin
    cand        = '0;
    cand.line   = '{set: cand_set_i, way: cand_way_i};
    cand.reason = bgw_el_reason_e'(cand_reason_i);
    cmd         = '0;
    cmd.op      = bgw_el_op_e'(cmd_op_i);
    cmd.line    = '{set: cmd_set_i, way: cmd_way_i};
  end

  bgw_el_retire #(
      .NumEntries(NumEntries)
  ) u_dut (
      .clk_i              (clk_i),
      .por_ni             (por_ni),
      .warm_ni            (warm_ni),
      .way_cap_i          (way_cap_i),
      .timeout_i          (timeout_i),
      .cand_valid_i       (cand_valid_i),
      .cand_i             (cand),
      .cand_ready_o       (cand_ready_o),
      .cand_done_o        (cand_done_o),
      .cand_result_o      (cand_result),
      .cmd_valid_i        (cmd_valid_i),
      .cmd_i              (cmd),
      .cmd_take_o         (cmd_take_o),
      .cmd_done_o         (cmd_done_o),
      .cmd_result_o       (cmd_result),
      .cmd_index_o        (cmd_index_o),
      .unpark_o           (unpark_o),
      .event_valid_o      (event_valid_o),
      .event_o            (event_info),
      .refused_o          (refused_o),
      .timeout_o          (timeout_o),
      .stale_ack_o        (stale_ack_o),
      .stale_count_o      (stale_count_o),
      .retire_req_o       (retire_req_o),
      .retire_set_o       (retire_set_o),
      .retire_way_o       (retire_way_o),
      .retire_tag_o       (retire_tag_o),
      .retire_ack_i       (retire_ack_i),
      .retire_ack_tag_i   (retire_ack_tag_i),
      .lookup_set_i       (lookup_set_i),
      .lookup_mask_o      (lookup_mask_o),
      .table_index_i      (table_index_i),
      .table_entry_o      (table_entry),
      .table_owed_o       (table_owed_o),
      .table_outstanding_o(table_outstanding_o)
  );

  assign cand_result_o = cand_result;
  assign cmd_result_o = cmd_result;
  assign event_kind_o = event_info.kind;
  assign event_reason_o = event_info.reason;
  assign event_cause_o = event_info.cause;
  assign event_index_o = event_info.index;
  assign event_set_o = event_info.report.set;
  assign event_way_o = event_info.report.way;
  assign event_other_o   = |{event_info.tag_port, event_info.injected, event_info.untracked,
                             event_info.replaced, event_info.repeat_count,
                             event_info.report.uncorrectable, event_info.report.macro,
                             event_info.report.word, event_info.report.bit_index};
  assign table_valid_o = table_entry.valid;
  assign table_set_o = table_entry.line.set;
  assign table_way_o = table_entry.line.way;
  assign table_reason_o = table_entry.reason;
  assign table_unacked_o = table_entry.unacked;

endmodule
