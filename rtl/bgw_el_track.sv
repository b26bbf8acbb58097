// =============================================================================
// bgw_el_track.sv
// Per-line error tracker with leaky-bucket counts
// =============================================================================

`include "bgw_assert.svh"

module bgw_el_track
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
    input  logic           data_valid_i,
    input  bgw_el_item_t   data_item_i,
    output logic           data_take_o,
    input  logic           tag_valid_i,
    input  bgw_el_item_t   tag_item_i,
    output logic           tag_take_o,
    input  logic           inject_valid_i,
    input  bgw_el_report_t inject_report_i,
    input  logic           inject_tag_port_i,
    output logic           inject_take_o,

    // Retirement candidates
    output logic                cand_valid_o,
    output bgw_el_cand_t        cand_o,
    input  logic                cand_ready_i,
    input  logic                cand_done_i,
    input  bgw_el_cand_result_e cand_result_i,

    // Events
    output logic                            event_valid_o,
    output bgw_el_event_t                   event_o,
    output logic                            untracked_o,
    output logic          [SmallCountW-1:0] untracked_count_o,

    // Window
    input  logic                [TrackIdxW-1:0] track_index_i,
    output bgw_el_track_entry_t                 track_entry_o
);

  localparam int unsigned IdxW = $clog2(NumEntries);
  localparam int unsigned QueueW = $clog2(NumEntries + 1);

  typedef struct packed {
    bgw_el_item_t item;
    logic         tag_port;
    logic         injected;
  } taken_t;

  function automatic logic [IdxW-1:0] index_of(input logic [NumEntries-1:0] onehot);
    logic [IdxW-1:0] index;

    index = '0;
    for (int unsigned i = 0; i < NumEntries; i++) begin
      if (onehot[i]) begin
        index = index | IdxW'(i);
      end
    end
    return index;
  endfunction

  function automatic logic [IdxW-1:0] next_slot(input logic [IdxW-1:0] slot);
    return (slot == IdxW'(NumEntries - 1)) ? '0 : slot + IdxW'(1);
  endfunction

  // ---------------------------------------------------------------------------
  // Pick
  // ---------------------------------------------------------------------------
  // The ingress uses the takes in the same cycle, so they depend only on the
  // three valids and the source taken last.
  bgw_el_source_e last_source_q;
  taken_t         taken;

  always_comb begin
    data_take_o   = 1'b0;
    tag_take_o    = 1'b0;
    inject_take_o = 1'b0;
    unique case (last_source_q)
      SrcData: begin
        if (tag_valid_i) tag_take_o = 1'b1;
        else if (inject_valid_i) inject_take_o = 1'b1;
        else data_take_o = data_valid_i;
      end
      SrcTag: begin
        if (inject_valid_i) inject_take_o = 1'b1;
        else if (data_valid_i) data_take_o = 1'b1;
        else tag_take_o = tag_valid_i;
      end
      default: begin
        if (data_valid_i) data_take_o = 1'b1;
        else if (tag_valid_i) tag_take_o = 1'b1;
        else inject_take_o = inject_valid_i;
      end
    endcase
  end

  always_comb begin
    taken = '0;
    if (tag_take_o) begin
      taken.item     = tag_item_i;
      taken.tag_port = 1'b1;
    end else if (inject_take_o) begin
      taken.item.report       = inject_report_i;
      taken.item.repeat_count = RepeatW'(1);
      taken.tag_port          = inject_tag_port_i;
      taken.injected          = 1'b1;
    end else begin
      taken.item = data_item_i;
    end
  end

  always_ff @(posedge clk_i or negedge por_ni) begin
    if (!por_ni) begin
      last_source_q <= SrcInject;
    end else if (data_take_o) begin
      last_source_q <= SrcData;
    end else if (tag_take_o) begin
      last_source_q <= SrcTag;
    end else if (inject_take_o) begin
      last_source_q <= SrcInject;
    end
  end

  // ---------------------------------------------------------------------------
  // Leak period
  // ---------------------------------------------------------------------------
  // The counter holds the number of the coming edge within the period, so the
  // tick is a plain compare. It is the one register of the tracker that the
  // warm reset clears.
  logic [LeakW-1:0] leak_edge_q;
  logic             leak_tick;

  assign leak_tick = (leak_period_i != '0) && (leak_edge_q == leak_period_i) && !leak_restart_i;

  always_ff @(posedge clk_i or negedge warm_ni) begin
    if (!warm_ni) begin
      leak_edge_q <= LeakW'(1);
    end else if (leak_restart_i || leak_tick || (leak_period_i == '0)) begin
      leak_edge_q <= LeakW'(1);
    end else begin
      leak_edge_q <= leak_edge_q + LeakW'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Report stages
  // ---------------------------------------------------------------------------
  // Taken at edge t, matched against the entries in cycle t+1, applied at
  // edge t+3 against the entries as they stand in cycle t+2.
  bgw_el_track_entry_t [NumEntries-1:0] entry_q;
  bgw_el_track_entry_t [NumEntries-1:0] entry_d;

  logic                                 held_valid_q;
  taken_t                               held_q;
  logic                                 lookup_valid_q;
  taken_t                               lookup_q;
  logic                                 update_valid_q;
  taken_t                               update_q;
  logic                [NumEntries-1:0] lookup_match;
  logic                                 lookup_same;
  logic                [NumEntries-1:0] match_q;
  logic                                 same_line_q;
  logic                [NumEntries-1:0] written_d;
  logic                [NumEntries-1:0] written_q;

  // Candidate in the insert stage
  logic                                 busy_q;
  logic                [      IdxW-1:0] busy_entry_q;

  assign lookup_same = {lookup_q.item.report.set, lookup_q.item.report.way} ==
                       {update_q.item.report.set, update_q.item.report.way};

  always_comb begin
    for (int unsigned i = 0; i < NumEntries; i++) begin
      lookup_match[i] = {entry_q[i].set, entry_q[i].way} ==
                        {lookup_q.item.report.set, lookup_q.item.report.way};
    end
  end

  always_ff @(posedge clk_i or negedge por_ni) begin
    if (!por_ni) begin
      held_valid_q   <= 1'b0;
      held_q         <= '0;
      lookup_valid_q <= 1'b0;
      lookup_q       <= '0;
      update_valid_q <= 1'b0;
      update_q       <= '0;
      match_q        <= '0;
      same_line_q    <= 1'b0;
      written_q      <= '0;
    end else begin
      held_valid_q   <= data_take_o || tag_take_o || inject_take_o;
      held_q         <= taken;
      lookup_valid_q <= held_valid_q;
      lookup_q       <= held_q;
      update_valid_q <= lookup_valid_q;
      update_q       <= lookup_q;
      match_q        <= lookup_match;
      same_line_q    <= lookup_same;
      written_q      <= written_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Entry choice
  // ---------------------------------------------------------------------------
  logic [NumEntries-1:0] hit;
  logic [NumEntries-1:0] aged_free;
  logic [NumEntries-1:0] alloc;
  logic                  any_hit;
  logic                  allocate;
  logic                  replace;
  logic                  untracked;

  bgw_el_track_match #(
      .NumEntries(NumEntries)
  ) u_match (
      .clk_i      (clk_i),
      .por_ni     (por_ni),
      .entry_i    (entry_q),
      .leak_tick_i(leak_tick),
      .valid_i    (update_valid_q),
      .match_i    (match_q),
      .written_i  (written_q),
      .same_line_i(same_line_q),
      .hit_o      (hit),
      .aged_free_o(aged_free),
      .alloc_o    (alloc),
      .any_hit_o  (any_hit),
      .allocate_o (allocate),
      .replace_o  (replace),
      .untracked_o(untracked)
  );

  // ---------------------------------------------------------------------------
  // Update
  // ---------------------------------------------------------------------------
  bgw_el_report_t                              report;
  logic           [    CountW-1:0]             added;
  logic                                        retire_now;
  logic                                        alloc_pending;
  logic           [NumEntries-1:0][CountW-1:0] aged_count;
  logic           [NumEntries-1:0][CountW-1:0] raised_count;
  logic           [NumEntries-1:0][  CountW:0] raised_sum;
  logic           [NumEntries-1:0]             hit_pending;
  logic           [NumEntries-1:0]             hit_logged;
  logic                                        to_pending;
  logic           [      IdxW-1:0]             pending_index;
  bgw_el_reason_e                              pending_reason;
  logic           [NumEntries-1:0]             outcome_free;
  logic           [NumEntries-1:0]             outcome_park;

  assign report        = update_q.item.report;
  assign added         = report.uncorrectable ? '0 : CountW'(update_q.item.repeat_count);
  assign retire_now    = report.uncorrectable && retire_ue_i;
  assign alloc_pending = retire_now || (added >= threshold_i);

  // Per-entry sums keep the one-hot hit out of the adder path
  always_comb begin
    for (int unsigned i = 0; i < NumEntries; i++) begin
      aged_count[i]   = (leak_tick && (entry_q[i].count != '0)) ? entry_q[i].count - CountW'(1)
                                                               : entry_q[i].count;
      raised_sum[i] = {1'b0, aged_count[i]} + {1'b0, added};
      raised_count[i] = (raised_sum[i] > (CountW + 1)'(CountMax)) ? CountW'(CountMax)
                                                                   : raised_sum[i][CountW-1:0];
      hit_pending[i]  = hit[i] && (entry_q[i].state == TrackCounting) &&
                        (retire_now || (raised_count[i] >= threshold_i));
      hit_logged[i]   = hit[i] && report.uncorrectable &&
                        ((entry_q[i].state == TrackCounting) || (entry_q[i].state == TrackPending));
      outcome_free[i] = cand_done_i && busy_q && (busy_entry_q == IdxW'(i)) &&
                        (cand_result_i == CandInserted);
      outcome_park[i] = cand_done_i && busy_q && (busy_entry_q == IdxW'(i)) &&
                        (cand_result_i != CandInserted);
    end
  end

  assign to_pending     = (|hit_pending) || (allocate && alloc_pending);
  assign pending_index  = any_hit ? index_of(hit) : index_of(alloc);
  assign pending_reason = retire_now ? ReasonUncorrectable : ReasonThreshold;
  assign written_d      = allocate ? alloc : '0;

  // Tick, report, candidate outcome and unpark, in that order at one edge
  always_comb begin
    entry_d = entry_q;
    for (int unsigned i = 0; i < NumEntries; i++) begin
      entry_d[i].count = aged_count[i];
      if (aged_free[i] && !hit[i]) begin
        entry_d[i].state = TrackFree;
      end

      if (hit[i]) begin
        entry_d[i].count = raised_count[i];
        if (hit_pending[i]) begin
          entry_d[i].state = TrackPending;
        end
      end else if (allocate && alloc[i]) begin
        entry_d[i].set   = report.set;
        entry_d[i].way   = report.way;
        entry_d[i].count = added;
        entry_d[i].state = alloc_pending ? TrackPending : TrackCounting;
      end

      if (outcome_free[i]) begin
        entry_d[i].state = TrackFree;
        entry_d[i].count = '0;
      end else if (outcome_park[i]) begin
        entry_d[i].state = TrackParked;
      end

      if (unpark_i && (entry_d[i].state == TrackParked)) begin
        entry_d[i].state = TrackCounting;
      end
    end
  end

  always_ff @(posedge clk_i or negedge por_ni) begin
    if (!por_ni) begin
      entry_q <= '0;
    end else begin
      entry_q <= entry_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Candidates
  // ---------------------------------------------------------------------------
  // Pending entries wait in order in a ring of entry numbers. The offer
  // register shows the oldest, and the next is loaded only once the insert
  // stage has returned the outcome of the one it took.
  logic         [NumEntries-1:0][IdxW-1:0] queue_entry_q;
  logic         [NumEntries-1:0]           queue_ue_q;
  logic         [      IdxW-1:0]           queue_head_q;
  logic         [      IdxW-1:0]           queue_tail_q;
  logic         [    QueueW-1:0]           queue_count_q;
  logic                                    offer_valid_q;
  bgw_el_cand_t                            offer_q;

  logic                                    cand_take;
  logic                                    stage_idle;
  logic                                    queue_empty;
  logic                                    offer_queued;
  logic                                    offer_new;
  logic                                    push;
  logic         [      IdxW-1:0]           head_entry;

  assign cand_take    = offer_valid_q && cand_ready_i;
  assign stage_idle   = (!offer_valid_q && !busy_q) || (busy_q && cand_done_i);
  assign queue_empty  = queue_count_q == '0;
  assign offer_queued = stage_idle && !queue_empty;
  assign offer_new    = stage_idle && queue_empty && to_pending;
  assign push         = to_pending && !offer_new;
  assign head_entry   = queue_entry_q[queue_head_q];

  always_ff @(posedge clk_i or negedge por_ni) begin
    if (!por_ni) begin
      queue_entry_q <= '0;
      queue_ue_q    <= '0;
      queue_head_q  <= '0;
      queue_tail_q  <= '0;
      queue_count_q <= '0;
    end else begin
      if (push) begin
        queue_entry_q[queue_tail_q] <= pending_index;
        queue_ue_q[queue_tail_q]    <= retire_now;
        queue_tail_q                <= next_slot(queue_tail_q);
      end
      if (offer_queued) begin
        queue_head_q <= next_slot(queue_head_q);
      end
      queue_count_q <= queue_count_q + QueueW'(push) - QueueW'(offer_queued);
    end
  end

  always_ff @(posedge clk_i or negedge por_ni) begin
    if (!por_ni) begin
      offer_valid_q <= 1'b0;
      offer_q       <= '0;
      busy_q        <= 1'b0;
      busy_entry_q  <= '0;
    end else begin
      if (cand_take) begin
        offer_valid_q <= 1'b0;
        busy_q        <= 1'b1;
        busy_entry_q  <= offer_q.entry[IdxW-1:0];
      end else if (cand_done_i) begin
        busy_q <= 1'b0;
      end

      if (offer_queued) begin
        offer_valid_q    <= 1'b1;
        offer_q.line.set <= entry_q[head_entry].set;
        offer_q.line.way <= entry_q[head_entry].way;
        offer_q.reason   <= queue_ue_q[queue_head_q] ? ReasonUncorrectable : ReasonThreshold;
        offer_q.entry    <= TrackIdxW'(head_entry);
      end else if (offer_new) begin
        offer_valid_q    <= 1'b1;
        offer_q.line.set <= report.set;
        offer_q.line.way <= report.way;
        offer_q.reason   <= pending_reason;
        offer_q.entry    <= TrackIdxW'(pending_index);
      end
    end
  end

  assign cand_valid_o = offer_valid_q;
  assign cand_o       = offer_q;

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  logic                            event_valid_q;
  bgw_el_event_t                   event_q;
  logic                            untracked_q;
  logic          [SmallCountW-1:0] untracked_count_q;
  logic                            last_untracked_valid_q;
  bgw_el_line_t                    last_untracked_q;
  logic                            untracked_repeat;
  logic                            untracked_logged;
  logic                            event_now;

  assign untracked_repeat = last_untracked_valid_q &&
                            (last_untracked_q == {report.set, report.way});
  assign untracked_logged = untracked && !untracked_repeat;
  assign event_now = allocate || (|hit_logged) || untracked_logged;

  always_ff @(posedge clk_i or negedge por_ni) begin
    if (!por_ni) begin
      event_valid_q          <= 1'b0;
      event_q                <= '0;
      untracked_q            <= 1'b0;
      untracked_count_q      <= '0;
      last_untracked_valid_q <= 1'b0;
      last_untracked_q       <= '0;
    end else begin
      event_valid_q <= event_now;
      untracked_q   <= untracked;
      if (event_now) begin
        event_q              <= '0;
        event_q.kind         <= EvError;
        event_q.tag_port     <= update_q.tag_port;
        event_q.injected     <= update_q.injected;
        event_q.untracked    <= untracked;
        event_q.replaced     <= replace;
        event_q.repeat_count <= update_q.item.repeat_count;
        event_q.report       <= report;
      end
      if (untracked && (untracked_count_q != '1)) begin
        untracked_count_q <= untracked_count_q + SmallCountW'(1);
      end
      if (untracked_logged) begin
        last_untracked_valid_q <= 1'b1;
        last_untracked_q       <= {report.set, report.way};
      end
    end
  end

  assign event_valid_o     = event_valid_q;
  assign event_o           = event_q;
  assign untracked_o       = untracked_q;
  assign untracked_count_o = untracked_count_q;

  // ---------------------------------------------------------------------------
  // Window
  // ---------------------------------------------------------------------------
  // Index bits above the entry count read as a free entry
  always_comb begin
    track_entry_o = '0;
    if (int'(track_index_i) < NumEntries) begin
      track_entry_o = entry_q[track_index_i[IdxW-1:0]];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [NumEntries-1:0] pending_now;
  logic [NumEntries-1:0] queued_now;
  logic                  line_repeated;
  logic                  count_wrapped;

  always_comb begin
    queued_now    = '0;
    line_repeated = 1'b0;
    count_wrapped  = 1'b0;
    for (int unsigned i = 0; i < NumEntries; i++) begin
      pending_now[i] = entry_q[i].state == TrackPending;
      if (i < queue_count_q) begin
        queued_now[queue_entry_q[(int'(queue_head_q)+i)%NumEntries]] = 1'b1;
      end
      if (hit[i] && (raised_count[i] < aged_count[i])) begin
        count_wrapped = 1'b1;
      end
      for (int unsigned j = i + 1; j < NumEntries; j++) begin
        if ((entry_q[i].state != TrackFree) && (entry_q[j].state != TrackFree) &&
            ({entry_q[i].set, entry_q[i].way} == {entry_q[j].set, entry_q[j].way})) begin
          line_repeated = 1'b1;
        end
      end
    end
    if (offer_valid_q) begin
      queued_now[offer_q.entry[IdxW-1:0]] = 1'b1;
    end
    if (busy_q) begin
      queued_now[busy_entry_q] = 1'b1;
    end
  end

  `BGW_ASSERT(a_lines_unique, !line_repeated, clk_i, por_ni)
  `BGW_ASSERT(a_no_candidate_lost, pending_now == queued_now, clk_i, por_ni)
  `BGW_ASSERT(a_count_saturates, !count_wrapped, clk_i, por_ni)
`endif

  `BGW_ASSERT(a_one_take, $onehot0({data_take_o, tag_take_o, inject_take_o}), clk_i, por_ni)
  `BGW_ASSERT(
      a_take_valid,
      (data_take_o -> data_valid_i) && (tag_take_o -> tag_valid_i) && (inject_take_o -> inject_valid_i),
      clk_i, por_ni)
  `BGW_ASSERT(a_cand_stable, cand_valid_o && !cand_ready_i |=> cand_valid_o && $stable(cand_o),
              clk_i, por_ni)
  `BGW_ASSERT(a_done_when_busy, cand_done_i |-> busy_q, clk_i, por_ni)
  `BGW_ASSERT(a_queue_bound, queue_count_q <= QueueW'(NumEntries), clk_i, por_ni)
  `BGW_ASSERT_KNOWN(a_takes_known, {data_take_o, tag_take_o, inject_take_o}, clk_i, por_ni)
  `BGW_ASSERT_KNOWN(a_cand_known, cand_valid_o, clk_i, por_ni)
  `BGW_ASSERT_KNOWN(a_event_known, event_valid_o, clk_i, por_ni)

endmodule
