// =============================================================================
// bgw_cover_errlog.sv
// Test plan cover points of the error logger
// =============================================================================

`include "bgw_assert.svh"

module bgw_cover_errlog
  import bgw_el_pkg::*;
#(
    parameter int unsigned TrackSize = NumTrack
) (
    input logic clk_i,
    input logic por_ni,
    input logic warm_enter_i,

    // Ingress, data port then tag port
    input logic [1:0] in_valid_i,
    input logic [1:0] in_uncorrectable_i,
    input logic [1:0] take_i,
    input logic [1:0] merge_keep_i,
    input logic [1:0] merge_take_i,
    input logic [1:0] drop_i,
    input logic [1:0] displace_i,
    input logic [1:0] lost_i,
    input logic [1:0] saturate_i,

    // Tracker
    input bgw_el_track_entry_t [TrackSize-1:0] entries_i,
    input logic                                update_valid_i,
    input logic                                update_uncorrectable_i,
    input logic                [TrackSize-1:0] hit_i,
    input logic                [TrackSize-1:0] alloc_i,
    input logic                                allocate_i,
    input logic                                replace_i,
    input logic                                untracked_i,
    input logic                                untracked_repeat_i,
    input logic                                leak_tick_i,
    input logic                                unpark_i,
    input logic                                cand_done_i,
    input bgw_el_cand_result_e                 cand_result_i,
    input logic                                cand_pending_i,

    // Retire unit
    input logic decide_valid_i,
    input logic decide_remove_i,
    input logic found_i,
    input logic inserted_i,
    input bgw_el_cause_e cause_i,
    input logic refused_i,
    input logic ack_taken_i,
    input logic ack_last_i,
    input logic withdraw_i,
    input logic expire_i,
    input logic stale_ack_i,
    input logic retire_req_i,

    // Log
    input logic          log_drop_i,
    input logic          log_write_i,
    input logic          log_pop_i,
    input logic          stage_drop_i,
    input bgw_el_first_t first_ue_i,
    input bgw_el_first_t first_ce_i,

    // Register file
    input logic                 perform_i,
    input logic                 write_i,
    input logic                 strobe_ok_i,
    input logic                 writable_i,
    input logic                 mapped_i,
    input logic                 sel_threshold_i,
    input logic                 sel_way_cap_i,
    input logic                 sel_timeout_i,
    input logic                 sel_cmd_i,
    input logic                 sel_inject1_i,
    input logic [  ElDataW-1:0] wdata_i,
    input logic                 cmd_busy_i,
    input logic                 inject_busy_i
);

  // ---------------------------------------------------------------------------
  // Shorthands
  // ---------------------------------------------------------------------------
  logic [TrackSize-1:0] counting;
  logic [TrackSize-1:0] parked;
  logic [TrackSize-1:0] counted;
  logic                 hit;
  logic                 write_ok;
  logic                 ue_both;
  logic                 ce_both;

  always_comb begin
    for (int i = 0; i < TrackSize; i++) begin
      counting[i] = entries_i[i].state == TrackCounting;
      parked[i]   = entries_i[i].state == TrackParked;
      counted[i]  = entries_i[i].count != '0;
    end
  end

  assign hit      = update_valid_i && (hit_i != '0);
  assign write_ok = perform_i && write_i && strobe_ok_i && writable_i;
  assign ue_both  = &(in_valid_i & in_uncorrectable_i);
  assign ce_both  = &(in_valid_i & ~in_uncorrectable_i);

  // ---------------------------------------------------------------------------
  // Ingress
  // ---------------------------------------------------------------------------
  `BGW_COVER(c_merge, |((merge_keep_i & ~take_i) | (merge_take_i & take_i)), clk_i, por_ni)
  `BGW_COVER(c_full_ce_lost, |(drop_i & ~take_i & in_valid_i & ~in_uncorrectable_i), clk_i,
             por_ni)
  `BGW_COVER(c_ue_displace, |(displace_i & ~take_i), clk_i, por_ni)
  `BGW_COVER(c_full_ue_lost, |(drop_i & ~take_i & in_uncorrectable_i), clk_i, por_ni)
  `BGW_COVER(c_warm_loss, warm_enter_i && (lost_i != '0), clk_i, por_ni)
  `BGW_COVER(c_saturate, saturate_i != '0, clk_i, por_ni)

  // ---------------------------------------------------------------------------
  // Tracker cases
  // ---------------------------------------------------------------------------
  `BGW_COVER(c_hit_correctable, hit && !update_uncorrectable_i, clk_i, por_ni)
  `BGW_COVER(c_hit_uncorrectable, hit && update_uncorrectable_i, clk_i, por_ni)
  `BGW_COVER(c_alloc_free, allocate_i && !replace_i, clk_i, por_ni)
  `BGW_COVER(c_replace_counting, replace_i && ((alloc_i & counting) != '0), clk_i, por_ni)
  `BGW_COVER(c_replace_parked, replace_i && ((alloc_i & parked) != '0), clk_i, por_ni)
  `BGW_COVER(c_untracked, untracked_i && !untracked_repeat_i, clk_i, por_ni)
  `BGW_COVER(c_untracked_repeat, untracked_i && untracked_repeat_i, clk_i, por_ni)
  `BGW_COVER(c_leak_hit, leak_tick_i && update_valid_i && ((hit_i & counted) != '0), clk_i,
             por_ni)
  `BGW_COVER(c_park, cand_done_i && cand_result_i != CandInserted, clk_i, por_ni)
  `BGW_COVER(c_unpark, unpark_i && (parked != '0), clk_i, por_ni)

  // ---------------------------------------------------------------------------
  // Insert stage and requests
  // ---------------------------------------------------------------------------
  `BGW_COVER(c_insert_written, decide_valid_i && inserted_i, clk_i, por_ni)
  `BGW_COVER(c_insert_present, decide_valid_i && !decide_remove_i && found_i, clk_i, por_ni)
  `BGW_COVER(c_insert_full, refused_i && cause_i == CauseFull, clk_i, por_ni)
  `BGW_COVER(c_insert_way_cap, refused_i && cause_i == CauseWayCap, clk_i, por_ni)
  `BGW_COVER(c_remove_outstanding, withdraw_i, clk_i, por_ni)
  `BGW_COVER(c_remove_idle, decide_valid_i && decide_remove_i && found_i && !withdraw_i, clk_i,
             por_ni)
  `BGW_COVER(c_remove_not_found, decide_valid_i && decide_remove_i && !found_i, clk_i, por_ni)
  `BGW_COVER(c_ack, ack_taken_i, clk_i, por_ni)
  `BGW_COVER(c_ack_last_cycle, ack_taken_i && ack_last_i, clk_i, por_ni)
  `BGW_COVER(c_timeout, expire_i, clk_i, por_ni)
  `BGW_COVER(c_stale_ack, stale_ack_i, clk_i, por_ni)

  // ---------------------------------------------------------------------------
  // Log and first-error registers
  // ---------------------------------------------------------------------------
  `BGW_COVER(c_log_full_drop, log_drop_i, clk_i, por_ni)
  `BGW_COVER(c_stage_drop, stage_drop_i, clk_i, por_ni)
  `BGW_COVER(c_pop_at_write, log_write_i && log_pop_i, clk_i, por_ni)
  `BGW_COVER(c_first_both_ports, (ue_both && !first_ue_i.valid) || (ce_both && !first_ce_i.valid),
             clk_i, por_ni)
  `BGW_COVER(c_first_later, (first_ue_i.valid && (in_valid_i & in_uncorrectable_i) != '0) ||
                            (first_ce_i.valid && (in_valid_i & ~in_uncorrectable_i) != '0),
             clk_i, por_ni)

  // ---------------------------------------------------------------------------
  // PSLVERR rules
  // ---------------------------------------------------------------------------
  `BGW_COVER(c_err_unmapped, perform_i && !mapped_i, clk_i, por_ni)
  `BGW_COVER(c_err_read_only, perform_i && write_i && strobe_ok_i && mapped_i && !writable_i,
             clk_i, por_ni)
  `BGW_COVER(c_err_strobe, perform_i && write_i && !strobe_ok_i && writable_i, clk_i, por_ni)
  `BGW_COVER(c_err_threshold_zero, write_ok && sel_threshold_i && wdata_i[CountW-1:0] == '0,
             clk_i, por_ni)
  `BGW_COVER(c_err_way_cap_zero, write_ok && sel_way_cap_i && wdata_i[CapW-1:0] == '0, clk_i,
             por_ni)
  `BGW_COVER(c_err_timeout_zero, write_ok && sel_timeout_i && wdata_i[TimeoutW-1:0] == '0,
             clk_i, por_ni)
  `BGW_COVER(c_err_cmd_op3, write_ok && sel_cmd_i && wdata_i[1:0] == 2'd3, clk_i, por_ni)
  `BGW_COVER(c_err_cmd_busy, write_ok && sel_cmd_i && wdata_i[1:0] != 2'd3 && cmd_busy_i, clk_i,
             por_ni)
  `BGW_COVER(c_err_inject_busy, write_ok && sel_inject1_i && inject_busy_i, clk_i, por_ni)

  // ---------------------------------------------------------------------------
  // Warm reset
  // ---------------------------------------------------------------------------
  `BGW_COVER(c_warm_candidate, warm_enter_i && cand_pending_i, clk_i, por_ni)
  `BGW_COVER(c_warm_request, warm_enter_i && retire_req_i, clk_i, por_ni)

endmodule

bind bgw_errlog_top bgw_cover_errlog u_cover_errlog (
    .clk_i                 (clk_i),
    .por_ni                (por_n),
    .warm_enter_i          (warm_enter),
    .in_valid_i            ({u_tag_ingress.in_valid_q, u_data_ingress.in_valid_q}),
    .in_uncorrectable_i    ({u_tag_ingress.in_report_q.uncorrectable,
                             u_data_ingress.in_report_q.uncorrectable}),
    .take_i                ({tag_item_take, data_item_take}),
    .merge_keep_i          ({u_tag_ingress.merge_keep, u_data_ingress.merge_keep}),
    .merge_take_i          ({u_tag_ingress.merge_take, u_data_ingress.merge_take}),
    .drop_i                ({u_tag_ingress.drop, u_data_ingress.drop}),
    .displace_i            ({u_tag_ingress.displace, u_data_ingress.displace}),
    .lost_i                ({tag_lost, data_lost}),
    .saturate_i            ({tag_saturate, data_saturate}),
    .entries_i             (u_track.entry_q),
    .update_valid_i        (u_track.update_valid_q),
    .update_uncorrectable_i(u_track.report.uncorrectable),
    .hit_i                 (u_track.hit),
    .alloc_i               (u_track.alloc),
    .allocate_i            (u_track.allocate),
    .replace_i             (u_track.replace),
    .untracked_i           (u_track.untracked),
    .untracked_repeat_i    (u_track.untracked_repeat),
    .leak_tick_i           (u_track.leak_tick),
    .unpark_i              (unpark),
    .cand_done_i           (cand_done),
    .cand_result_i         (cand_result),
    .cand_pending_i        (u_track.offer_valid_q || u_track.busy_q ||
                            u_track.queue_count_q != '0),
    .decide_valid_i        (u_retire.decide_q.valid),
    .decide_remove_i       (u_retire.decide_q.remove),
    .found_i               (u_retire.found_q),
    .inserted_i            (u_retire.inserted),
    .cause_i               (u_retire.cause),
    .refused_i             (refused),
    .ack_taken_i           (u_retire.u_req.ack_taken),
    .ack_last_i            (u_retire.u_req.elapsed_q >= timeout),
    .withdraw_i            (u_retire.u_req.withdraw),
    .expire_i              (timed_out),
    .stale_ack_i           (stale_ack),
    .retire_req_i          (retire_req_o),
    .log_drop_i            (u_log.log_drop),
    .log_write_i           (u_log.log_write),
    .log_pop_i             (u_log.log_pop),
    .stage_drop_i          ((u_log.track_event_valid_i && !u_log.track_accept) ||
                            (u_log.retire_event_valid_i && !u_log.retire_accept)),
    .first_ue_i            (first_ue),
    .first_ce_i            (first_ce),
    .perform_i             (u_regs.perform),
    .write_i               (u_regs.req_write_q),
    .strobe_ok_i           (u_regs.req_strb_ok_q),
    .writable_i            (u_regs.writable),
    .mapped_i              (u_regs.own_hit || u_regs.unit_hit),
    .sel_threshold_i       (u_regs.sel_threshold),
    .sel_way_cap_i         (u_regs.sel_way_cap),
    .sel_timeout_i         (u_regs.sel_timeout),
    .sel_cmd_i             (u_regs.sel_cmd),
    .sel_inject1_i         (u_regs.sel_inject1),
    .wdata_i               (u_regs.wdata),
    .cmd_busy_i            (u_regs.cmd_busy_q),
    .inject_busy_i         (u_regs.inject_valid_q)
);
