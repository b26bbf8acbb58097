// =============================================================================
// bgw_el_ingress.sv
// Report port: input register, counters and queue
// =============================================================================

`include "bgw_assert.svh"

module bgw_el_ingress
  import bgw_el_pkg::*;
#(
    parameter int unsigned CounterW = bgw_el_pkg::CounterW
) (
    input logic clk_i,
    input logic por_ni,
    input logic warm_ni,
    input logic warm_enter_i,
    input logic enable_i,

    // Report port
    input  logic           err_valid_i,
    input  bgw_el_report_t err_i,
    output logic           in_valid_o,
    output bgw_el_report_t in_report_o,

    // Tracker
    output logic         item_valid_o,
    output bgw_el_item_t item_o,
    input  logic         item_take_i,

    // Register file
    output logic                  lost_o,
    output logic                  saturate_o,
    output bgw_el_port_counters_t counters_o
);

  if (CounterW < 8 || CounterW > bgw_el_pkg::CounterW) begin : g_width_check
    $error("CounterW outside 8 to 48");
  end

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  // The largest single increase is a warm reset's: the input register and
  // eight entries of 15 reports, 121 in all.
  localparam int unsigned IncW  = 7;
  localparam int unsigned HeldW = 7;
  localparam int unsigned OccW  = $clog2(QueueDepth + 1);
  localparam int unsigned HighW = CounterW - IncW;
  localparam int unsigned WideW = $bits(bgw_el_counter_t) - 1;

  typedef struct packed {
    logic                saturated;
    logic [CounterW-1:0] value;
  } counter_t;

  typedef struct packed {
    counter_t correctable;
    counter_t uncorrectable;
    counter_t merged;
    counter_t processed;
    counter_t lost;
  } counters_t;

  typedef struct packed {
    counter_t counter;
    logic     saturates;
  } sum_t;

  // The high part is an increment by the low part's carry, so only the short
  // low add sits in front of it.
  function automatic sum_t add_saturating(input counter_t counter,
                                          input logic [IncW-1:0] increase);
    logic [ IncW:0] low;
    logic [HighW-1:0] high;
    sum_t             sum;

    low  = {1'b0, counter.value[IncW-1:0]} + {1'b0, increase};
    high = counter.value[CounterW-1:IncW];

    sum.saturates         = low[IncW] && (&high) && !counter.saturated;
    sum.counter.saturated = counter.saturated || (low[IncW] && (&high));
    if (low[IncW] && (&high)) begin
      sum.counter.value = '1;
    end else begin
      sum.counter.value = {high + HighW'(low[IncW]), low[IncW-1:0]};
    end
    return sum;
  endfunction

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------
  logic           in_valid_q;
  bgw_el_report_t in_report_q;
  logic           in_correctable;
  logic           in_uncorrectable;

  always_ff @(posedge clk_i or negedge warm_ni) begin
    if (!warm_ni) begin
      in_valid_q  <= 1'b0;
      in_report_q <= '0;
    end else begin
      in_valid_q <= err_valid_i && enable_i;
      if (err_valid_i && enable_i) begin
        in_report_q <= err_i;
      end
    end
  end

  assign in_correctable   = in_valid_q && !in_report_q.uncorrectable;
  assign in_uncorrectable = in_valid_q && in_report_q.uncorrectable;

  assign in_valid_o  = in_valid_q;
  assign in_report_o = in_report_q;

  // ---------------------------------------------------------------------------
  // Queue state
  // ---------------------------------------------------------------------------
  // Entry 0 is the oldest. held_q is the sum of the entries' repeat counts.
  bgw_el_item_t [QueueDepth-1:0] queue_q;
  bgw_el_item_t [QueueDepth-1:0] queue_d;
  logic         [      OccW-1:0] occupancy_q;
  logic         [      OccW-1:0] occupancy_d;
  logic         [     HeldW-1:0] held_q;
  logic         [     HeldW-1:0] held_d;

  always_ff @(posedge clk_i or negedge warm_ni) begin
    if (!warm_ni) begin
      queue_q     <= '0;
      occupancy_q <= '0;
      held_q      <= '0;
    end else begin
      queue_q     <= queue_d;
      occupancy_q <= occupancy_d;
      held_q      <= held_d;
    end
  end

  assign item_valid_o = occupancy_q != '0;
  assign item_o       = queue_q[0];

  // ---------------------------------------------------------------------------
  // Positions
  // ---------------------------------------------------------------------------
  logic         [QueueDepth-1:0] tail_at;
  logic         [QueueDepth-1:0] newest_at;
  logic         [QueueDepth-1:0] newest_above;
  logic         [QueueDepth-1:0] uncorrectable_at;
  logic         [QueueDepth-1:0] from_victim;
  logic         [QueueDepth-1:0] victim_at;
  bgw_el_item_t [QueueDepth-1:0] next_up;
  bgw_el_item_t                  new_item;
  bgw_el_item_t                  newest;
  logic         [   RepeatW-1:0] victim_repeat;
  logic         [   RepeatW-1:0] head_repeat;

  assign new_item = '{report: in_report_q, repeat_count: RepeatW'(1)};

  for (genvar i = 0; i < QueueDepth; i++) begin : g_position
    assign tail_at[i]          = occupancy_q == OccW'(i);
    assign newest_at[i]        = occupancy_q == OccW'(i + 1);
    assign uncorrectable_at[i] = queue_q[i].report.uncorrectable;
    assign victim_at[i]        = from_victim[i] && !uncorrectable_at[i];

    // An entry at or above the newest correctable one has only uncorrectable
    // entries above it
    if (i == QueueDepth - 1) begin : g_top
      assign newest_above[i] = 1'b0;
      assign from_victim[i]  = 1'b1;
      assign next_up[i]      = new_item;
    end else begin : g_below
      assign newest_above[i] = newest_at[i+1];
      assign from_victim[i]  = from_victim[i+1] && uncorrectable_at[i+1];
      assign next_up[i]      = queue_q[i+1];
    end
  end

  always_comb begin
    newest        = '0;
    victim_repeat = '0;
    for (int i = 0; i < QueueDepth; i++) begin
      if (newest_at[i]) begin
        newest = queue_q[i];
      end
      if (victim_at[i]) begin
        victim_repeat = queue_q[i].repeat_count;
      end
    end
  end

  assign head_repeat = queue_q[0].repeat_count;

  // ---------------------------------------------------------------------------
  // Merge, push and loss
  // ---------------------------------------------------------------------------
  // Everything here is worked out twice, with and without a take, and
  // item_take_i only selects between the two at the end. The take comes late
  // in the cycle from the tracker's pick.
  logic same_line;
  logic queue_full;
  logic single;
  logic any_correctable;

  assign same_line = item_valid_o && in_valid_q
                  && newest.report.uncorrectable == in_report_q.uncorrectable
                  && newest.report.set == in_report_q.set
                  && newest.report.way == in_report_q.way
                  && newest.repeat_count != RepeatW'(RepeatMax);

  assign queue_full      = occupancy_q == OccW'(QueueDepth);
  assign single          = occupancy_q == OccW'(1);
  assign any_correctable = |victim_at;

  // Without a take
  logic merge_keep;
  logic push_keep;
  logic displace;
  logic drop;

  assign merge_keep = same_line;
  assign push_keep  = in_valid_q && !same_line && !queue_full;
  assign displace   = in_uncorrectable && !same_line && queue_full && any_correctable;
  assign drop       = in_valid_q && !same_line && queue_full && !displace;

  // With a take, the newest entry is taken when it is the only one
  logic merge_take;
  logic push_take;

  assign merge_take = same_line && !single;
  assign push_take  = in_valid_q && !merge_take;

  // ---------------------------------------------------------------------------
  // Next queue
  // ---------------------------------------------------------------------------
  bgw_el_item_t [QueueDepth-1:0] queue_keep;
  bgw_el_item_t [QueueDepth-1:0] queue_take;
  logic         [      OccW-1:0] occupancy_keep;
  logic         [      OccW-1:0] occupancy_take;
  logic         [     HeldW-1:0] held_keep;
  logic         [     HeldW-1:0] held_take;

  always_comb begin
    for (int i = 0; i < QueueDepth; i++) begin
      queue_keep[i] = queue_q[i];
      if (displace && from_victim[i]) begin
        queue_keep[i] = next_up[i];
      end else if (push_keep && tail_at[i]) begin
        queue_keep[i] = new_item;
      end else if (merge_keep && newest_at[i]) begin
        queue_keep[i].repeat_count = queue_q[i].repeat_count + RepeatW'(1);
      end

      queue_take[i] = next_up[i];
      if (push_take && newest_at[i]) begin
        queue_take[i] = new_item;
      end else if (merge_take && newest_above[i]) begin
        queue_take[i].repeat_count = next_up[i].repeat_count + RepeatW'(1);
      end
    end
  end

  assign occupancy_keep = occupancy_q + OccW'(push_keep);
  assign occupancy_take = occupancy_q - OccW'(1) + OccW'(push_take);

  always_comb begin
    held_keep = held_q;
    if (merge_keep || push_keep || displace) begin
      held_keep = held_keep + HeldW'(1);
    end
    if (displace) begin
      held_keep = held_keep - HeldW'(victim_repeat);
    end
    held_take = held_q - HeldW'(head_repeat) + HeldW'(in_valid_q);
  end

  assign queue_d     = item_take_i ? queue_take : queue_keep;
  assign occupancy_d = item_take_i ? occupancy_take : occupancy_keep;
  assign held_d      = item_take_i ? held_take : held_keep;

  // ---------------------------------------------------------------------------
  // Lost reports
  // ---------------------------------------------------------------------------
  // At W0 the input register and every entry not taken at that edge are lost,
  // and the queue's own decisions are void.
  logic [IncW-1:0] held_in;
  logic [IncW-1:0] lost_keep;
  logic [IncW-1:0] lost_take;

  assign held_in = IncW'(held_q) + IncW'(in_valid_q);

  always_comb begin
    if (warm_enter_i) begin
      lost_keep = held_in;
      lost_take = held_in - IncW'(head_repeat);
    end else begin
      lost_keep = drop ? IncW'(1) : displace ? IncW'(victim_repeat) : '0;
      lost_take = '0;
    end
  end

  assign lost_o = item_take_i ? lost_take != '0 : lost_keep != '0;

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  counters_t counters_q;
  counters_t counters_d;
  sum_t      correctable_sum;
  sum_t      uncorrectable_sum;
  sum_t      merged_sum;
  sum_t      processed_sum;
  sum_t      lost_keep_sum;
  sum_t      lost_take_sum;
  sum_t      lost_sum;

  assign correctable_sum   = add_saturating(counters_q.correctable, IncW'(in_correctable));
  assign uncorrectable_sum = add_saturating(counters_q.uncorrectable, IncW'(in_uncorrectable));
  assign merged_sum        = add_saturating(counters_q.merged, IncW'(head_repeat - RepeatW'(1)));
  assign processed_sum     = add_saturating(counters_q.processed, IncW'(1));
  assign lost_keep_sum     = add_saturating(counters_q.lost, lost_keep);
  assign lost_take_sum     = add_saturating(counters_q.lost, lost_take);
  assign lost_sum          = item_take_i ? lost_take_sum : lost_keep_sum;

  always_comb begin
    counters_d               = counters_q;
    counters_d.correctable   = correctable_sum.counter;
    counters_d.uncorrectable = uncorrectable_sum.counter;
    counters_d.lost          = lost_sum.counter;
    if (item_take_i) begin
      counters_d.merged    = merged_sum.counter;
      counters_d.processed = processed_sum.counter;
    end
  end

  always_ff @(posedge clk_i or negedge por_ni) begin
    if (!por_ni) begin
      counters_q <= '0;
    end else begin
      counters_q <= counters_d;
    end
  end

  assign saturate_o = correctable_sum.saturates || uncorrectable_sum.saturates
                   || lost_sum.saturates
                   || (item_take_i && (merged_sum.saturates || processed_sum.saturates));

  function automatic bgw_el_counter_t widen(input counter_t counter);
    bgw_el_counter_t wide;

    wide.saturated = counter.saturated;
    wide.value     = WideW'(counter.value);
    return wide;
  endfunction

  assign counters_o.correctable   = widen(counters_q.correctable);
  assign counters_o.uncorrectable = widen(counters_q.uncorrectable);
  assign counters_o.merged        = widen(counters_q.merged);
  assign counters_o.processed     = widen(counters_q.processed);
  assign counters_o.lost          = widen(counters_q.lost);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [HeldW-1:0] held_check;
  logic             any_saturated;
  logic [CounterW+2:0] counted;
  logic [CounterW+2:0] accounted;

  always_comb begin
    held_check = '0;
    for (int i = 0; i < QueueDepth; i++) begin
      if (OccW'(i) < occupancy_q) begin
        held_check = held_check + HeldW'(queue_q[i].repeat_count);
      end
    end
  end

  assign any_saturated = counters_q.correctable.saturated || counters_q.uncorrectable.saturated
                      || counters_q.merged.saturated || counters_q.processed.saturated
                      || counters_q.lost.saturated;

  assign counted   = (CounterW + 3)'(counters_q.correctable.value)
                   + (CounterW + 3)'(counters_q.uncorrectable.value);
  assign accounted = (CounterW + 3)'(counters_q.merged.value)
                   + (CounterW + 3)'(counters_q.processed.value)
                   + (CounterW + 3)'(counters_q.lost.value)
                   + (CounterW + 3)'(held_q);
`endif

  `BGW_ASSERT_KNOWN(a_take_known, item_take_i, clk_i, warm_ni)
  `BGW_ASSERT_KNOWN(a_in_known, in_valid_q, clk_i, warm_ni)

  `BGW_ASSERT(a_occupancy, occupancy_q <= OccW'(QueueDepth), clk_i, warm_ni)
  `BGW_ASSERT(a_take_valid, item_take_i |-> item_valid_o, clk_i, warm_ni)
  `BGW_ASSERT(a_held_sum, held_q == held_check, clk_i, warm_ni)

  // A merge may raise the head's repeat count, and a displacement may remove
  // the head, while it waits
  `BGW_ASSERT(a_item_stable,
              item_valid_o && !item_take_i && !(displace && victim_at[0]) && !warm_enter_i |=>
                $stable(item_o.report) && item_o.repeat_count >= $past(item_o.repeat_count),
              clk_i, warm_ni)

  `BGW_ASSERT(a_conservation, !any_saturated |-> counted == accounted, clk_i, por_ni)

  `BGW_COVER(c_displace, displace, clk_i, warm_ni)
  `BGW_COVER(c_drop, drop, clk_i, warm_ni)
  `BGW_COVER(c_merge_take, item_take_i && merge_take, clk_i, warm_ni)
  `BGW_COVER(c_warm_loss, warm_enter_i && lost_o, clk_i, por_ni)

endmodule
