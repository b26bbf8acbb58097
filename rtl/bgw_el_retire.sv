// =============================================================================
// bgw_el_retire.sv
// Retired-line table, insert stage and lookup
// =============================================================================

`include "bgw_assert.svh"

module bgw_el_retire
  import bgw_el_pkg::*;
#(
    parameter int unsigned NumEntries = NumRetire
) (
    input logic clk_i,
    input logic por_ni,
    input logic warm_ni,

    // Configuration
    input logic [    CapW-1:0] way_cap_i,
    input logic [TimeoutW-1:0] timeout_i,

    // Tracker candidates
    input  logic                cand_valid_i,
    input  bgw_el_cand_t        cand_i,
    output logic                cand_ready_o,
    output logic                cand_done_o,
    output bgw_el_cand_result_e cand_result_o,

    // Software commands
    input  logic                                cmd_valid_i,
    input  bgw_el_cmd_t                         cmd_i,
    output logic                                cmd_take_o,
    output logic                                cmd_done_o,
    output bgw_el_cmd_result_e                  cmd_result_o,
    output logic               [RetireIdxW-1:0] cmd_index_o,
    output logic                                unpark_o,

    // Events and status
    output logic                            event_valid_o,
    output bgw_el_event_t                   event_o,
    output logic                            refused_o,
    output logic                            timeout_o,
    output logic                            stale_ack_o,
    output logic          [SmallCountW-1:0] stale_count_o,

    // Eviction requests
    output logic                  retire_req_o,
    output logic [      SetW-1:0] retire_set_o,
    output logic [      WayW-1:0] retire_way_o,
    output logic [RetireIdxW-1:0] retire_tag_o,
    input  logic                  retire_ack_i,
    input  logic [RetireIdxW-1:0] retire_ack_tag_i,

    // Lookup
    input  logic [   SetW-1:0] lookup_set_i,
    output logic [NumWays-1:0] lookup_mask_o,

    // Table window
    input  logic                [RetireIdxW-1:0] table_index_i,
    output bgw_el_table_entry_t                  table_entry_o,
    output logic                                 table_owed_o,
    output logic                                 table_outstanding_o
);

  localparam int unsigned WayCountW = $clog2(NumWays + 1);

  // One command in the insert stage
  typedef struct packed {
    logic           valid;
    logic           cand;
    logic           remove;
    logic           owed;
    bgw_el_reason_e reason;
    bgw_el_line_t   line;
  } stage_cmd_t;

  function automatic logic [RetireIdxW-1:0] encode(input logic [NumEntries-1:0] onehot);
    logic [RetireIdxW-1:0] index = '0;
    for (int i = 0; i < NumEntries; i++) begin
      if (onehot[i]) begin
        index = index | RetireIdxW'(i);
      end
    end
    return index;
  endfunction

  function automatic bgw_el_event_t line_event(
      input bgw_el_event_e kind, input bgw_el_reason_e reason, input bgw_el_cause_e cause,
      input logic [RetireIdxW-1:0] index, input bgw_el_line_t line);
    bgw_el_event_t info = '0;
    info.kind       = kind;
    info.reason     = reason;
    info.cause      = cause;
    info.index      = index;
    info.report.set = line.set;
    info.report.way = line.way;
    return info;
  endfunction

  // ---------------------------------------------------------------------------
  // Retired-line table
  // ---------------------------------------------------------------------------
  bgw_el_table_entry_t [NumEntries-1:0] table_q;
  bgw_el_table_entry_t [NumEntries-1:0] table_d;
  logic                [NumEntries-1:0] entry_valid;
  bgw_el_line_t        [NumEntries-1:0] entry_line;

  always_comb begin
    for (int i = 0; i < NumEntries; i++) begin
      entry_valid[i] = table_q[i].valid;
      entry_line[i]  = table_q[i].line;
    end
  end

  // ---------------------------------------------------------------------------
  // Take
  // ---------------------------------------------------------------------------
  // cmd_first_q is set once a command has waited in a cycle without a
  // candidate, so the command is the older arrival.
  stage_cmd_t compare_q;
  stage_cmd_t reduce_q;
  stage_cmd_t decide_q;
  stage_cmd_t taken;
  logic       idle;
  logic       cand_take;
  logic       cmd_first_q;

  assign idle         = !(compare_q.valid || reduce_q.valid || decide_q.valid);
  assign cand_ready_o = idle && !(cmd_valid_i && cmd_first_q);
  assign cand_take    = cand_ready_o && cand_valid_i;
  assign cmd_take_o   = idle && cmd_valid_i && (cmd_first_q || !cand_valid_i);

  always_ff @(posedge clk_i or negedge por_ni) begin
    if (!por_ni) begin
      cmd_first_q <= 1'b0;
    end else if (!cmd_valid_i || cmd_take_o) begin
      cmd_first_q <= 1'b0;
    end else if (!cand_valid_i) begin
      cmd_first_q <= 1'b1;
    end
  end

  // The tracker keeps the candidate's own entry number
  logic unused_entry;

  assign unused_entry = ^cand_i.entry;

  always_comb begin
    taken = '0;
    if (cand_take) begin
      taken.valid  = 1'b1;
      taken.cand   = 1'b1;
      taken.owed   = 1'b1;
      taken.reason = cand_i.reason;
      taken.line   = cand_i.line;
    end else if (cmd_take_o) begin
      taken.valid  = 1'b1;
      taken.remove = cmd_i.op == OpRemove;
      taken.owed   = cmd_i.op == OpInsertEvict;
      taken.reason = ReasonSoftware;
      taken.line   = cmd_i.line;
    end
  end

  // ---------------------------------------------------------------------------
  // Compare
  // ---------------------------------------------------------------------------
  // The table is written only at result edges, so it holds still for the
  // three cycles that a command spends in the stage.
  logic [NumEntries-1:0] set_hit;
  logic [NumEntries-1:0] line_hit;
  logic [NumEntries-1:0] set_hit_q;
  logic [NumEntries-1:0] line_hit_q;

  always_comb begin
    for (int i = 0; i < NumEntries; i++) begin
      set_hit[i]  = entry_valid[i] && (entry_line[i].set == compare_q.line.set);
      line_hit[i] = set_hit[i] && (entry_line[i].way == compare_q.line.way);
    end
  end

  // ---------------------------------------------------------------------------
  // Reduce
  // ---------------------------------------------------------------------------
  logic                  found;
  logic [RetireIdxW-1:0] found_index;
  logic [   NumWays-1:0] set_ways;
  logic [NumEntries-1:0] free;
  logic [NumEntries-1:0] free_below;
  logic                  full;
  logic [RetireIdxW-1:0] free_index;

  logic                  found_q;
  logic [RetireIdxW-1:0] found_index_q;
  logic [   NumWays-1:0] set_ways_q;
  logic                  full_q;
  logic [RetireIdxW-1:0] free_index_q;

  always_comb begin
    found       = |line_hit_q;
    found_index = encode(line_hit_q);

    set_ways    = '0;
    for (int i = 0; i < NumEntries; i++) begin
      if (set_hit_q[i]) begin
        set_ways = set_ways | (NumWays'(1) << entry_line[i].way);
      end
    end

    // Lowest free entry, from a prefix OR of the free bits
    free       = ~entry_valid;
    full       = !(|free);
    free_below = free;
    for (int s = 1; s < NumEntries; s = s * 2) begin
      free_below = free_below | (free_below << s);
    end
    free_below = free_below << 1;
    free_index = encode(free & ~free_below);
  end

  // ---------------------------------------------------------------------------
  // Decide
  // ---------------------------------------------------------------------------
  logic                [ WayCountW-1:0] way_count;
  logic                                 capped;
  logic                                 inserted;
  logic                                 refused;
  logic                                 cleared;
  bgw_el_cause_e                        cause;
  bgw_el_cand_result_e                  cand_result;
  bgw_el_cmd_result_e                   cmd_result;
  logic                [RetireIdxW-1:0] result_index;

  always_comb begin
    way_count = '0;
    for (int w = 0; w < NumWays; w++) begin
      way_count = way_count + WayCountW'(set_ways_q[w]);
    end
    capped = way_count >= WayCountW'(way_cap_i);
  end

  // Check order: present, full, way cap
  always_comb begin
    inserted     = 1'b0;
    refused      = 1'b0;
    cleared      = 1'b0;
    cause        = CauseNone;
    cand_result  = CandInserted;
    cmd_result   = CmdOk;
    result_index = '0;
    if (decide_q.remove) begin
      if (found_q) begin
        cleared      = 1'b1;
        result_index = found_index_q;
      end else begin
        cmd_result = CmdNotFound;
      end
    end else if (found_q) begin
      cand_result  = CandDuplicate;
      cmd_result   = CmdPresent;
      result_index = found_index_q;
    end else if (full_q) begin
      refused     = 1'b1;
      cause       = CauseFull;
      cand_result = CandRefused;
      cmd_result  = CmdFull;
    end else if (capped) begin
      refused     = 1'b1;
      cause       = CauseWayCap;
      cand_result = CandRefused;
      cmd_result  = CmdWayCap;
    end else begin
      inserted     = 1'b1;
      result_index = free_index_q;
    end
  end

  assign cand_done_o   = decide_q.valid && decide_q.cand;
  assign cand_result_o = cand_result;
  assign cmd_done_o    = decide_q.valid && !decide_q.cand;
  assign cmd_result_o  = cmd_result;
  assign cmd_index_o   = result_index;
  assign unpark_o      = decide_q.valid && cleared;
  assign refused_o     = decide_q.valid && refused;

  // ---------------------------------------------------------------------------
  // Stage registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge por_ni) begin
    if (!por_ni) begin
      compare_q     <= '0;
      reduce_q      <= '0;
      decide_q      <= '0;
      set_hit_q     <= '0;
      line_hit_q    <= '0;
      found_q       <= 1'b0;
      found_index_q <= '0;
      set_ways_q    <= '0;
      full_q        <= 1'b0;
      free_index_q  <= '0;
    end else begin
      compare_q     <= taken;
      reduce_q      <= compare_q;
      decide_q      <= reduce_q;
      set_hit_q     <= set_hit;
      line_hit_q    <= line_hit;
      found_q       <= found;
      found_index_q <= found_index;
      set_ways_q    <= set_ways;
      full_q        <= full;
      free_index_q  <= free_index;
    end
  end

  // ---------------------------------------------------------------------------
  // Request machine
  // ---------------------------------------------------------------------------
  logic                  push;
  logic                  remove;
  logic                  expire;
  logic [NumEntries-1:0] owed;

  assign push   = decide_q.valid && inserted && decide_q.owed;
  assign remove = decide_q.valid && cleared;

  bgw_el_retire_req #(
      .NumEntries(NumEntries)
  ) u_req (
      .clk_i           (clk_i),
      .por_ni          (por_ni),
      .warm_ni         (warm_ni),
      .timeout_i       (timeout_i),
      .lines_i         (entry_line),
      .push_i          (push),
      .push_index_i    (free_index_q),
      .remove_i        (remove),
      .remove_index_i  (found_index_q),
      .retire_req_o    (retire_req_o),
      .retire_set_o    (retire_set_o),
      .retire_way_o    (retire_way_o),
      .retire_tag_o    (retire_tag_o),
      .retire_ack_i    (retire_ack_i),
      .retire_ack_tag_i(retire_ack_tag_i),
      .expire_o        (expire),
      .stale_ack_o     (stale_ack_o),
      .stale_count_o   (stale_count_o),
      .owed_o          (owed)
  );

  assign timeout_o = expire;

  // ---------------------------------------------------------------------------
  // Table update
  // ---------------------------------------------------------------------------
  always_comb begin
    table_d = table_q;
    for (int i = 0; i < NumEntries; i++) begin
      if (decide_q.valid && inserted && (free_index_q == RetireIdxW'(i))) begin
        table_d[i].valid   = 1'b1;
        table_d[i].line    = decide_q.line;
        table_d[i].reason  = decide_q.reason;
        table_d[i].unacked = 1'b0;
      end
      if (remove && (found_index_q == RetireIdxW'(i))) begin
        table_d[i] = '0;
      end
      if (expire && (retire_tag_o == RetireIdxW'(i))) begin
        table_d[i].unacked = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge por_ni) begin
    if (!por_ni) begin
      table_q <= '0;
    end else begin
      table_q <= table_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  // The log takes one event a cycle from this unit. When a withdrawal falls
  // on a result edge, the TIMEOUT event is held and presented one cycle late,
  // which is free because results are four edges and withdrawals two edges
  // apart at the least.
  logic          result_event;
  bgw_el_event_t insert_event;
  bgw_el_event_t timeout_event;
  logic          held_valid_q;
  bgw_el_event_t held_event_q;
  logic          event_valid_q;
  bgw_el_event_t event_q;

  assign result_event = decide_q.valid && (inserted || refused);

  always_comb begin
    if (inserted) begin
      insert_event = line_event(EvRetire, decide_q.reason, CauseNone, free_index_q, decide_q.line);
    end else begin
      insert_event = line_event(EvRefused, decide_q.reason, cause, '0, decide_q.line);
    end
    timeout_event = line_event(EvTimeout, ReasonThreshold, CauseNone, retire_tag_o,
                               '{set: retire_set_o, way: retire_way_o});
  end

  always_ff @(posedge clk_i or negedge por_ni) begin
    if (!por_ni) begin
      event_valid_q <= 1'b0;
      event_q       <= '0;
      held_valid_q  <= 1'b0;
      held_event_q  <= '0;
    end else begin
      event_valid_q <= result_event || expire || held_valid_q;
      held_valid_q  <= result_event && expire;
      held_event_q  <= timeout_event;
      if (result_event) begin
        event_q <= insert_event;
      end else if (expire) begin
        event_q <= timeout_event;
      end else if (held_valid_q) begin
        event_q <= held_event_q;
      end
    end
  end

  assign event_valid_o = event_valid_q;
  assign event_o       = event_q;

  // ---------------------------------------------------------------------------
  // Lookup
  // ---------------------------------------------------------------------------
  logic [   SetW-1:0] lookup_set_q;
  logic [NumWays-1:0] lookup_mask;
  logic [NumWays-1:0] lookup_mask_q;

  always_comb begin
    lookup_mask = '0;
    for (int i = 0; i < NumEntries; i++) begin
      if (entry_valid[i] && (entry_line[i].set == lookup_set_q)) begin
        lookup_mask = lookup_mask | (NumWays'(1) << entry_line[i].way);
      end
    end
  end

  always_ff @(posedge clk_i or negedge por_ni) begin
    if (!por_ni) begin
      lookup_set_q  <= '0;
      lookup_mask_q <= '0;
    end else begin
      lookup_set_q  <= lookup_set_i;
      lookup_mask_q <= lookup_mask;
    end
  end

  assign lookup_mask_o = lookup_mask_q;

  // ---------------------------------------------------------------------------
  // Table window
  // ---------------------------------------------------------------------------
  always_comb begin
    table_entry_o       = '0;
    table_owed_o        = 1'b0;
    table_outstanding_o = 1'b0;
    for (int i = 0; i < NumEntries; i++) begin
      if (table_index_i == RetireIdxW'(i)) begin
        table_entry_o       = table_q[i];
        table_owed_o        = owed[i];
        table_outstanding_o = retire_req_o && (retire_tag_o == table_index_i);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  function automatic logic lines_unique(input bgw_el_table_entry_t [NumEntries-1:0] entries);
    logic unique_lines = 1'b1;
    for (int i = 0; i < NumEntries; i++) begin
      for (int j = i + 1; j < NumEntries; j++) begin
        if (entries[i].valid && entries[j].valid && (entries[i].line == entries[j].line)) begin
          unique_lines = 1'b0;
        end
      end
    end
    return unique_lines;
  endfunction

  function automatic int unsigned ways_held(input bgw_el_table_entry_t [NumEntries-1:0] entries,
                                            input logic [SetW-1:0] set);
    int unsigned total = 0;
    for (int i = 0; i < NumEntries; i++) begin
      if (entries[i].valid && (entries[i].line.set == set)) begin
        total++;
      end
    end
    return total;
  endfunction

  function automatic logic [NumWays-1:0] ways_retired(
      input bgw_el_table_entry_t [NumEntries-1:0] entries, input logic [SetW-1:0] set);
    logic [NumWays-1:0] ways = '0;
    for (int i = 0; i < NumEntries; i++) begin
      if (entries[i].valid && (entries[i].line.set == set)) begin
        ways[entries[i].line.way] = 1'b1;
      end
    end
    return ways;
  endfunction

  logic [NumEntries-1:0] outstanding;

  always_comb begin
    for (int i = 0; i < NumEntries; i++) begin
      outstanding[i] = retire_req_o && (retire_tag_o == RetireIdxW'(i));
    end
  end

  `BGW_ASSERT(a_lines_unique, lines_unique(table_q), clk_i, por_ni)
  `BGW_ASSERT(a_way_cap_kept, decide_q.valid && inserted |=> ways_held(
                              table_q, $past(decide_q.line.set)) <= int'($past(way_cap_i)), clk_i,
              por_ni)
  `BGW_ASSERT(a_owed_valid, (owed & ~entry_valid) == '0, clk_i, warm_ni)
  `BGW_ASSERT(a_outstanding_valid, (outstanding & ~(entry_valid & owed)) == '0, clk_i, warm_ni)
  `BGW_ASSERT(a_served_once, $fell(retire_req_o) |-> (owed & $past(outstanding)) == '0, clk_i,
              warm_ni)
  `BGW_ASSERT(a_one_command, $onehot0({compare_q.valid, reduce_q.valid, decide_q.valid}), clk_i,
              por_ni)
  `BGW_ASSERT(a_cand_latency, cand_valid_i && cand_ready_o |-> ##3 cand_done_o, clk_i, por_ni)
  `BGW_ASSERT(a_cmd_latency, cmd_take_o |-> ##3 cmd_done_o, clk_i, por_ni)
  `BGW_ASSERT(a_lookup_table, lookup_mask_o == $past(ways_retired(table_q, $past(lookup_set_i))),
              clk_i, por_ni)
  `BGW_ASSERT_KNOWN(a_mask_known, lookup_mask_o, clk_i, por_ni)
  `BGW_ASSERT_KNOWN(a_event_known, event_valid_o, clk_i, por_ni)
  `BGW_COVER(c_refused_cap, refused_o && (cause == CauseWayCap), clk_i, por_ni)
  `BGW_COVER(c_refused_full, refused_o && (cause == CauseFull), clk_i, por_ni)
  `BGW_COVER(c_event_held, held_valid_q, clk_i, por_ni)
`endif

endmodule
