// =============================================================================
// errlog_track_check.sv
// Tracker line uniqueness and candidate order
// =============================================================================

module errlog_track_check
  import bgw_el_pkg::*;
#(
    parameter int unsigned NumEntries = 4
) (
    input logic clk_i,
    input logic por_ni,
    input logic rst_ni,

    // Configuration
    input logic [CountW-1:0] threshold_i,
    input logic              retire_ue_i,
    input logic [ LeakW-1:0] leak_period_i,
    input logic              leak_restart_i,
    input logic              unpark_i,

    // Sources, four sets and four ways
    input logic               data_valid_i,
    input logic               data_uncorrectable_i,
    input logic [        1:0] data_set_i,
    input logic [        1:0] data_way_i,
    input logic [RepeatW-1:0] data_repeat_i,
    input logic               tag_valid_i,
    input logic               tag_uncorrectable_i,
    input logic [        1:0] tag_set_i,
    input logic [        1:0] tag_way_i,
    input logic [RepeatW-1:0] tag_repeat_i,
    input logic               inject_valid_i,
    input logic               inject_uncorrectable_i,
    input logic [        1:0] inject_set_i,
    input logic [        1:0] inject_way_i,
    input logic               inject_tag_port_i,

    // Insert stage
    input logic                cand_ready_i,
    input bgw_el_cand_result_e cand_result_i
);

  localparam int unsigned IdxW = $clog2(NumEntries);
  localparam int unsigned QueueW = $clog2(NumEntries + 1);

  function automatic bgw_el_item_t make_item(input logic uncorrectable, input logic [1:0] set,
                                             input logic [1:0] way,
                                             input logic [RepeatW-1:0] repeat_count);
    bgw_el_item_t item;

    item                      = '0;
    item.report.uncorrectable = uncorrectable;
    item.report.set           = SetW'(set);
    item.report.way           = WayW'(way);
    item.repeat_count         = repeat_count;
    return item;
  endfunction

  // ---------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------
  logic init_q = 1'b1;
  logic warm_n;
  logic warm_enter;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  bgw_warm_sync u_warm_sync (
      .clk_i  (clk_i),
      .rst_ni (por_ni),
      .warm_ni(rst_ni),
      .warm_no(warm_n),
      .enter_o(warm_enter)
  );

  // ---------------------------------------------------------------------------
  // Insert stage
  // ---------------------------------------------------------------------------
  // A candidate taken at an edge returns its outcome three edges later, and
  // the stage takes nothing while it holds one. The stage runs on the
  // power-on reset, so a warm reset does not cut a candidate short.
  logic         [2:0] stage_q;
  logic               cand_valid;
  bgw_el_cand_t       cand;
  logic               cand_ready;
  logic               cand_done;

  assign cand_ready = cand_ready_i && (stage_q == '0);
  assign cand_done  = stage_q[2];

  always_ff @(posedge clk_i or negedge por_ni) begin
    if (!por_ni) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[1:0], cand_valid && cand_ready};
    end
  end

  // ---------------------------------------------------------------------------
  // Design under proof
  // ---------------------------------------------------------------------------
  bgw_el_report_t                        inject_report;
  logic                                  data_take;
  logic                                  tag_take;
  logic                                  inject_take;
  logic                                  event_valid;
  bgw_el_event_t                         event_info;
  logic                                  untracked;
  logic                [SmallCountW-1:0] untracked_count;
  bgw_el_track_entry_t                   track_entry;

  assign inject_report = make_item(inject_uncorrectable_i, inject_set_i, inject_way_i, '0).report;

  bgw_el_track #(
      .NumEntries(NumEntries)
  ) u_track (
      .clk_i            (clk_i),
      .por_ni           (por_ni),
      .warm_ni          (warm_n),
      .threshold_i      (threshold_i),
      .retire_ue_i      (retire_ue_i),
      .leak_period_i    (leak_period_i),
      .leak_restart_i   (leak_restart_i),
      .unpark_i         (unpark_i),
      .data_valid_i     (data_valid_i),
      .data_item_i      (make_item(data_uncorrectable_i, data_set_i, data_way_i, data_repeat_i)),
      .data_take_o      (data_take),
      .tag_valid_i      (tag_valid_i),
      .tag_item_i       (make_item(tag_uncorrectable_i, tag_set_i, tag_way_i, tag_repeat_i)),
      .tag_take_o       (tag_take),
      .inject_valid_i   (inject_valid_i),
      .inject_report_i  (inject_report),
      .inject_tag_port_i(inject_tag_port_i),
      .inject_take_o    (inject_take),
      .cand_valid_o     (cand_valid),
      .cand_o           (cand),
      .cand_ready_i     (cand_ready),
      .cand_done_i      (cand_done),
      .cand_result_i    (cand_result_i),
      .event_valid_o    (event_valid),
      .event_o          (event_info),
      .untracked_o      (untracked),
      .untracked_count_o(untracked_count),
      .track_index_i    ('0),
      .track_entry_o    (track_entry)
  );

  // ---------------------------------------------------------------------------
  // Entry and candidate views
  // ---------------------------------------------------------------------------
  bgw_el_track_entry_t [NumEntries-1:0] entries;
  logic                [NumEntries-1:0] pending;
  logic                [NumEntries-1:0] held;
  logic                [NumEntries-1:0] held_twice;
  logic                                 lines_repeated;
  logic                [      IdxW-1:0] slot;

  assign entries = u_track.entry_q;

  always_comb begin
    held           = '0;
    held_twice     = '0;
    lines_repeated = 1'b0;
    for (int i = 0; i < NumEntries; i++) begin
      pending[i] = entries[i].state == TrackPending;
      for (int j = i + 1; j < NumEntries; j++) begin
        if ((entries[i].state != TrackFree) && (entries[j].state != TrackFree) &&
            (entries[i].set == entries[j].set) && (entries[i].way == entries[j].way)) begin
          lines_repeated = 1'b1;
        end
      end
    end

    // Waiting candidates, then the offer, then the one in the insert stage
    for (int k = 0; k < NumEntries; k++) begin
      slot = IdxW'(int'(u_track.queue_head_q) + k);
      if (QueueW'(k) < u_track.queue_count_q) begin
        held_twice = held_twice | (held & (NumEntries'(1) << u_track.queue_entry_q[slot]));
        held       = held | (NumEntries'(1) << u_track.queue_entry_q[slot]);
      end
    end
    if (cand_valid) begin
      held_twice = held_twice | (held & (NumEntries'(1) << cand.entry[IdxW-1:0]));
      held       = held | (NumEntries'(1) << cand.entry[IdxW-1:0]);
    end
    if (u_track.busy_q) begin
      held_twice = held_twice | (held & (NumEntries'(1) << u_track.busy_entry_q));
      held       = held | (NumEntries'(1) << u_track.busy_entry_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  logic chk_unique;
  logic chk_pending;
  logic chk_offer;
  logic chk_idle;
  logic chk_take;
  logic chk_busy;

  assign chk_unique = !lines_repeated;
  assign chk_pending = (held == pending) && (held_twice == '0) &&
                       (u_track.queue_count_q <= QueueW'(NumEntries));
  assign chk_offer   = !cand_valid ||
                       ((cand.entry < TrackIdxW'(NumEntries)) &&
                        (entries[cand.entry[IdxW-1:0]].state == TrackPending) &&
                        (entries[cand.entry[IdxW-1:0]].set == cand.line.set) &&
                        (entries[cand.entry[IdxW-1:0]].way == cand.line.way));
  assign chk_idle = cand_valid || (stage_q != '0) || (pending == '0);
  assign chk_take    = (int'(data_take) + int'(tag_take) + int'(inject_take) <= 1) &&
                       (!data_take || data_valid_i) && (!tag_take || tag_valid_i) &&
                       (!inject_take || inject_valid_i);
  assign chk_busy = (u_track.busy_q == (stage_q != '0)) && !(cand_valid && u_track.busy_q);

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  always_comb begin
    if (init_q) begin
      assume (!por_ni);
    end else begin
      assume (por_ni);
    end
    assume (!data_valid_i || (data_repeat_i != '0));
    assume (!tag_valid_i || (tag_repeat_i != '0));
  end

  // ---------------------------------------------------------------------------
  // Proof obligations
  // ---------------------------------------------------------------------------
  Unique_A :
  assert property (@(posedge clk_i) init_q || chk_unique);
  Pending_A :
  assert property (@(posedge clk_i) init_q || chk_pending);
  Offer_A :
  assert property (@(posedge clk_i) init_q || chk_offer);
  Idle_A :
  assert property (@(posedge clk_i) init_q || chk_idle);
  Take_A :
  assert property (@(posedge clk_i) init_q || chk_take);
  Busy_A :
  assert property (@(posedge clk_i) init_q || chk_busy);

  // Reachability
  Queued_C :
  cover property (@(posedge clk_i) !init_q && (u_track.queue_count_q == QueueW'(2)) &&
                  u_track.busy_q);
  Replace_C :
  cover property (@(posedge clk_i) !init_q && u_track.replace && (pending != '0));
  Parked_C :
  cover property (@(posedge clk_i) !init_q && (entries[0].state == TrackParked) &&
                  (entries[1].state == TrackPending) && !warm_n);

endmodule
