// =============================================================================
// bgw_errlog_top.sv
// In-field error logger with cache-line retirement
// =============================================================================

`include "bgw_assert.svh"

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
  // Resets
  // ---------------------------------------------------------------------------
  // The sticky state runs on por_n. Everything the warm reset clears runs on
  // warm_n, which falls and rises at clock edges, so no sticky register is
  // ever written from a pipeline register that is cleared in mid-cycle.
  logic por_n;
  logic warm_n;
  logic warm_enter;

  bgw_rst_sync u_por_sync (
      .clk_i (clk_i),
      .rst_ni(por_ni),
      .rst_no(por_n)
  );

  bgw_warm_sync u_warm_sync (
      .clk_i  (clk_i),
      .rst_ni (por_n),
      .warm_ni(rst_ni),
      .warm_no(warm_n),
      .enter_o(warm_enter)
  );

  // ---------------------------------------------------------------------------
  // Configuration from the register file
  // ---------------------------------------------------------------------------
  logic                data_en;
  logic                tag_en;
  logic                retire_ue;
  logic [  CountW-1:0] threshold;
  logic [    CapW-1:0] way_cap;
  logic [   LeakW-1:0] leak_period;
  logic                leak_restart;
  logic [TimeoutW-1:0] timeout;
  logic                cfg_unpark;

  // ---------------------------------------------------------------------------
  // Ingress
  // ---------------------------------------------------------------------------
  logic                  data_in_valid;
  bgw_el_report_t        data_in_report;
  logic                  data_item_valid;
  bgw_el_item_t          data_item;
  logic                  data_item_take;
  logic                  data_lost;
  logic                  data_saturate;
  bgw_el_port_counters_t data_counters;

  logic                  tag_in_valid;
  bgw_el_report_t        tag_in_report;
  logic                  tag_item_valid;
  bgw_el_item_t          tag_item;
  logic                  tag_item_take;
  logic                  tag_lost;
  logic                  tag_saturate;
  bgw_el_port_counters_t tag_counters;

  bgw_el_ingress #(
      .CounterW(CounterW)
  ) u_data_ingress (
      .clk_i       (clk_i),
      .por_ni      (por_n),
      .warm_ni     (warm_n),
      .warm_enter_i(warm_enter),
      .enable_i    (data_en),
      .err_valid_i (data_err_valid_i),
      .err_i       (data_err_i),
      .in_valid_o  (data_in_valid),
      .in_report_o (data_in_report),
      .item_valid_o(data_item_valid),
      .item_o      (data_item),
      .item_take_i (data_item_take),
      .lost_o      (data_lost),
      .saturate_o  (data_saturate),
      .counters_o  (data_counters)
  );

  bgw_el_ingress #(
      .CounterW(CounterW)
  ) u_tag_ingress (
      .clk_i       (clk_i),
      .por_ni      (por_n),
      .warm_ni     (warm_n),
      .warm_enter_i(warm_enter),
      .enable_i    (tag_en),
      .err_valid_i (tag_err_valid_i),
      .err_i       (tag_err_i),
      .in_valid_o  (tag_in_valid),
      .in_report_o (tag_in_report),
      .item_valid_o(tag_item_valid),
      .item_o      (tag_item),
      .item_take_i (tag_item_take),
      .lost_o      (tag_lost),
      .saturate_o  (tag_saturate),
      .counters_o  (tag_counters)
  );

  // ---------------------------------------------------------------------------
  // Tracker
  // ---------------------------------------------------------------------------
  logic                       inject_valid;
  bgw_el_report_t             inject_report;
  logic                       inject_tag_port;
  logic                       inject_take;

  logic                       cand_valid;
  bgw_el_cand_t               cand;
  logic                       cand_ready;
  logic                       cand_done;
  bgw_el_cand_result_e        cand_result;

  logic                       track_event_valid;
  bgw_el_event_t              track_event;
  logic                       untracked;
  logic [    SmallCountW-1:0] untracked_count;
  logic [      TrackIdxW-1:0] track_index;
  bgw_el_track_entry_t        track_entry;

  logic                       retire_unpark;
  logic                       unpark;

  assign unpark = cfg_unpark || retire_unpark;

  bgw_el_track u_track (
      .clk_i            (clk_i),
      .por_ni           (por_n),
      .warm_ni          (warm_n),
      .threshold_i      (threshold),
      .retire_ue_i      (retire_ue),
      .leak_period_i    (leak_period),
      .leak_restart_i   (leak_restart),
      .unpark_i         (unpark),
      .data_valid_i     (data_item_valid),
      .data_item_i      (data_item),
      .data_take_o      (data_item_take),
      .tag_valid_i      (tag_item_valid),
      .tag_item_i       (tag_item),
      .tag_take_o       (tag_item_take),
      .inject_valid_i   (inject_valid),
      .inject_report_i  (inject_report),
      .inject_tag_port_i(inject_tag_port),
      .inject_take_o    (inject_take),
      .cand_valid_o     (cand_valid),
      .cand_o           (cand),
      .cand_ready_i     (cand_ready),
      .cand_done_i      (cand_done),
      .cand_result_i    (cand_result),
      .event_valid_o    (track_event_valid),
      .event_o          (track_event),
      .untracked_o      (untracked),
      .untracked_count_o(untracked_count),
      .track_index_i    (track_index),
      .track_entry_o    (track_entry)
  );

  // ---------------------------------------------------------------------------
  // Retirement
  // ---------------------------------------------------------------------------
  logic                      cmd_valid;
  bgw_el_cmd_t               cmd;
  logic                      cmd_take;
  logic                      cmd_done;
  bgw_el_cmd_result_e        cmd_result;
  logic       [RetireIdxW-1:0] cmd_index;

  logic                      retire_event_valid;
  bgw_el_event_t             retire_event;
  logic                      refused;
  logic                      timed_out;
  logic                      stale_ack;
  logic       [SmallCountW-1:0] stale_count;
  logic       [RetireIdxW-1:0] table_index;
  bgw_el_table_entry_t       table_entry;
  logic                      table_owed;
  logic                      table_outstanding;

  bgw_el_retire u_retire (
      .clk_i              (clk_i),
      .por_ni             (por_n),
      .warm_ni            (warm_n),
      .way_cap_i          (way_cap),
      .timeout_i          (timeout),
      .cand_valid_i       (cand_valid),
      .cand_i             (cand),
      .cand_ready_o       (cand_ready),
      .cand_done_o        (cand_done),
      .cand_result_o      (cand_result),
      .cmd_valid_i        (cmd_valid),
      .cmd_i              (cmd),
      .cmd_take_o         (cmd_take),
      .cmd_done_o         (cmd_done),
      .cmd_result_o       (cmd_result),
      .cmd_index_o        (cmd_index),
      .unpark_o           (retire_unpark),
      .event_valid_o      (retire_event_valid),
      .event_o            (retire_event),
      .refused_o          (refused),
      .timeout_o          (timed_out),
      .stale_ack_o        (stale_ack),
      .stale_count_o      (stale_count),
      .retire_req_o       (retire_req_o),
      .retire_set_o       (retire_set_o),
      .retire_way_o       (retire_way_o),
      .retire_tag_o       (retire_tag_o),
      .retire_ack_i       (retire_ack_i),
      .retire_ack_tag_i   (retire_ack_tag_i),
      .lookup_set_i       (lookup_set_i),
      .lookup_mask_o      (lookup_mask_o),
      .table_index_i      (table_index),
      .table_entry_o      (table_entry),
      .table_owed_o       (table_owed),
      .table_outstanding_o(table_outstanding)
  );

  // ---------------------------------------------------------------------------
  // Event log, time base and first-error registers
  // ---------------------------------------------------------------------------
  logic [        1:0] first_clear;
  bgw_el_first_t      first_ue;
  bgw_el_first_t      first_ce;
  logic               log_pop;
  logic               log_head_valid;
  bgw_el_log_entry_t  log_head;
  logic [LogCountW-1:0] log_count;
  logic [    TimeW-1:0] time_base;
  logic               event_written;
  logic               event_dropped;
  logic [SmallCountW-1:0] lost_events;

  bgw_el_log u_log (
      .clk_i                 (clk_i),
      .por_ni                (por_n),
      .track_event_valid_i   (track_event_valid),
      .track_event_i         (track_event),
      .retire_event_valid_i  (retire_event_valid),
      .retire_event_i        (retire_event),
      .data_in_valid_i       (data_in_valid),
      .data_in_report_i      (data_in_report),
      .tag_in_valid_i        (tag_in_valid),
      .tag_in_report_i       (tag_in_report),
      .first_clear_i         (first_clear),
      .first_ue_o            (first_ue),
      .first_ce_o            (first_ce),
      .pop_i                 (log_pop),
      .head_valid_o          (log_head_valid),
      .head_o                (log_head),
      .count_o               (log_count),
      .time_o                (time_base),
      .written_o             (event_written),
      .dropped_o             (event_dropped),
      .lost_events_o         (lost_events)
  );

  // ---------------------------------------------------------------------------
  // Register file
  // ---------------------------------------------------------------------------
  bgw_el_regs u_regs (
      .clk_i              (clk_i),
      .por_ni             (por_n),
      .warm_ni            (warm_n),
      .warm_enter_i       (warm_enter),
      .psel_i             (psel_i),
      .penable_i          (penable_i),
      .pwrite_i           (pwrite_i),
      .paddr_i            (paddr_i),
      .pwdata_i           (pwdata_i),
      .pstrb_i            (pstrb_i),
      .pprot_i            (pprot_i),
      .prdata_o           (prdata_o),
      .pready_o           (pready_o),
      .pslverr_o          (pslverr_o),
      .irq_o              (irq_o),
      .fatal_o            (fatal_o),
      .data_en_o          (data_en),
      .tag_en_o           (tag_en),
      .retire_ue_o        (retire_ue),
      .threshold_o        (threshold),
      .way_cap_o          (way_cap),
      .leak_period_o      (leak_period),
      .leak_restart_o     (leak_restart),
      .timeout_o          (timeout),
      .unpark_o           (cfg_unpark),
      .data_in_valid_i    (data_in_valid),
      .data_in_report_i   (data_in_report),
      .tag_in_valid_i     (tag_in_valid),
      .tag_in_report_i    (tag_in_report),
      .data_counters_i    (data_counters),
      .tag_counters_i     (tag_counters),
      .data_lost_i        (data_lost),
      .tag_lost_i         (tag_lost),
      .saturate_i         (data_saturate || tag_saturate),
      .inject_valid_o     (inject_valid),
      .inject_report_o    (inject_report),
      .inject_tag_port_o  (inject_tag_port),
      .inject_take_i      (inject_take),
      .cmd_valid_o        (cmd_valid),
      .cmd_o              (cmd),
      .cmd_take_i         (cmd_take),
      .cmd_done_i         (cmd_done),
      .cmd_result_i       (cmd_result),
      .cmd_index_i        (cmd_index),
      .untracked_i        (untracked),
      .untracked_count_i  (untracked_count),
      .track_index_o      (track_index),
      .track_entry_i      (track_entry),
      .refused_i          (refused),
      .timed_out_i        (timed_out),
      .stale_ack_i        (stale_ack),
      .stale_count_i      (stale_count),
      .request_i          (retire_req_o),
      .table_index_o      (table_index),
      .table_entry_i      (table_entry),
      .table_owed_i       (table_owed),
      .table_outstanding_i(table_outstanding),
      .first_ue_i         (first_ue),
      .first_ce_i         (first_ce),
      .first_clear_o      (first_clear),
      .log_pop_o          (log_pop),
      .log_head_valid_i   (log_head_valid),
      .log_head_i         (log_head),
      .log_count_i        (log_count),
      .time_i             (time_base),
      .event_written_i    (event_written),
      .event_dropped_i    (event_dropped),
      .lost_events_i      (lost_events)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `BGW_ASSERT_KNOWN(a_req_known, retire_req_o, clk_i, por_n)
  `BGW_ASSERT_KNOWN(a_mask_known, lookup_mask_o, clk_i, por_n)
  `BGW_ASSERT_KNOWN(a_irq_known, irq_o, clk_i, por_n)
  `BGW_ASSERT_KNOWN(a_fatal_known, fatal_o, clk_i, por_n)

  // The request's payload holds while it is up
  `BGW_ASSERT(a_req_stable,
              retire_req_o && $past(retire_req_o) |->
                $stable({retire_set_o, retire_way_o, retire_tag_o}), clk_i, por_n)

endmodule
