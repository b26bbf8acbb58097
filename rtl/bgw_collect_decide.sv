// =============================================================================
// bgw_collect_decide.sv
// Commit, placement and overflow decision for one report
// =============================================================================

`include "bgw_assert.svh"

module bgw_collect_decide
  import bgw_pkg::*;
  import bgw_collect_pkg::*;
#(
    parameter int unsigned Np = NumParents,
    parameter int unsigned Nc = NumChildren,
    parameter int unsigned CntW = 5,
    localparam int unsigned ReadCopies = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // Report
    input logic                 report_valid_i,
    input logic [ReportIos-1:0] io_valid_i,

    // Free spares of the bank
    input logic [SpareCntW-1:0] ar_i,
    input logic [SpareCntW-1:0] ac_i,

    // Lookup results, one stage old
    input logic                                row_must_i,
    input logic [ReportIos-1:0]                io_must_i,
    input logic [ReportIos-1:0]                stored_i,
    input logic [       Np-1:0]                par_row_hit_i,
    input logic [ReportIos-1:0][       Np-1:0] par_io_hit_i,
    input logic                                row_over_i,
    input logic [     CntW-1:0]                row_count_i,
    input logic [ReportIos-1:0][     CntW-1:0] io_count_i,
    input logic [       Nc-1:0]                child_on_row_i,
    input logic [ReportIos-1:0][       Nc-1:0] child_on_io_i,
    input logic                                same_row_i,
    input logic [ReportIos-1:0][ReportIos-1:0] same_io_i,
    input logic [ReportIos-1:0]                cross_row_i,
    input logic [ReportIos-1:0]                cross_io_i,

    // Outcome of the report ahead, zero unless it wrote this bank
    input logic                         prev_commit_row_i,
    input logic [ReportIos-1:0]         prev_commit_io_i,
    input logic [ReportIos-1:0]         prev_stored_i,
    input logic [ReportIos-1:0]         prev_new_parent_i,
    input logic [       Np-1:0]         prev_parent_entry_i,
    input logic [       Nc-1:0]         prev_child_touched_i,
    input logic [ReportIos-1:0][Nc-1:0] prev_child_alloc_i,

    // Current bank state
    input logic        [ReadCopies-1:0] bank_i,
    input bgw_parent_t                  parent_i     [NumBanks][Np],
    input logic        [        Nc-1:0] child_valid_i[NumBanks],

    // Decision
    output logic                 commit_row_o,
    output logic [ReportIos-1:0] commit_io_o,
    output logic [ReportIos-1:0] keep_o,
    output logic [ReportIos-1:0] new_parent_o,
    output logic                 parent_overflow_o,
    output logic                 child_overflow_o,
    output logic                 must_overflow_o,
    output logic                 overflow_o,

    // Parent updates
    output logic [Np-1:0]                parent_alloc_o,
    output logic [Np-1:0]                parent_line_only_o,
    output logic [Np-1:0]                parent_set_row_must_o,
    output logic [Np-1:0]                parent_set_io_must_o,
    output logic [Np-1:0][ReportIos-1:0] parent_io_sel_o,

    // Child updates
    output logic [       Nc-1:0]                 child_free_o,
    output logic [ReportIos-1:0][        Nc-1:0] child_alloc_o,
    output logic [       Nc-1:0]                 child_on_row_o,
    output logic [       Nc-1:0][ParentIdxW-1:0] child_parent_o
);

  localparam int unsigned ReqW = ReportIos + 2;
  localparam int unsigned RankW = $clog2(ReqW + 1);
  // Free-parent count as a thermometer wide enough for both uses
  localparam int unsigned FreeW = (Np > ReqW) ? Np : ReqW;
  localparam int unsigned RowSpan = 3 * ReportIos + 1;
  localparam int unsigned IoSpan = 3;
  localparam int unsigned ThermW = ReportIos;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // Set entries below each entry and in all, as saturating thermometers. A
  // parallel prefix keeps the depth at the log of the entry count.
  function automatic logic [Nc:0][ThermW-1:0] rank_entries(input logic [Nc-1:0] bits);
    logic [Nc-1:0][ThermW-1:0] prefix;
    logic [  Nc:0][ThermW-1:0] ranks;
    for (int e = 0; e < Nc; e++) begin
      prefix[e] = {{(ThermW - 1) {1'b0}}, bits[e]};
    end
    for (int level = 0; (1 << level) < Nc; level++) begin
      for (int e = 0; e < Nc; e++) begin
        if (((e >> level) & 1) == 1) begin
          prefix[e] = therm_add(prefix[e], prefix[((e>>level)<<level)-1]);
        end
      end
    end
    ranks[0] = '0;
    for (int e = 1; e <= Nc; e++) begin
      ranks[e] = prefix[e-1];
    end
    return ranks;
  endfunction

  function automatic logic [ReportIos:0] count_is(input logic [ReportIos-1:0] bits);
    logic [ ThermW-1:0] code;
    logic [ReportIos:0] is;
    code = '0;
    for (int pos = 0; pos < ReportIos; pos++) begin
      code = therm_add(code, {{(ThermW - 1) {1'b0}}, bits[pos]});
    end
    for (int n = 0; n <= ReportIos; n++) begin
      is[n] = ((n == 0) || code[n-1]) && ((n == ReportIos) || !code[n]);
    end
    return is;
  endfunction

  // Saturating counts as thermometer codes, bit n set for a count above n
  function automatic logic [ThermW-1:0] therm_add(input logic [ThermW-1:0] a,
                                                  input logic [ThermW-1:0] b);
    logic [ThermW-1:0] sum;
    for (int n = 0; n < ThermW; n++) begin
      sum[n] = a[n] | b[n];
      for (int i = 0; i < n; i++) begin
        sum[n] = sum[n] | (a[i] & b[n-1-i]);
      end
    end
    return sum;
  endfunction

  function automatic logic [ReqW-1:0] line_inc(input logic [ReqW-1:0] code, input logic bit_in);
    logic [ReqW-1:0] sum;
    sum[0] = code[0] | bit_in;
    for (int n = 1; n < ReqW; n++) begin
      sum[n] = code[n] | (code[n-1] & bit_in);
    end
    return sum;
  endfunction

  function automatic logic [Np-1:0] entry_inc(input logic [Np-1:0] code, input logic bit_in);
    logic [Np-1:0] sum;
    sum[0] = code[0] | bit_in;
    for (int n = 1; n < Np; n++) begin
      sum[n] = code[n] | (code[n-1] & bit_in);
    end
    return sum;
  endfunction

  function automatic logic line_equal(input logic [ReqW-1:0] code, input int unsigned value);
    return ((value == 0) || code[value-1]) && !code[value];
  endfunction

  function automatic logic therm_above(input logic [ThermW-1:0] code,
                                       input logic [RankW-1:0] value);
    logic above;
    above = 1'b0;
    for (int n = 0; n < ThermW; n++) begin
      if (value == RankW'(n)) begin
        above = code[n];
      end
    end
    return above;
  endfunction

  function automatic logic therm_equal(input logic [ThermW-1:0] code,
                                       input logic [RankW-1:0] value);
    logic equal;
    equal = 1'b0;
    for (int n = 0; n < ThermW; n++) begin
      if (value == RankW'(n)) begin
        equal = ((n == 0) || code[n-1]) && !code[n];
      end
    end
    return equal;
  endfunction

  function automatic logic [ParentIdxW-1:0] onehot_index(input logic [Np-1:0] onehot);
    logic [ParentIdxW-1:0] index;
    index = '0;
    for (int entry = 0; entry < Np; entry++) begin
      if (onehot[entry]) begin
        index = index | ParentIdxW'(entry);
      end
    end
    return index;
  endfunction

  // ---------------------------------------------------------------------------
  // Bank summaries
  // ---------------------------------------------------------------------------
  // Free entries and committed lines are counted in both banks, and the open
  // bank is selected after the counts, to keep its select off the long paths.
  logic [       Nc-1:0]                            child_valid;
  logic [       Np-1:0]                            parent_free;
  logic [       Np-1:0][     ReqW-1:0]             free_rank;
  logic [     ReqW-1:0]                            free_enough;
  logic                                            rows_full;
  logic [ReportIos-1:0]                            ios_full;
  logic [       Nc-1:0][   ThermW-1:0]             empty_rank;
  logic [   ThermW-1:0]                            empty_total;

  logic [ NumBanks-1:0][       Np-1:0]             bank_parent_free;
  logic [ NumBanks-1:0][       Np-1:0][  ReqW-1:0] bank_free_rank;
  logic [ NumBanks-1:0][     ReqW-1:0]             bank_free_enough;
  logic [ NumBanks-1:0]                            bank_rows_full;
  logic [ NumBanks-1:0][ReportIos-1:0]             bank_ios_full;
  logic [ NumBanks-1:0][       Nc-1:0][ThermW-1:0] bank_empty_rank;
  logic [ NumBanks-1:0][   ThermW-1:0]             bank_empty_total;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      logic [Np-1:0] free_seen;
      logic [FreeW-1:0] free_pad;
      logic [Np-1:0] rows_seen;
      logic [Np-1:0] ios_seen;
      free_seen = '0;
      rows_seen = '0;
      ios_seen  = '0;
      for (int j = 0; j < Np; j++) begin
        bank_parent_free[b][j] = !parent_i[b][j].valid;
        free_pad = FreeW'(free_seen);
        for (int r = 0; r < ReqW; r++) begin
          bank_free_rank[b][j][r] = ((r == 0) || free_pad[r-1]) && !free_pad[r];
        end
        free_seen = entry_inc(free_seen, bank_parent_free[b][j]);
        rows_seen = entry_inc(rows_seen, parent_i[b][j].valid && parent_i[b][j].row_must);
        ios_seen  = entry_inc(ios_seen, parent_i[b][j].valid && parent_i[b][j].io_must);
      end
      free_pad            = FreeW'(free_seen);
      bank_free_enough[b] = free_pad[ReqW-1:0];

      bank_rows_full[b]   = 1'b0;
      for (int m = 0; m < 2 ** SpareCntW; m++) begin
        if (ar_i == SpareCntW'(m)) begin
          bank_rows_full[b] = (m == 0) || rows_seen[m-1];
        end
      end
      for (int n = 0; n < ReportIos; n++) begin
        bank_ios_full[b][n] = 1'b0;
        for (int m = 0; m < 2 ** SpareCntW; m++) begin
          if (ac_i == SpareCntW'(m)) begin
            bank_ios_full[b][n] = (m <= n) || ios_seen[m-n-1];
          end
        end
      end

      {bank_empty_total[b], bank_empty_rank[b]} = rank_entries(~child_valid_i[b]);
    end
  end

  // One copy of the bank select each for the child valid bits, the empty
  // ranks and the parent summaries
  assign child_valid = child_valid_i[bank_i[0]];
  assign empty_rank  = bank_empty_rank[bank_i[1]];
  assign empty_total = bank_empty_total[bank_i[1]];
  assign parent_free = bank_parent_free[bank_i[2]];
  assign free_rank   = bank_free_rank[bank_i[2]];
  assign free_enough = bank_free_enough[bank_i[2]];
  assign rows_full   = bank_rows_full[bank_i[2]];
  assign ios_full    = bank_ios_full[bank_i[2]];

  // ---------------------------------------------------------------------------
  // Forwarded view of the report's lines
  // ---------------------------------------------------------------------------
  logic                 row_must;
  logic [ReportIos-1:0] io_must;
  logic [ReportIos-1:0] in_prev;
  logic [ReportIos-1:0] fresh;

  assign row_must = row_must_i || (prev_commit_row_i && same_row_i);

  always_comb begin
    for (int k = 0; k < ReportIos; k++) begin
      io_must[k] = io_must_i[k] || (|(prev_commit_io_i & same_io_i[k]));
      in_prev[k] = same_row_i && (|same_io_i[k]);
      fresh[k]   = io_valid_i[k] && !io_must[k] && !stored_i[k] && !in_prev[k];
    end
  end

  // ---------------------------------------------------------------------------
  // Line fail counts
  // ---------------------------------------------------------------------------
  // Counts from the lookup miss the report ahead. Its stored faults are added
  // and the children that its commits freed are taken off. Every corrected
  // count is compared with the spares from the start of the cycle, and the
  // corrections, as one-hot counts, only select one of the results.
  logic                             live;
  logic                             row_commit;
  logic [ReportIos-1:0]             io_commit;
  logic [  RowSpan-1:0]             row_above;
  logic [ReportIos-1:0][IoSpan-1:0] io_above;
  logic [  ReportIos:0]             row_added;
  logic [  ReportIos:0]             row_removed;
  logic [  ReportIos:0]             row_fresh;
  logic [2*ReportIos:0]             row_gain;
  logic                             row_full;
  logic [ReportIos-1:0]             io_full;

  assign live        = report_valid_i && !row_must;
  assign row_added   = count_is(same_row_i ? prev_stored_i : '0);
  assign row_removed = count_is(prev_commit_io_i & cross_row_i);
  assign row_fresh   = count_is(fresh);

  always_comb begin
    for (int d = 0; d < RowSpan; d++) begin
      row_above[d] = CntW'(row_count_i + CntW'(d) - CntW'(ReportIos)) > CntW'(ac_i);
    end
    for (int k = 0; k < ReportIos; k++) begin
      for (int d = 0; d < IoSpan; d++) begin
        io_above[k][d] = CntW'(io_count_i[k] + CntW'(d)) > CntW'(ar_i);
      end
    end
  end

  always_comb begin
    row_gain = '0;
    for (int a = 0; a <= ReportIos; a++) begin
      for (int f = 0; f <= ReportIos; f++) begin
        row_gain[a+f] = row_gain[a+f] | (row_added[a] & row_fresh[f]);
      end
    end
    row_full = 1'b0;
    for (int g = 0; g <= 2 * ReportIos; g++) begin
      for (int r = 0; r <= ReportIos; r++) begin
        row_full = row_full | (row_gain[g] & row_removed[r] & row_above[ReportIos+g-r]);
      end
    end
    for (int k = 0; k < ReportIos; k++) begin
      logic added;
      logic removed;
      added = |(same_io_i[k] & prev_stored_i);
      removed = prev_commit_row_i && cross_io_i[k];
      io_full[k] = (added && !removed) ? io_above[k][2] :
                   (!added && removed) ? io_above[k][0] : io_above[k][1];
    end
  end

  assign row_commit = live && (row_over_i || ((|fresh) && row_full));

  always_comb begin
    for (int k = 0; k < ReportIos; k++) begin
      io_commit[k] = live && !row_over_i && fresh[k] && io_full[k];
    end
  end

  // Placement and child allocation are worked out as if the row were not
  // committed, and a row commit clears them at the end. This keeps the row
  // count off the long allocation path, and is exact because a committed row
  // stores nothing.
  logic [ReportIos-1:0] keep_open;

  assign keep_open = live ? (fresh & ~io_commit) : '0;
  assign keep_o    = row_commit ? '0 : keep_open;

  // ---------------------------------------------------------------------------
  // Placement
  // ---------------------------------------------------------------------------
  logic [       Np-1:0]         row_parent;
  logic                         has_row_parent;
  logic [ReportIos-1:0][Np-1:0] io_parent;
  logic [ReportIos-1:0]         has_io_parent;
  logic [ReportIos-1:0]         candidate;
  logic [ReportIos-1:0]         child_req;

  assign row_parent = par_row_hit_i | (same_row_i ? prev_parent_entry_i : '0);
  assign has_row_parent = |row_parent;

  always_comb begin
    for (int k = 0; k < ReportIos; k++) begin
      io_parent[k]     = par_io_hit_i[k] |
                         ((|(same_io_i[k] & prev_new_parent_i)) ? prev_parent_entry_i : '0);
      has_io_parent[k] = |io_parent[k];
      candidate[k] = keep_open[k] && !has_io_parent[k] && !has_row_parent;
    end
  end

  // Faults are placed one at a time by ascending I/O. The first one off every
  // parent line becomes the parent, so faults after it are its row children
  // even where they sit on another parent's I/O.
  logic [ReportIos-1:0] new_parent_open;
  logic [ReportIos-1:0] after_parent;
  logic [ReportIos-1:0] child_req_open;

  always_comb begin
    new_parent_open = '0;
    for (int k = ReportIos - 1; k >= 0; k--) begin
      if (candidate[k]) begin
        new_parent_open = ReportIos'(1) << k;
      end
    end
    after_parent = '0;
    for (int k = 1; k < ReportIos; k++) begin
      after_parent[k] = after_parent[k-1] || new_parent_open[k-1];
    end
  end

  assign new_parent_o   = row_commit ? '0 : new_parent_open;
  assign child_req_open = keep_open & ~new_parent_open;
  assign child_req      = row_commit ? '0 : child_req_open;

  // ---------------------------------------------------------------------------
  // Parent allocation
  // ---------------------------------------------------------------------------
  // Requests in order: the line-only row, line-only I/Os by ascending I/O,
  // then the new parent. They take the free entries from index 0 upward. The
  // request ranks are thermometer codes, the entry ranks are one-hot, and
  // both sides of every grant compare only bits.
  logic [ReqW-1:0]           parent_req;
  logic [  ReqW:0][ReqW-1:0] req_before;
  logic [  Np-1:0][ReqW-1:0] parent_grant;

  always_comb begin
    logic [ReqW-1:0] seen;
    parent_req[0] = row_commit && !has_row_parent;
    for (int k = 0; k < ReportIos; k++) begin
      parent_req[k+1] = io_commit[k] && !has_io_parent[k];
    end
    parent_req[ReqW-1] = |new_parent_o;

    seen = '0;
    for (int q = 0; q < ReqW; q++) begin
      req_before[q] = seen;
      seen          = line_inc(seen, parent_req[q]);
    end
    req_before[ReqW] = seen;
  end

  always_comb begin
    for (int j = 0; j < Np; j++) begin
      for (int q = 0; q < ReqW; q++) begin
        logic rank_match;
        rank_match = 1'b0;
        for (int r = 0; r < ReqW; r++) begin
          rank_match = rank_match | (free_rank[j][r] && line_equal(req_before[q], r));
        end
        parent_grant[j][q] = parent_free[j] && parent_req[q] && rank_match;
      end
    end
  end

  // Entry of the new parent when the row is not committed, for the parent
  // index of its row children. Only the line-only I/O requests rank before it.
  logic [Np-1:0] new_parent_open_entry;

  always_comb begin
    logic [ReqW-1:0] seen;
    seen = '0;
    for (int k = 0; k < ReportIos; k++) begin
      seen = line_inc(seen, parent_req[k+1]);
    end
    for (int j = 0; j < Np; j++) begin
      logic rank_match;
      rank_match = 1'b0;
      for (int r = 0; r < ReqW; r++) begin
        rank_match = rank_match | (free_rank[j][r] && line_equal(seen, r));
      end
      new_parent_open_entry[j] = parent_free[j] && (|new_parent_open) && rank_match;
    end
  end

  logic [Np-1:0] new_parent_onehot;

  always_comb begin
    for (int j = 0; j < Np; j++) begin
      parent_alloc_o[j]        = |parent_grant[j];
      new_parent_onehot[j]     = parent_grant[j][ReqW-1];
      parent_line_only_o[j]    = parent_alloc_o[j] && !new_parent_onehot[j];
      parent_io_sel_o[j]       = new_parent_onehot[j] ? new_parent_o : parent_grant[j][ReportIos:1];

      parent_set_row_must_o[j] = row_commit && (row_parent[j] || parent_grant[j][0]);
      parent_set_io_must_o[j]  = |parent_grant[j][ReportIos:1];
      for (int k = 0; k < ReportIos; k++) begin
        if (io_commit[k] && io_parent[k][j]) begin
          parent_set_io_must_o[j] = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Absorption
  // ---------------------------------------------------------------------------
  logic [Nc-1:0] on_row;
  logic [ReportIos-1:0][Nc-1:0] on_io;

  always_comb begin
    on_row = child_on_row_i & ~prev_child_touched_i;
    for (int i = 0; i < ReportIos; i++) begin
      if (same_row_i) begin
        on_row = on_row | prev_child_alloc_i[i];
      end
    end
  end

  always_comb begin
    child_free_o = '0;
    for (int k = 0; k < ReportIos; k++) begin
      on_io[k] = child_on_io_i[k] & ~prev_child_touched_i;
      for (int i = 0; i < ReportIos; i++) begin
        if (same_io_i[k][i]) begin
          on_io[k] = on_io[k] | prev_child_alloc_i[i];
        end
      end
      if (io_commit[k]) begin
        child_free_o = child_free_o | on_io[k];
      end
    end
    if (row_commit) begin
      child_free_o = child_free_o | on_row;
    end
  end

  // ---------------------------------------------------------------------------
  // Child allocation
  // ---------------------------------------------------------------------------
  logic [ReportIos-1:0][RankW-1:0] child_rank;
  logic [RankW-1:0] child_need;
  logic [Nc-1:0] child_free;
  logic [Nc-1:0][ThermW-1:0] child_free_rank;
  logic [ParentIdxW-1:0] row_parent_index;

  always_comb begin
    child_need = '0;
    for (int k = 0; k < ReportIos; k++) begin
      child_rank[k] = child_need;
      child_need    = child_need + RankW'(child_req_open[k]);
    end
  end

  // Children freed by this report's own I/O commits are free for its faults.
  // Only I/O commits matter, because a row commit stores nothing. The ranks
  // are split into the empty entries and the children on each I/O, counted
  // from the start of the cycle as thermometer codes, and the commits only
  // add up the parts.
  logic [ReportIos-1:0][    Nc-1:0]             child_on_commit;
  logic [ReportIos-1:0][    Nc-1:0][ThermW-1:0] freed_rank;
  logic [ReportIos-1:0][ThermW-1:0]             freed_total;
  logic [   ThermW-1:0]                         free_total;

  always_comb begin
    for (int k = 0; k < ReportIos; k++) begin
      child_on_commit[k] = on_io[k] & child_valid;
    end
    for (int k = 0; k < ReportIos; k++) begin
      {freed_total[k], freed_rank[k]} = rank_entries(child_on_commit[k]);
    end
  end


  always_comb begin
    child_free = ~child_valid;
    for (int k = 0; k < ReportIos; k++) begin
      if (io_commit[k]) begin
        child_free = child_free | child_on_commit[k];
      end
    end
    for (int e = 0; e < Nc; e++) begin
      logic [ReportIos-1:0][ThermW-1:0] part;
      for (int k = 0; k < ReportIos; k++) begin
        part[k] = io_commit[k] ? freed_rank[k][e] : '0;
      end
      child_free_rank[e] = therm_add(
          empty_rank[e], therm_add(therm_add(part[0], part[1]), therm_add(part[2], part[3])));
    end
    free_total = empty_total;
    for (int k = 0; k < ReportIos; k++) begin
      free_total = therm_add(free_total, io_commit[k] ? freed_total[k] : '0);
    end
  end

  assign row_parent_index = onehot_index(has_row_parent ? row_parent : new_parent_open_entry);

  logic [ReportIos-1:0][Nc-1:0] child_alloc_open;

  always_comb begin
    for (int e = 0; e < Nc; e++) begin
      child_on_row_o[e] = 1'b0;
      child_parent_o[e] = '0;
      for (int k = 0; k < ReportIos; k++) begin
        child_alloc_open[k][e] = child_free[e] && child_req_open[k] &&
            therm_equal(child_free_rank[e], child_rank[k]);
        child_alloc_o[k][e] = child_alloc_open[k][e] && !row_commit;
        if (child_alloc_open[k][e]) begin
          child_on_row_o[e] = has_row_parent || after_parent[k];
          child_parent_o[e] = (has_row_parent || after_parent[k]) ? row_parent_index :
              onehot_index(io_parent[k]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Overflow
  // ---------------------------------------------------------------------------
  // The steps of a report are checked in order (row commit, I/O commits by
  // ascending I/O, placements by ascending I/O) and the first that fails
  // names the overflow, so exactly one flag is raised. The committed lines
  // are counted from the start of the cycle and compared as thermometers.
  logic [ReportIos:0][ReportIos-1:0] ios_before;

  always_comb begin
    logic [ThermW-1:0] seen;
    seen = '0;
    for (int k = 0; k < ReportIos; k++) begin
      ios_before[k] = seen;
      seen          = therm_add(seen, {{(ThermW - 1) {1'b0}}, io_commit[k]});
    end
    ios_before[ReportIos] = seen;
  end

  always_comb begin
    logic found;
    found             = 1'b0;
    must_overflow_o   = 1'b0;
    parent_overflow_o = 1'b0;
    child_overflow_o  = 1'b0;

    if (row_commit && rows_full) begin
      must_overflow_o = 1'b1;
      found           = 1'b1;
    end else if (parent_req[0] && !free_enough[0]) begin
      parent_overflow_o = 1'b1;
      found             = 1'b1;
    end

    for (int k = 0; k < ReportIos; k++) begin
      if (!found && io_commit[k] && (|(ios_before[k+1] & ios_full))) begin
        must_overflow_o = 1'b1;
        found           = 1'b1;
      end else if (!found && parent_req[k+1] && (|(req_before[k+2] & ~free_enough))) begin
        parent_overflow_o = 1'b1;
        found             = 1'b1;
      end
    end

    for (int k = 0; k < ReportIos; k++) begin
      if (!found && child_req[k] && !therm_above(free_total, child_rank[k])) begin
        child_overflow_o = 1'b1;
        found            = 1'b1;
      end else if (!found && new_parent_o[k] && (|(req_before[ReqW] & ~free_enough))) begin
        parent_overflow_o = 1'b1;
        found             = 1'b1;
      end
    end
  end

  // Any failing step, as one flat OR for the write enables. The counts that
  // each step checks do not depend on the earlier steps, so this equals the
  // OR of the three flags without their priority chain.
  logic [ReportIos-1:0] io_step_fails;
  logic [ReportIos-1:0] place_step_fails;

  always_comb begin
    for (int k = 0; k < ReportIos; k++) begin
      io_step_fails[k] = (io_commit[k] && (|(ios_before[k+1] & ios_full))) ||
                         (parent_req[k+1] && (|(req_before[k+2] & ~free_enough)));
      place_step_fails[k] = !therm_above(free_total, child_rank[k]) && child_req_open[k];
    end
  end

  assign overflow_o = (row_commit && rows_full) || (parent_req[0] && !free_enough[0]) ||
                      (|io_step_fails) ||
                      (!row_commit && ((|place_step_fails) ||
                                       ((|new_parent_open) && (|(req_before[ReqW] & ~free_enough)))));

  assign commit_row_o = row_commit;
  assign commit_io_o = io_commit;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic                 overflow;
  logic [       Np-1:0] grant_single;
  logic [     ReqW-1:0] request_single;
  logic [     ReqW-1:0] request_served;
  logic [       Nc-1:0] entry_single;
  logic [ReportIos-1:0] fault_single;
  logic [ReportIos-1:0] fault_served;
  logic                 freed_apart;
  logic [       Nc-1:0] child_alloc_all;

  assign overflow = parent_overflow_o || child_overflow_o || must_overflow_o;

  always_comb begin
    for (int j = 0; j < Np; j++) begin
      grant_single[j] = $onehot0(parent_grant[j]);
    end
    for (int q = 0; q < ReqW; q++) begin
      logic [Np-1:0] column;
      for (int j = 0; j < Np; j++) begin
        column[j] = parent_grant[j][q];
      end
      request_single[q] = $onehot0(column);
      request_served[q] = (|column) == parent_req[q];
    end
    for (int e = 0; e < Nc; e++) begin
      logic [ReportIos-1:0] column;
      for (int k = 0; k < ReportIos; k++) begin
        column[k] = child_alloc_o[k][e];
      end
      entry_single[e] = $onehot0(column);
    end
    freed_apart     = 1'b1;
    child_alloc_all = '0;
    for (int k = 0; k < ReportIos; k++) begin
      child_alloc_all = child_alloc_all | child_alloc_o[k];
      fault_single[k] = $onehot0(child_alloc_o[k]);
      fault_served[k] = (|child_alloc_o[k]) == child_req[k];
      for (int i = k + 1; i < ReportIos; i++) begin
        if ((child_on_commit[k] & child_on_commit[i]) != '0) begin
          freed_apart = 1'b0;
        end
      end
    end
  end
`endif

  `BGW_ASSERT(OverflowAny, overflow_o == overflow, clk_i, rst_ni)
  `BGW_ASSERT(OneOverflow, $onehot0({parent_overflow_o, child_overflow_o, must_overflow_o}), clk_i,
              rst_ni)
  `BGW_ASSERT(ParentGrantOneHot, &grant_single, clk_i, rst_ni)
  `BGW_ASSERT(ParentRequestOneHot, &request_single, clk_i, rst_ni)
  `BGW_ASSERT(ParentAllocFree, (parent_alloc_o & ~parent_free) == '0, clk_i, rst_ni)
  `BGW_ASSERT(ParentRequestServed, (report_valid_i && !overflow) |-> (&request_served), clk_i,
              rst_ni)
  `BGW_ASSERT(ChildEntryOneHot, &entry_single, clk_i, rst_ni)
  `BGW_ASSERT(ChildFaultOneHot, &fault_single, clk_i, rst_ni)
  `BGW_ASSERT(ChildAllocFree, (child_alloc_all & child_valid & ~child_free_o) == '0, clk_i, rst_ni)
  `BGW_ASSERT(ChildFaultServed, (report_valid_i && !overflow) |-> (&fault_served), clk_i, rst_ni)
  `BGW_ASSERT(FreedLinesApart, freed_apart, clk_i, rst_ni)
  `BGW_ASSERT(KeepNotCommitted, (keep_o & io_commit) == '0, clk_i, rst_ni)
  `BGW_ASSERT(RowCommitKeepsNothing, row_commit |-> (keep_o == '0), clk_i, rst_ni)
  `BGW_ASSERT(OneNewParent, $onehot0(new_parent_o), clk_i, rst_ni)

endmodule
