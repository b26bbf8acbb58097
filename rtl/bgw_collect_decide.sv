// =============================================================================
// bgw_collect_decide.sv
// Commit, placement and overflow decision for one report
// =============================================================================

`include "bgw_assert.svh"

module bgw_collect_decide
  import bgw_pkg::*;
#(
  parameter int unsigned Np   = NumParents,
  parameter int unsigned Nc   = NumChildren,
  parameter int unsigned CntW = 5
) (
  // Report
  input  logic                                report_valid_i,
  input  logic [FailCountW-1:0]               count_i,
  input  logic [ReportIos-1:0]                io_valid_i,

  // Free spares of the bank
  input  logic [SpareCntW-1:0]                ar_i,
  input  logic [SpareCntW-1:0]                ac_i,

  // Lookup results, one stage old
  input  logic                                row_must_i,
  input  logic [ReportIos-1:0]                io_must_i,
  input  logic [ReportIos-1:0]                stored_i,
  input  logic [Np-1:0]                       par_row_hit_i,
  input  logic [ReportIos-1:0][Np-1:0]        par_io_hit_i,
  input  logic [CntW-1:0]                     row_count_i,
  input  logic [ReportIos-1:0][CntW-1:0]      io_count_i,
  input  logic [Nc-1:0]                       child_on_row_i,
  input  logic [ReportIos-1:0][Nc-1:0]        child_on_io_i,
  input  logic                                same_row_i,
  input  logic [ReportIos-1:0][ReportIos-1:0] same_io_i,
  input  logic [ReportIos-1:0]                cross_row_i,
  input  logic [ReportIos-1:0]                cross_io_i,

  // Outcome of the report ahead, zero unless it wrote this bank
  input  logic                                prev_commit_row_i,
  input  logic [ReportIos-1:0]                prev_commit_io_i,
  input  logic [ReportIos-1:0]                prev_stored_i,
  input  logic [ReportIos-1:0]                prev_new_parent_i,
  input  logic [Np-1:0]                       prev_parent_entry_i,
  input  logic [Nc-1:0]                       prev_child_touched_i,
  input  logic [ReportIos-1:0][Nc-1:0]        prev_child_alloc_i,

  // Current bank state
  input  bgw_parent_t                         parent_i [Np],
  input  logic [Nc-1:0]                       child_valid_i,

  // Decision
  output logic                                commit_row_o,
  output logic [ReportIos-1:0]                commit_io_o,
  output logic [ReportIos-1:0]                keep_o,
  output logic [ReportIos-1:0]                new_parent_o,
  output logic                                parent_overflow_o,
  output logic                                child_overflow_o,
  output logic                                must_overflow_o,

  // Parent updates
  output logic [Np-1:0]                       parent_alloc_o,
  output logic [Np-1:0]                       parent_line_only_o,
  output logic [Np-1:0]                       parent_set_row_must_o,
  output logic [Np-1:0]                       parent_set_io_must_o,
  output logic [Np-1:0][ReportIos-1:0]        parent_io_sel_o,

  // Child updates
  output logic [Nc-1:0]                       child_free_o,
  output logic [ReportIos-1:0][Nc-1:0]        child_alloc_o,
  output logic [Nc-1:0]                       child_on_row_o,
  output logic [Nc-1:0][ParentIdxW-1:0]       child_parent_o
);

  localparam int unsigned ReqW = ReportIos + 2;
  localparam int unsigned RankW = $clog2(ReqW + 1);
  localparam int unsigned FreeW = $clog2(Np + ReportIos + 2);
  localparam int unsigned PopW = $clog2(Nc + 1);

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic [PopW-1:0] count_ones(input logic [Nc-1:0] bits);
    logic [PopW-1:0] sum;
    sum = '0;
    for (int pos = 0; pos < Nc; pos++) begin
      sum = sum + PopW'(bits[pos]);
    end
    return sum;
  endfunction

  function automatic logic [ParentIdxW-1:0] onehot_index(input logic [Np-1:0] onehot);
    logic [ParentIdxW-1:0] index;
    index = '0;
    for (int j = 0; j < Np; j++) begin
      if (onehot[j]) begin
        index = index | ParentIdxW'(j);
      end
    end
    return index;
  endfunction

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
  // and the children that its commits freed are taken off.
  logic                 live;
  logic                 row_over;
  logic [CntW-1:0]      row_total;
  logic                 row_commit;
  logic [ReportIos-1:0] io_commit;
  logic [ReportIos-1:0][CntW-1:0] io_total;

  assign live  = report_valid_i && !row_must;
  assign row_over = (count_i > FailCountW'(ac_i)) || (count_i >= FailCountW'(FailCountSat));

  always_comb begin
    row_total = row_count_i;
    for (int i = 0; i < ReportIos; i++) begin
      row_total = row_total + CntW'(same_row_i && prev_stored_i[i])
                            - CntW'(prev_commit_io_i[i] && cross_row_i[i])
                            + CntW'(fresh[i]);
    end
    for (int k = 0; k < ReportIos; k++) begin
      io_total[k] = io_count_i[k] + CntW'(|(same_io_i[k] & prev_stored_i))
                                  - CntW'(prev_commit_row_i && cross_io_i[k])
                                  + CntW'(1);
    end
  end

  assign row_commit = live && (row_over || ((|fresh) && (row_total > CntW'(ac_i))));

  always_comb begin
    for (int k = 0; k < ReportIos; k++) begin
      io_commit[k] = live && !row_over && fresh[k] && (io_total[k] > CntW'(ar_i));
    end
  end

  assign keep_o = (live && !row_commit) ? (fresh & ~io_commit) : '0;

  // ---------------------------------------------------------------------------
  // Placement
  // ---------------------------------------------------------------------------
  logic [Np-1:0] row_parent;
  logic          has_row_parent;
  logic [ReportIos-1:0][Np-1:0] io_parent;
  logic [ReportIos-1:0] has_io_parent;
  logic [ReportIos-1:0] candidate;
  logic [ReportIos-1:0] child_req;

  assign row_parent = par_row_hit_i | (same_row_i ? prev_parent_entry_i : '0);
  assign has_row_parent = |row_parent;

  always_comb begin
    for (int k = 0; k < ReportIos; k++) begin
      io_parent[k]     = par_io_hit_i[k] |
                         ((|(same_io_i[k] & prev_new_parent_i)) ? prev_parent_entry_i : '0);
      has_io_parent[k] = |io_parent[k];
      candidate[k]     = keep_o[k] && !has_io_parent[k] && !has_row_parent;
    end
  end

  // Faults are placed one at a time by ascending I/O. The first one off every
  // parent line becomes the parent, so faults after it are its row children
  // even where they sit on another parent's I/O.
  logic [ReportIos-1:0] after_parent;

  always_comb begin
    new_parent_o = '0;
    for (int k = ReportIos - 1; k >= 0; k--) begin
      if (candidate[k]) begin
        new_parent_o = ReportIos'(1) << k;
      end
    end
    after_parent = '0;
    for (int k = 1; k < ReportIos; k++) begin
      after_parent[k] = after_parent[k-1] || new_parent_o[k-1];
    end
  end

  assign child_req = keep_o & ~new_parent_o;

  // ---------------------------------------------------------------------------
  // Parent allocation
  // ---------------------------------------------------------------------------
  // Requests in order: the line-only row, line-only I/Os by ascending I/O,
  // then the new parent. They take the free entries from index 0 upward.
  logic [ReqW-1:0] parent_req;
  logic [ReqW-1:0][RankW-1:0] req_rank;
  logic [RankW-1:0] req_count;
  logic [Np-1:0] parent_free;
  logic [Np-1:0][RankW-1:0] free_rank;
  logic [FreeW-1:0] free_count;
  logic [Np-1:0][ReqW-1:0] parent_grant;

  always_comb begin
    parent_req[0] = row_commit && !has_row_parent;
    for (int k = 0; k < ReportIos; k++) begin
      parent_req[k+1] = io_commit[k] && !has_io_parent[k];
    end
    parent_req[ReqW-1] = |new_parent_o;

    req_count = '0;
    for (int q = 0; q < ReqW; q++) begin
      req_rank[q] = req_count;
      req_count   = req_count + RankW'(parent_req[q]);
    end

    free_count = '0;
    for (int j = 0; j < Np; j++) begin
      parent_free[j] = !parent_i[j].valid;
      free_rank[j]   = (free_count > FreeW'(ReqW)) ? RankW'(ReqW) : RankW'(free_count);
      free_count     = free_count + FreeW'(parent_free[j]);
    end

    for (int j = 0; j < Np; j++) begin
      for (int q = 0; q < ReqW; q++) begin
        parent_grant[j][q] = parent_free[j] && parent_req[q] && (free_rank[j] == req_rank[q]);
      end
    end
  end

  logic [Np-1:0] new_parent_onehot;

  always_comb begin
    for (int j = 0; j < Np; j++) begin
      parent_alloc_o[j]     = |parent_grant[j];
      new_parent_onehot[j]  = parent_grant[j][ReqW-1];
      parent_line_only_o[j] = parent_alloc_o[j] && !new_parent_onehot[j];
      parent_io_sel_o[j]    = new_parent_onehot[j] ? new_parent_o : parent_grant[j][ReportIos:1];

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
  // Child allocation
  // ---------------------------------------------------------------------------
  logic [ReportIos-1:0][RankW-1:0] child_rank;
  logic [RankW-1:0] child_need;
  logic [Nc-1:0] child_free;
  logic [Nc-1:0][RankW-1:0] child_free_rank;
  logic [PopW-1:0] child_free_count;
  logic [ParentIdxW-1:0] row_parent_index;

  always_comb begin
    child_need = '0;
    for (int k = 0; k < ReportIos; k++) begin
      child_rank[k] = child_need;
      child_need    = child_need + RankW'(child_req[k]);
    end
  end

  // Children freed by this report's own I/O commits are free for its faults.
  // Every entry gets its own prefix count so the ranks come out of short trees.
  always_comb begin
    child_free = ~child_valid_i | child_free_o;
    for (int e = 0; e < Nc; e++) begin
      logic [PopW-1:0] below;
      below = count_ones(child_free & ((Nc'(1) << e) - Nc'(1)));
      child_free_rank[e] = (below > PopW'(ReportIos)) ? RankW'(ReportIos) : RankW'(below);
    end
    child_free_count = count_ones(child_free);
  end

  assign row_parent_index = onehot_index(has_row_parent ? row_parent : new_parent_onehot);

  always_comb begin
    for (int e = 0; e < Nc; e++) begin
      child_on_row_o[e] = 1'b0;
      child_parent_o[e] = '0;
      for (int k = 0; k < ReportIos; k++) begin
        child_alloc_o[k][e] = child_free[e] && child_req[k] && (child_free_rank[e] == child_rank[k]);
        if (child_alloc_o[k][e]) begin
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
  // names the overflow, so exactly one flag is raised.
  logic [FreeW-1:0] rows_committed;
  logic [FreeW-1:0] ios_committed;
  logic [FreeW-1:0] lines_before;

  always_comb begin
    rows_committed = '0;
    ios_committed  = '0;
    for (int j = 0; j < Np; j++) begin
      rows_committed = rows_committed + FreeW'(parent_i[j].valid && parent_i[j].row_must);
      ios_committed  = ios_committed + FreeW'(parent_i[j].valid && parent_i[j].io_must);
    end
  end

  always_comb begin
    logic found;
    logic [FreeW-1:0] ios_after;
    found             = 1'b0;
    ios_after         = ios_committed;
    must_overflow_o   = 1'b0;
    parent_overflow_o = 1'b0;
    child_overflow_o  = 1'b0;
    lines_before      = FreeW'(parent_req[0]);

    if (row_commit && ((rows_committed + FreeW'(1)) > FreeW'(ar_i))) begin
      must_overflow_o = 1'b1;
      found           = 1'b1;
    end else if (parent_req[0] && (free_count == '0)) begin
      parent_overflow_o = 1'b1;
      found             = 1'b1;
    end

    for (int k = 0; k < ReportIos; k++) begin
      if (io_commit[k]) begin
        ios_after = ios_after + FreeW'(1);
      end
      lines_before = lines_before + FreeW'(parent_req[k+1]);
      if (!found && io_commit[k] && (ios_after > FreeW'(ac_i))) begin
        must_overflow_o = 1'b1;
        found           = 1'b1;
      end else if (!found && parent_req[k+1] && (lines_before > free_count)) begin
        parent_overflow_o = 1'b1;
        found             = 1'b1;
      end
    end

    for (int k = 0; k < ReportIos; k++) begin
      if (!found && child_req[k] && (PopW'(child_rank[k]) >= child_free_count)) begin
        child_overflow_o = 1'b1;
        found            = 1'b1;
      end else if (!found && new_parent_o[k] && (FreeW'(req_count) > free_count)) begin
        parent_overflow_o = 1'b1;
        found             = 1'b1;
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

  assign commit_row_o = row_commit;
  assign commit_io_o  = io_commit;

endmodule
