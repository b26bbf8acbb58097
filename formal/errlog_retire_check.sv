// =============================================================================
// errlog_retire_check.sv
// Retired-line table, lookup and eviction request
// =============================================================================

module errlog_retire_check
  import bgw_el_pkg::*;
#(
    parameter int unsigned NumEntries = 4
) (
    input logic clk_i,
    input logic por_ni,
    input logic rst_ni,

    // Configuration
    input logic [    CapW-1:0] way_cap_i,
    input logic [TimeoutW-1:0] timeout_i,

    // Candidates and commands, four sets and four ways
    input logic                 cand_valid_i,
    input logic           [1:0] cand_set_i,
    input logic           [1:0] cand_way_i,
    input bgw_el_reason_e       cand_reason_i,
    input logic                 cmd_valid_i,
    input bgw_el_op_e           cmd_op_i,
    input logic           [1:0] cmd_set_i,
    input logic           [1:0] cmd_way_i,

    // Slice
    input logic                  retire_ack_i,
    input logic [RetireIdxW-1:0] retire_ack_tag_i,
    input logic [      SetW-1:0] lookup_set_i
);

  typedef logic [NumWays-1:0] ways_t;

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
  // Design under proof
  // ---------------------------------------------------------------------------
  bgw_el_cand_t                          cand;
  bgw_el_cmd_t                           cmd;
  logic                                  cand_ready;
  logic                                  cand_done;
  bgw_el_cand_result_e                   cand_result;
  logic                                  cmd_take;
  logic                                  cmd_done;
  bgw_el_cmd_result_e                    cmd_result;
  logic                [ RetireIdxW-1:0] cmd_index;
  logic                                  unpark;
  logic                                  event_valid;
  bgw_el_event_t                         event_info;
  logic                                  refused;
  logic                                  timed_out;
  logic                                  stale_ack;
  logic                [SmallCountW-1:0] stale_count;
  logic                                  retire_req;
  logic                [       SetW-1:0] retire_set;
  logic                [       WayW-1:0] retire_way;
  logic                [ RetireIdxW-1:0] retire_tag;
  ways_t                                 lookup_mask;
  bgw_el_table_entry_t                   table_entry;
  logic                                  table_owed;
  logic                                  table_outstanding;

  always_comb begin
    cand          = '0;
    cand.line.set = SetW'(cand_set_i);
    cand.line.way = WayW'(cand_way_i);
    cand.reason   = cand_reason_i;
    cmd           = '0;
    cmd.op        = cmd_op_i;
    cmd.line.set  = SetW'(cmd_set_i);
    cmd.line.way  = WayW'(cmd_way_i);
  end

  bgw_el_retire #(
      .NumEntries(NumEntries)
  ) u_retire (
      .clk_i              (clk_i),
      .por_ni             (por_ni),
      .warm_ni            (warm_n),
      .way_cap_i          (way_cap_i),
      .timeout_i          (timeout_i),
      .cand_valid_i       (cand_valid_i),
      .cand_i             (cand),
      .cand_ready_o       (cand_ready),
      .cand_done_o        (cand_done),
      .cand_result_o      (cand_result),
      .cmd_valid_i        (cmd_valid_i),
      .cmd_i              (cmd),
      .cmd_take_o         (cmd_take),
      .cmd_done_o         (cmd_done),
      .cmd_result_o       (cmd_result),
      .cmd_index_o        (cmd_index),
      .unpark_o           (unpark),
      .event_valid_o      (event_valid),
      .event_o            (event_info),
      .refused_o          (refused),
      .timeout_o          (timed_out),
      .stale_ack_o        (stale_ack),
      .stale_count_o      (stale_count),
      .retire_req_o       (retire_req),
      .retire_set_o       (retire_set),
      .retire_way_o       (retire_way),
      .retire_tag_o       (retire_tag),
      .retire_ack_i       (retire_ack_i),
      .retire_ack_tag_i   (retire_ack_tag_i),
      .lookup_set_i       (lookup_set_i),
      .lookup_mask_o      (lookup_mask),
      .table_index_i      ('0),
      .table_entry_o      (table_entry),
      .table_owed_o       (table_owed),
      .table_outstanding_o(table_outstanding)
  );

  // ---------------------------------------------------------------------------
  // Table views
  // ---------------------------------------------------------------------------
  bgw_el_table_entry_t [NumEntries-1:0] entries;
  logic                [NumEntries-1:0] owed;

  assign entries = u_retire.table_q;
  assign owed    = u_retire.u_req.owed_q;

  function automatic ways_t ways_of(input bgw_el_table_entry_t [NumEntries-1:0] table_now,
                                    input logic [SetW-1:0] set);
    ways_t ways = '0;
    for (int i = 0; i < NumEntries; i++) begin
      if (table_now[i].valid && (table_now[i].line.set == set)) begin
        ways[table_now[i].line.way] = 1'b1;
      end
    end
    return ways;
  endfunction

  function automatic int unsigned lines_in_set(
      input bgw_el_table_entry_t [NumEntries-1:0] table_now, input logic [SetW-1:0] set);
    int unsigned total = 0;
    for (int i = 0; i < NumEntries; i++) begin
      if (table_now[i].valid && (table_now[i].line.set == set)) begin
        total++;
      end
    end
    return total;
  endfunction

  // ---------------------------------------------------------------------------
  // History
  // ---------------------------------------------------------------------------
  bgw_el_table_entry_t [NumEntries-1:0] entries_q;
  logic                [      CapW-1:0] way_cap_q;
  logic                [      SetW-1:0] lookup_set_q;
  ways_t                                expected_mask_q;
  logic                                 settled_q;
  logic                                 retire_req_q;
  logic                [      SetW-1:0] retire_set_q;
  logic                [      WayW-1:0] retire_way_q;
  logic                [RetireIdxW-1:0] retire_tag_q;
  logic                [           2:0] cand_stage_q;
  logic                [           2:0] cmd_stage_q;

  always_ff @(posedge clk_i) begin
    entries_q       <= entries;
    way_cap_q       <= way_cap_i;
    lookup_set_q    <= lookup_set_i;
    expected_mask_q <= ways_of(entries, lookup_set_q);
    settled_q       <= !init_q;
    retire_req_q    <= retire_req;
    retire_set_q    <= retire_set;
    retire_way_q    <= retire_way;
    retire_tag_q    <= retire_tag;
  end

  always_ff @(posedge clk_i or negedge por_ni) begin
    if (!por_ni) begin
      cand_stage_q <= '0;
      cmd_stage_q  <= '0;
    end else begin
      cand_stage_q <= {cand_stage_q[1:0], cand_valid_i && cand_ready};
      cmd_stage_q  <= {cmd_stage_q[1:0], cmd_take};
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  logic                  lines_repeated;
  logic                  cap_exceeded;
  logic                  written;
  logic [RetireIdxW-1:0] target;
  logic                  chk_unique;
  logic                  chk_way_cap;
  logic                  chk_lookup;
  logic                  chk_stable;
  logic                  chk_target;
  logic                  chk_served;
  logic                  chk_latency;

  always_comb begin
    lines_repeated = 1'b0;
    cap_exceeded   = 1'b0;
    for (int i = 0; i < NumEntries; i++) begin
      for (int j = i + 1; j < NumEntries; j++) begin
        if (entries[i].valid && entries[j].valid && (entries[i].line == entries[j].line)) begin
          lines_repeated = 1'b1;
        end
      end

      // An entry written at the last edge
      written = entries[i].valid && (!entries_q[i].valid || (entries_q[i].line != entries[i].line));
      if (written && (lines_in_set(entries, entries[i].line.set) > int'(way_cap_q))) begin
        cap_exceeded = 1'b1;
      end
    end
  end

  assign target = retire_tag;

  assign chk_unique = !lines_repeated;
  assign chk_way_cap = !cap_exceeded;
  assign chk_lookup = !settled_q || (lookup_mask == expected_mask_q);
  assign chk_stable  = !(retire_req && retire_req_q) ||
                       ((retire_set == retire_set_q) && (retire_way == retire_way_q) &&
                        (retire_tag == retire_tag_q));
  assign chk_target  = !retire_req ||
                       ((target < RetireIdxW'(NumEntries)) && entries[target].valid &&
                        owed[target] && (entries[target].line.set == retire_set) &&
                        (entries[target].line.way == retire_way));
  assign chk_served = !(retire_req_q && !retire_req) || !owed[retire_tag_q];
  assign chk_latency = (cand_done == cand_stage_q[2]) && (cmd_done == cmd_stage_q[2]) &&
                       (!cand_ready || ((cand_stage_q == '0) && (cmd_stage_q == '0)));

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  always_comb begin
    if (init_q) begin
      assume (!por_ni);
    end else begin
      assume (por_ni);
    end
  end

  // ---------------------------------------------------------------------------
  // Proof obligations
  // ---------------------------------------------------------------------------
  Unique_A :
  assert property (@(posedge clk_i) init_q || chk_unique);
  WayCap_A :
  assert property (@(posedge clk_i) init_q || chk_way_cap);
  Lookup_A :
  assert property (@(posedge clk_i) init_q || chk_lookup);
  Stable_A :
  assert property (@(posedge clk_i) init_q || chk_stable);
  Target_A :
  assert property (@(posedge clk_i) init_q || chk_target);
  Served_A :
  assert property (@(posedge clk_i) init_q || chk_served);
  Latency_A :
  assert property (@(posedge clk_i) init_q || chk_latency);

  // Reachability
  CapRefused_C :
  cover property (@(posedge clk_i) !init_q && refused && (event_info.cause == CauseWayCap));
  NextRequest_C :
  cover property (@(posedge clk_i) !init_q && retire_req && !retire_req_q &&
                  (u_retire.table_q[retire_tag].unacked || (u_retire.u_req.count_q > 1)));
  WarmStage_C :
  cover property (@(posedge clk_i) !init_q && !warm_n && entries[1].valid && (cand_stage_q != '0));
  LookupWays_C :
  cover property (@(posedge clk_i) !init_q && settled_q &&
                  ((lookup_mask & (lookup_mask - ways_t'(1))) != '0));

endmodule
