// =============================================================================
// tb_el_track_unit.sv
// Error logger tracker with flat ports for unit tests
// =============================================================================

module tb_el_track_unit
  import bgw_el_pkg::*;
#(
    parameter int unsigned NumEntries = NumTrack
) (
    input logic clk_i,
    input logic por_ni,
    input logic warm_ni,

    // Configuration
    input logic [CountW-1:0] threshold_i,
    input logic              retire_ue_i,
    input logic [ LeakW-1:0] leak_period_i,
    input logic              leak_restart_i,
    input logic              unpark_i,

    // Sources
    input  logic                            data_valid_i,
    input  logic [$bits(bgw_el_item_t)-1:0] data_item_i,
    output logic                            data_take_o,
    input  logic                            tag_valid_i,
    input  logic [$bits(bgw_el_item_t)-1:0] tag_item_i,
    output logic                            tag_take_o,
    input  logic                            inject_valid_i,
    input  logic [             ReportW-1:0] inject_report_i,
    input  logic                            inject_tag_port_i,
    output logic                            inject_take_o,

    // Candidates
    output logic                            cand_valid_o,
    output logic [$bits(bgw_el_cand_t)-1:0] cand_o,
    input  logic                            cand_ready_i,
    input  logic                            cand_done_i,
    input  logic [                     1:0] cand_result_i,

    // Events
    output logic                   event_valid_o,
    output logic [     EventW-1:0] event_o,
    output logic                   untracked_o,
    output logic [SmallCountW-1:0] untracked_count_o,

    // Window
    input  logic [                  TrackIdxW-1:0] track_index_i,
    output logic [$bits(bgw_el_track_entry_t)-1:0] track_entry_o
);

  bgw_el_cand_t        cand;
  bgw_el_event_t       event_info;
  bgw_el_track_entry_t track_entry;

  bgw_el_track #(
      .NumEntries(NumEntries)
  ) u_track (
      .clk_i            (clk_i),
      .por_ni           (por_ni),
      .warm_ni          (warm_ni),
      .threshold_i      (threshold_i),
      .retire_ue_i      (retire_ue_i),
      .leak_period_i    (leak_period_i),
      .leak_restart_i   (leak_restart_i),
      .unpark_i         (unpark_i),
      .data_valid_i     (data_valid_i),
      .data_item_i      (bgw_el_item_t'(data_item_i)),
      .data_take_o      (data_take_o),
      .tag_valid_i      (tag_valid_i),
      .tag_item_i       (bgw_el_item_t'(tag_item_i)),
      .tag_take_o       (tag_take_o),
      .inject_valid_i   (inject_valid_i),
      .inject_report_i  (bgw_el_report_t'(inject_report_i)),
      .inject_tag_port_i(inject_tag_port_i),
      .inject_take_o    (inject_take_o),
      .cand_valid_o     (cand_valid_o),
      .cand_o           (cand),
      .cand_ready_i     (cand_ready_i),
      .cand_done_i      (cand_done_i),
      .cand_result_i    (bgw_el_cand_result_e'(cand_result_i)),
      .event_valid_o    (event_valid_o),
      .event_o          (event_info),
      .untracked_o      (untracked_o),
      .untracked_count_o(untracked_count_o),
      .track_index_i    (track_index_i),
      .track_entry_o    (track_entry)
  );

  assign cand_o        = cand;
  assign event_o       = event_info;
  assign track_entry_o = track_entry;

endmodule
