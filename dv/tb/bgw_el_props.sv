// =============================================================================
// bgw_el_props.sv
// Error logger invariants bound into the top
// =============================================================================

module bgw_el_props
  import bgw_el_pkg::*;
#(
    parameter int unsigned CounterW   = bgw_el_pkg::CounterW,
    parameter int unsigned TrackSize  = NumTrack,
    parameter int unsigned TableSize  = NumRetire
) (
    input logic clk_i,
    input logic por_ni,
    input logic warm_ni,

    // Ports
    input logic                  data_err_valid_i,
    input logic                  data_en_i,
    input logic                  data_in_valid_i,
    input logic                  data_item_valid_i,
    input bgw_el_item_t          data_item_i,
    input logic                  data_take_i,
    input logic [           6:0] data_held_i,
    input bgw_el_port_counters_t data_counters_i,
    input logic                  tag_err_valid_i,
    input logic                  tag_en_i,
    input logic                  tag_in_valid_i,
    input logic                  tag_item_valid_i,
    input bgw_el_item_t          tag_item_i,
    input logic                  tag_take_i,
    input logic [           6:0] tag_held_i,
    input bgw_el_port_counters_t tag_counters_i,

    // Tracker
    input bgw_el_track_entry_t [TrackSize-1:0]                        track_entries_i,
    input logic                [TrackSize-1:0][$clog2(TrackSize)-1:0] track_queue_i,
    input logic                [$clog2(TrackSize)-1:0]                track_head_i,
    input logic                [$clog2(TrackSize+1)-1:0]              track_count_i,
    input logic                                                       track_busy_i,
    input logic                [$clog2(TrackSize)-1:0]                track_busy_entry_i,
    input logic                                                       cand_valid_i,
    input bgw_el_cand_t                                               cand_i,
    input logic                                                       cand_ready_i,
    input logic                                                       cand_done_i,

    // Retire unit
    input bgw_el_table_entry_t [TableSize-1:0] table_i,
    input logic                [TableSize-1:0] owed_i,
    input logic                [    CapW-1:0]  way_cap_i,
    input logic                                retire_req_i,
    input logic                [    SetW-1:0]  retire_set_i,
    input logic                [    WayW-1:0]  retire_way_i,
    input logic                [RetireIdxW-1:0] retire_tag_i,
    input logic                [    SetW-1:0]  lookup_set_i,
    input logic                [ NumWays-1:0]  lookup_mask_i
);

  localparam int unsigned SumW       = CounterW + 8;
  localparam int unsigned TrackIdxW2 = $clog2(TrackSize);

  typedef logic [SumW-1:0] sum_t;
  typedef logic [NumWays-1:0] ways_t;

  // ---------------------------------------------------------------------------
  // Port conservation
  // ---------------------------------------------------------------------------
  logic data_offered_q;
  logic tag_offered_q;
  sum_t data_accepted_q;
  sum_t tag_accepted_q;
  sum_t data_delivered_q;
  sum_t tag_delivered_q;

  always_ff @(posedge clk_i or negedge por_ni) begin
    if (!por_ni) begin
      data_offered_q   <= 1'b0;
      tag_offered_q    <= 1'b0;
      data_accepted_q  <= '0;
      tag_accepted_q   <= '0;
      data_delivered_q <= '0;
      tag_delivered_q  <= '0;
    end else begin
      data_offered_q   <= data_err_valid_i && data_en_i && warm_ni;
      tag_offered_q    <= tag_err_valid_i && tag_en_i && warm_ni;
      data_accepted_q  <= data_accepted_q + sum_t'(data_offered_q && warm_ni);
      tag_accepted_q   <= tag_accepted_q + sum_t'(tag_offered_q && warm_ni);
      data_delivered_q <= data_delivered_q + (data_take_i ? sum_t'(data_item_i.repeat_count) : '0);
      tag_delivered_q  <= tag_delivered_q + (tag_take_i ? sum_t'(tag_item_i.repeat_count) : '0);
    end
  end

  function automatic logic any_saturated(input bgw_el_port_counters_t counters);
    return counters.correctable.saturated || counters.uncorrectable.saturated ||
           counters.merged.saturated || counters.processed.saturated || counters.lost.saturated;
  endfunction

  function automatic sum_t counted(input bgw_el_port_counters_t counters);
    return sum_t'(counters.correctable.value) + sum_t'(counters.uncorrectable.value);
  endfunction

  function automatic sum_t taken(input bgw_el_port_counters_t counters);
    return sum_t'(counters.merged.value) + sum_t'(counters.processed.value);
  endfunction

  function automatic sum_t resolved(input bgw_el_port_counters_t counters);
    return taken(counters) + sum_t'(counters.lost.value);
  endfunction

  logic data_sat;
  logic tag_sat;

  assign data_sat = any_saturated(data_counters_i);
  assign tag_sat  = any_saturated(tag_counters_i);

  a_data_counted :
  assert property (@(posedge clk_i) disable iff (!por_ni || data_sat)
                   counted(data_counters_i) == data_accepted_q)
  else $error("%m: assertion %s failed", "a_data_counted");
  a_data_taken :
  assert property (@(posedge clk_i) disable iff (!por_ni || data_sat)
                   taken(data_counters_i) == data_delivered_q)
  else $error("%m: assertion %s failed", "a_data_taken");
  a_data_in_flight :
  assert property (@(posedge clk_i) disable iff (!por_ni || data_sat)
                   resolved(data_counters_i) + sum_t'(data_held_i) == data_accepted_q)
  else $error("%m: assertion %s failed", "a_data_in_flight");
  a_data_conserved :
  assert property (@(posedge clk_i) disable iff (!por_ni || data_sat)
                   !data_in_valid_i && !data_item_valid_i |->
                     resolved(data_counters_i) == data_accepted_q)
  else $error("%m: assertion %s failed", "a_data_conserved");

  a_tag_counted :
  assert property (@(posedge clk_i) disable iff (!por_ni || tag_sat)
                   counted(tag_counters_i) == tag_accepted_q)
  else $error("%m: assertion %s failed", "a_tag_counted");
  a_tag_taken :
  assert property (@(posedge clk_i) disable iff (!por_ni || tag_sat)
                   taken(tag_counters_i) == tag_delivered_q)
  else $error("%m: assertion %s failed", "a_tag_taken");
  a_tag_in_flight :
  assert property (@(posedge clk_i) disable iff (!por_ni || tag_sat)
                   resolved(tag_counters_i) + sum_t'(tag_held_i) == tag_accepted_q)
  else $error("%m: assertion %s failed", "a_tag_in_flight");
  a_tag_conserved :
  assert property (@(posedge clk_i) disable iff (!por_ni || tag_sat)
                   !tag_in_valid_i && !tag_item_valid_i |->
                     resolved(tag_counters_i) == tag_accepted_q)
  else $error("%m: assertion %s failed", "a_tag_conserved");

  // ---------------------------------------------------------------------------
  // Tracker
  // ---------------------------------------------------------------------------
  logic [TrackSize-1:0] pending;
  logic [TrackSize-1:0] held;
  logic [TrackSize-1:0] held_twice;
  logic                 track_repeated;
  logic [TrackIdxW2-1:0] slot;

  always_comb begin
    held           = '0;
    held_twice     = '0;
    track_repeated = 1'b0;
    for (int i = 0; i < TrackSize; i++) begin
      pending[i] = track_entries_i[i].state == TrackPending;
      for (int j = i + 1; j < TrackSize; j++) begin
        if ((track_entries_i[i].state != TrackFree) && (track_entries_i[j].state != TrackFree) &&
            (track_entries_i[i].set == track_entries_i[j].set) &&
            (track_entries_i[i].way == track_entries_i[j].way)) begin
          track_repeated = 1'b1;
        end
      end
    end

    // Waiting candidates, the offer and the one in the insert stage
    for (int k = 0; k < TrackSize; k++) begin
      slot = TrackIdxW2'((int'(track_head_i) + k) % TrackSize);
      if (k < int'(track_count_i)) begin
        held_twice = held_twice | (held & (TrackSize'(1) << track_queue_i[slot]));
        held       = held | (TrackSize'(1) << track_queue_i[slot]);
      end
    end
    if (cand_valid_i) begin
      held_twice = held_twice | (held & (TrackSize'(1) << cand_i.entry));
      held       = held | (TrackSize'(1) << cand_i.entry);
    end
    if (track_busy_i) begin
      held_twice = held_twice | (held & (TrackSize'(1) << track_busy_entry_i));
      held       = held | (TrackSize'(1) << track_busy_entry_i);
    end
  end

  a_track_unique :
  assert property (@(posedge clk_i) disable iff (!por_ni) !track_repeated)
  else $error("%m: assertion %s failed", "a_track_unique");
  a_track_pending :
  assert property (@(posedge clk_i) disable iff (!por_ni) (held == pending) && (held_twice == '0))
  else $error("%m: assertion %s failed", "a_track_pending");
  a_track_offer :
  assert property (@(posedge clk_i) disable iff (!por_ni)
                   cand_valid_i |->
                     track_entries_i[cand_i.entry].state == TrackPending &&
                     track_entries_i[cand_i.entry].set == cand_i.line.set &&
                     track_entries_i[cand_i.entry].way == cand_i.line.way)
  else $error("%m: assertion %s failed", "a_track_offer");
  a_track_idle :
  assert property (@(posedge clk_i) disable iff (!por_ni)
                   !cand_valid_i && !track_busy_i |-> pending == '0)
  else $error("%m: assertion %s failed", "a_track_idle");
  a_cand_held :
  assert property (@(posedge clk_i) disable iff (!por_ni)
                   cand_valid_i && !cand_ready_i |=> cand_valid_i && $stable(cand_i))
  else $error("%m: assertion %s failed", "a_cand_held");
  a_cand_done :
  assert property (@(posedge clk_i) disable iff (!por_ni)
                   cand_valid_i && cand_ready_i |=> !cand_ready_i [*3] ##0 cand_done_i)
  else $error("%m: assertion %s failed", "a_cand_done");
  a_cand_done_once :
  assert property (@(posedge clk_i) disable iff (!por_ni)
                   cand_done_i |-> $past(cand_valid_i && cand_ready_i, 3))
  else $error("%m: assertion %s failed", "a_cand_done_once");

  // ---------------------------------------------------------------------------
  // Retired-line table
  // ---------------------------------------------------------------------------
  function automatic ways_t ways_of(input bgw_el_table_entry_t [TableSize-1:0] table_now,
                                    input logic [SetW-1:0] set);
    ways_t ways = '0;
    for (int i = 0; i < TableSize; i++) begin
      if (table_now[i].valid && (table_now[i].line.set == set)) begin
        ways[table_now[i].line.way] = 1'b1;
      end
    end
    return ways;
  endfunction

  function automatic int unsigned lines_in_set(
      input bgw_el_table_entry_t [TableSize-1:0] table_now, input logic [SetW-1:0] set);
    int unsigned total = 0;
    for (int i = 0; i < TableSize; i++) begin
      if (table_now[i].valid && (table_now[i].line.set == set)) begin
        total++;
      end
    end
    return total;
  endfunction

  bgw_el_table_entry_t [TableSize-1:0] table_q;
  logic                [     CapW-1:0] way_cap_q;
  logic                                table_repeated;
  logic                                cap_exceeded;
  logic                                written;

  always_ff @(posedge clk_i) begin
    table_q   <= table_i;
    way_cap_q <= way_cap_i;
  end

  always_comb begin
    table_repeated = 1'b0;
    cap_exceeded   = 1'b0;
    for (int i = 0; i < TableSize; i++) begin
      for (int j = i + 1; j < TableSize; j++) begin
        if (table_i[i].valid && table_i[j].valid && (table_i[i].line == table_i[j].line)) begin
          table_repeated = 1'b1;
        end
      end
      written = table_i[i].valid && (!table_q[i].valid || (table_q[i].line != table_i[i].line));
      if (written && (lines_in_set(table_i, table_i[i].line.set) > int'(way_cap_q))) begin
        cap_exceeded = 1'b1;
      end
    end
  end

  property p_lookup;
    logic [SetW-1:0] set;
    ways_t ways;
    (1, set = lookup_set_i) ##1 (1, ways = ways_of(table_i, set)) ##1 lookup_mask_i == ways;
  endproperty

  a_table_unique :
  assert property (@(posedge clk_i) disable iff (!por_ni) !table_repeated)
  else $error("%m: assertion %s failed", "a_table_unique");
  a_way_cap :
  assert property (@(posedge clk_i) disable iff (!por_ni) !cap_exceeded)
  else $error("%m: assertion %s failed", "a_way_cap");
  a_lookup :
  assert property (@(posedge clk_i) disable iff (!por_ni) p_lookup)
  else $error("%m: assertion %s failed", "a_lookup");

  // ---------------------------------------------------------------------------
  // Eviction request
  // ---------------------------------------------------------------------------
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!por_ni)
                   retire_req_i |=> !retire_req_i || $stable({retire_set_i, retire_way_i,
                                                               retire_tag_i}))
  else $error("%m: assertion %s failed", "a_req_stable");
  a_req_target :
  assert property (@(posedge clk_i) disable iff (!por_ni)
                   retire_req_i |-> int'(retire_tag_i) < TableSize &&
                     table_i[retire_tag_i].valid && owed_i[retire_tag_i] &&
                     table_i[retire_tag_i].line.set == retire_set_i &&
                     table_i[retire_tag_i].line.way == retire_way_i)
  else $error("%m: assertion %s failed", "a_req_target");
  a_req_served :
  assert property (@(posedge clk_i) disable iff (!por_ni)
                   $fell(retire_req_i) |-> !owed_i[$past(retire_tag_i)])
  else $error("%m: assertion %s failed", "a_req_served");

endmodule

bind bgw_errlog_top bgw_el_props #(
    .CounterW(CounterW)
) u_el_props (
    .clk_i             (clk_i),
    .por_ni            (por_n),
    .warm_ni           (warm_n),
    .data_err_valid_i  (data_err_valid_i),
    .data_en_i         (data_en),
    .data_in_valid_i   (data_in_valid),
    .data_item_valid_i (data_item_valid),
    .data_item_i       (data_item),
    .data_take_i       (data_item_take),
    .data_held_i       (u_data_ingress.held_q),
    .data_counters_i   (data_counters),
    .tag_err_valid_i   (tag_err_valid_i),
    .tag_en_i          (tag_en),
    .tag_in_valid_i    (tag_in_valid),
    .tag_item_valid_i  (tag_item_valid),
    .tag_item_i        (tag_item),
    .tag_take_i        (tag_item_take),
    .tag_held_i        (u_tag_ingress.held_q),
    .tag_counters_i    (tag_counters),
    .track_entries_i   (u_track.entry_q),
    .track_queue_i     (u_track.queue_entry_q),
    .track_head_i      (u_track.queue_head_q),
    .track_count_i     (u_track.queue_count_q),
    .track_busy_i      (u_track.busy_q),
    .track_busy_entry_i(u_track.busy_entry_q),
    .cand_valid_i      (cand_valid),
    .cand_i            (cand),
    .cand_ready_i      (cand_ready),
    .cand_done_i       (cand_done),
    .table_i           (u_retire.table_q),
    .owed_i            (u_retire.u_req.owed_q),
    .way_cap_i         (way_cap),
    .retire_req_i      (retire_req_o),
    .retire_set_i      (retire_set_o),
    .retire_way_i      (retire_way_o),
    .retire_tag_i      (retire_tag_o),
    .lookup_set_i      (lookup_set_i),
    .lookup_mask_i     (lookup_mask_o)
);
