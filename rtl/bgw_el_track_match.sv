// =============================================================================
// bgw_el_track_match.sv
// Tracker entry that a report updates
// =============================================================================

`include "bgw_assert.svh"

module bgw_el_track_match
  import bgw_el_pkg::*;
#(
    parameter int unsigned NumEntries = NumTrack
) (
    input logic clk_i,
    input logic por_ni,

    // NumEntries as they stand before the update edge
    input bgw_el_track_entry_t [NumEntries-1:0] entry_i,
    input logic                                 leak_tick_i,

    // Report in the update stage
    input logic                  valid_i,
    input logic [NumEntries-1:0] match_i,
    input logic [NumEntries-1:0] written_i,
    input logic                  same_line_i,

    // Outcome
    output logic [NumEntries-1:0] hit_o,
    output logic [NumEntries-1:0] aged_free_o,
    output logic [NumEntries-1:0] alloc_o,
    output logic                  any_hit_o,
    output logic                  allocate_o,
    output logic                  replace_o,
    output logic                  untracked_o
);

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // Prefix OR in halving steps, so the search is as deep as log2(NumEntries)
  function automatic logic [NumEntries-1:0] lowest_one(input logic [NumEntries-1:0] bits);
    logic [NumEntries-1:0] below;

    below = bits << 1;
    for (int unsigned span = 1; span < NumEntries; span = span * 2) begin
      below = below | (below << span);
    end
    return bits & ~below;
  endfunction

  // ---------------------------------------------------------------------------
  // Entry classes
  // ---------------------------------------------------------------------------
  logic [NumEntries-1:0] is_free;
  logic [NumEntries-1:0] is_counting;
  logic [NumEntries-1:0] is_parked;
  logic [NumEntries-1:0] count_low;

  always_comb begin
    for (int unsigned i = 0; i < NumEntries; i++) begin
      is_free[i]     = entry_i[i].state == TrackFree;
      is_counting[i] = entry_i[i].state == TrackCounting;
      is_parked[i]   = entry_i[i].state == TrackParked;
      count_low[i]   = entry_i[i].count <= CountW'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Hit
  // ---------------------------------------------------------------------------
  // The match was taken a cycle ago. An entry written at the last edge holds
  // the line of the report ahead, so its match is replaced by same_line_i.
  assign hit_o = {NumEntries{valid_i}} &
                 ((match_i & ~is_free & ~written_i) | (written_i & {NumEntries{same_line_i}}));

  assign any_hit_o = |hit_o;

  // ---------------------------------------------------------------------------
  // Free entries after a tick at the same edge
  // ---------------------------------------------------------------------------
  logic [NumEntries-1:0] free_after;

  assign aged_free_o = {NumEntries{leak_tick_i}} & (is_counting | is_parked) & count_low;
  assign free_after  = is_free | aged_free_o;

  // ---------------------------------------------------------------------------
  // Victim
  // ---------------------------------------------------------------------------
  // Lowest count by thermometer rows: row v holds the entries at or below v.
  // An entry is at the minimum when it is in every row that any entry of its
  // class reaches. With no free entry after a tick every count is 2 or more,
  // and the tick keeps their order, so the counts before it decide.
  logic [  CountMax-1:0][NumEntries-1:0] at_most;
  logic [  CountMax-1:0]                 counting_reach;
  logic [  CountMax-1:0]                 parked_reach;
  logic [NumEntries-1:0]                 counting_min;
  logic [NumEntries-1:0]                 parked_min;
  logic [NumEntries-1:0]                 victim;

  always_comb begin
    for (int unsigned v = 0; v < CountMax; v++) begin
      for (int unsigned i = 0; i < NumEntries; i++) begin
        at_most[v][i] = entry_i[i].count <= CountW'(v);
      end
      counting_reach[v] = |(is_counting & at_most[v]);
      parked_reach[v]   = |(is_parked & at_most[v]);
    end

    counting_min = is_counting;
    parked_min   = is_parked;
    for (int unsigned v = 0; v < CountMax; v++) begin
      counting_min = counting_min & (at_most[v] | {NumEntries{!counting_reach[v]}});
      parked_min   = parked_min & (at_most[v] | {NumEntries{!parked_reach[v]}});
    end

    victim = lowest_one((|is_counting) ? counting_min : parked_min);
  end

  // ---------------------------------------------------------------------------
  // Allocation
  // ---------------------------------------------------------------------------
  logic any_free;
  logic any_victim;

  assign any_free    = |free_after;
  assign any_victim  = |(is_counting | is_parked);

  assign alloc_o     = any_free ? lowest_one(free_after) : victim;
  assign allocate_o  = valid_i && !any_hit_o && (any_free || any_victim);
  assign replace_o   = valid_i && !any_hit_o && !any_free && any_victim;
  assign untracked_o = valid_i && !any_hit_o && !any_free && !any_victim;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `BGW_ASSERT(a_one_hit, $onehot0(hit_o), clk_i, por_ni)
  `BGW_ASSERT(a_one_alloc, allocate_o |-> $onehot(alloc_o), clk_i, por_ni)
  `BGW_ASSERT(a_alloc_not_pending,
              allocate_o |-> ((alloc_o & (free_after | is_counting | is_parked)) != '0), clk_i,
              por_ni)

endmodule
