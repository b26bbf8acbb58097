// =============================================================================
// bgw_analyze.sv
// Spare allocation by line-fail-count branch and bound
// =============================================================================

`include "bgw_assert.svh"

module bgw_analyze
  import bgw_pkg::*;
#(
    parameter  int unsigned Rs         = SpareRows,
    parameter  int unsigned Cs         = SpareIos,
    localparam int unsigned SplitDepth = 3,
    parameter  int unsigned SearchCap  = product_cap(Rs, Cs),
    localparam int unsigned Np         = Rs + Cs,
    localparam int unsigned Nc         = Rs * (Cs - 1) + Cs * (Rs - 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Frozen bank from collection
    input  logic          bank_valid_i,
    input  bgw_bank_hdr_t bank_hdr_i,
    input  bgw_parent_t   bank_parent_i [Np],
    input  bgw_child_t    bank_child_i  [Nc],
    output logic          bank_release_o,

    // Result, held until taken
    output logic        result_valid_o,
    output bgw_result_t result_o,
    input  logic        result_ready_i
);

  // ---------------------------------------------------------------------------
  // Sizes and the search cap
  // ---------------------------------------------------------------------------
  localparam int unsigned Nf = Np + Nc;
  localparam int unsigned IdxW = $clog2(Nf);
  localparam int unsigned CostW = $clog2(Rs + Cs + 1);
  localparam int unsigned NumContexts = 1 << SplitDepth;
  localparam int unsigned NumUnits = NumContexts / 2;
  localparam int unsigned CtxW = SplitDepth;
  localparam int unsigned ParentPopW = $clog2(Np + 1);
  localparam int unsigned PosW = $clog2(Np + 1);

  function automatic int unsigned binomial(input int unsigned n, input int unsigned k);
    int unsigned value;
    value = 1;
    for (int unsigned i = 1; i <= k; i++) begin
      value = value * (n - k + i) / i;
    end
    return value;
  endfunction

  // Nodes of a tree of at most a rows and b I/Os, root included
  function automatic int unsigned lattice_nodes(input int unsigned a, input int unsigned b);
    return binomial(a + b + 2, a + 1) - 1;
  endfunction

  function automatic int unsigned largest_subtree(input int unsigned rows, input int unsigned ios);
    int unsigned largest;
    largest = 0;
    for (int unsigned r = 0; r <= SplitDepth; r++) begin
      if (r <= rows && SplitDepth - r <= ios) begin
        if (lattice_nodes(rows - r, ios - (SplitDepth - r)) > largest) begin
          largest = lattice_nodes(rows - r, ios - (SplitDepth - r));
        end
      end
    end
    return largest;
  endfunction

  // A context takes one node every two cycles, split-depth path included
  function automatic int unsigned worst_search(input int unsigned rows, input int unsigned ios);
    return 2 * (SplitDepth + largest_subtree(rows, ios)) + 2;
  endfunction

  function automatic int unsigned product_cap(input int unsigned rows, input int unsigned ios);
    return (3 * worst_search(rows, ios)) >> 1;
  endfunction

  localparam int unsigned WorstSearch = worst_search(Rs, Cs);
  localparam int unsigned ProductCap = product_cap(Rs, Cs);
  localparam int unsigned CycleW = $clog2(SearchCap + 1);

  if (WorstSearch > ProductCap) begin : g_cap_check
    $error("search cap below the worst tree");
  end

  if (SearchCap == 0) begin : g_cap_zero
    $error("search cap of zero cycles");
  end

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    StIdle   = 2'd0,
    StLoad   = 2'd1,
    StSearch = 2'd2,
    StHold   = 2'd3
  } state_e;

  typedef struct packed {
    logic                    valid;
    logic [CostW-1:0]        cost;
    logic [CtxW-1:0]         owner;
    logic [SpareCntW-1:0]    rows;
    logic [SpareCntW-1:0]    ios;
    logic [Rs-1:0][IdxW-1:0] row_pick;
    logic [Cs-1:0][IdxW-1:0] io_pick;
  } solution_t;

  // Lower cost wins, then the earlier subtree
  function automatic logic wins(input logic a_valid, input logic [CostW+CtxW-1:0] a_key,
                                input logic b_valid, input logic [CostW+CtxW-1:0] b_key);
    return a_valid & (~b_valid | (a_key < b_key));
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  state_e                                  state_q;
  state_e                                  state_d;
  logic                                    finish_q;
  logic                                    finish_d;
  bgw_result_e                             status_q;
  bgw_result_e                             status_d;
  logic                                    release_q;
  logic                                    result_valid_q;
  logic          [   CycleW-1:0]           cycles_q;
  bgw_bank_hdr_t                           hdr_q;
  logic          [       Nf-1:0][RowW-1:0] fault_row_q;
  logic          [       Nf-1:0][ IoW-1:0] fault_io_q;
  logic          [       Nf-1:0]           fault_valid_q;
  logic          [       Np-1:0]           parent_valid_q;
  logic          [       Np-1:0]           row_must_q;
  logic          [       Np-1:0]           io_must_q;
  logic          [       Nf-1:0][  Nf-1:0] row_match_q;
  logic          [       Nf-1:0][  Nf-1:0] io_match_q;
  logic          [    CostW-1:0]           root_need_q;
  logic          [SpareCntW-1:0]           rows_left_q;
  logic          [SpareCntW-1:0]           ios_left_q;
  logic          [     PosW-1:0]           must_rows_q;
  logic          [     PosW-1:0]           must_ios_q;
  logic          [       Rs-1:0][RowW-1:0] must_row_q;
  logic          [       Cs-1:0][ IoW-1:0] must_io_q;
  solution_t                               best_q;
  solution_t                               best_d;
  bgw_result_t                             result_q;

  logic                                    capture;
  logic                                    start;
  logic                                    all_done;
  logic                                    cap_hit;
  logic                                    search_end;

  assign capture = (state_q == StIdle) & bank_valid_i;

  // ---------------------------------------------------------------------------
  // Capture: children expanded to full coordinates
  // ---------------------------------------------------------------------------
  logic [Nf-1:0][RowW-1:0] cap_row;
  logic [Nf-1:0][ IoW-1:0] cap_io;
  logic [Nf-1:0]           cap_valid;

  always_comb begin
    for (int p = 0; p < Np; p++) begin
      cap_row[p]   = bank_parent_i[p].row;
      cap_io[p]    = bank_parent_i[p].io;
      cap_valid[p] = bank_parent_i[p].valid & ~bank_parent_i[p].line_only;
    end

    for (int c = 0; c < Nc; c++) begin
      logic [RowW-1:0] owner_row;
      logic [ IoW-1:0] owner_io;
      logic            owner_ok;
      owner_row = '0;
      owner_io  = '0;
      owner_ok  = 1'b0;
      for (int p = 0; p < Np; p++) begin
        if (bank_child_i[c].parent == ParentIdxW'(p)) begin
          owner_row = bank_parent_i[p].row;
          owner_io  = bank_parent_i[p].io;
          owner_ok  = 1'b1;
        end
      end
      cap_valid[Np+c] = bank_child_i[c].valid & owner_ok;
      if (bank_child_i[c].on_row) begin
        cap_row[Np+c] = owner_row;
        cap_io[Np+c]  = bank_child_i[c].other[IoW-1:0];
      end else begin
        cap_row[Np+c] = bank_child_i[c].other;
        cap_io[Np+c]  = owner_io;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (capture) begin
      fault_row_q <= cap_row;
      fault_io_q  <= cap_io;
      hdr_q       <= bank_hdr_i;
      for (int p = 0; p < Np; p++) begin
        row_must_q[p] <= bank_parent_i[p].row_must;
        io_must_q[p]  <= bank_parent_i[p].io_must;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_valid_q  <= '0;
      parent_valid_q <= '0;
    end else if (capture) begin
      fault_valid_q <= cap_valid;
      for (int p = 0; p < Np; p++) begin
        parent_valid_q[p] <= bank_parent_i[p].valid;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Load: line-match masks, committed lines and the root
  // ---------------------------------------------------------------------------
  logic [        Nf-1:0][  Nf-1:0] row_match;
  logic [        Nf-1:0][  Nf-1:0] io_match;
  logic [        Np-1:0]           row_commit;
  logic [        Np-1:0]           io_commit;
  logic [        Nf-1:0]           committed;
  logic [        Nf-1:0]           root_uncov;
  logic [ParentPopW-1:0]           root_parents;
  logic [     CostW-1:0]           root_need;
  logic [      PosW-1:0]           must_rows;
  logic [      PosW-1:0]           must_ios;
  logic [        Rs-1:0][RowW-1:0] must_row;
  logic [        Cs-1:0][ IoW-1:0] must_io;
  logic [ SpareCntW-1:0]           ar_usable;
  logic [ SpareCntW-1:0]           ac_usable;

  always_comb begin
    for (int i = 0; i < Nf; i++) begin
      row_match[i][i] = 1'b1;
      io_match[i][i]  = 1'b1;
      for (int j = i + 1; j < Nf; j++) begin
        row_match[i][j] = fault_row_q[i] == fault_row_q[j];
        row_match[j][i] = row_match[i][j];
        io_match[i][j]  = fault_io_q[i] == fault_io_q[j];
        io_match[j][i]  = io_match[i][j];
      end
    end
  end

  assign row_commit = parent_valid_q & row_must_q;
  assign io_commit  = parent_valid_q & io_must_q;

  // Faults on a committed line are already covered
  always_comb begin
    for (int f = 0; f < Nf; f++) begin
      committed[f] = 1'b0;
      for (int p = 0; p < Np; p++) begin
        committed[f] = committed[f] | (row_commit[p] & row_match[f][p])
                     | (io_commit[p] & io_match[f][p]);
      end
    end
  end

  assign root_uncov = fault_valid_q & ~committed;

  always_comb begin
    root_parents = '0;
    for (int p = 0; p < Np; p++) begin
      root_parents = root_parents + ParentPopW'(root_uncov[p]);
    end
    root_need = (root_parents == '0) ? CostW'(1) : CostW'(root_parents);
  end

  // Committed lines packed in parent order
  always_comb begin
    must_rows = '0;
    must_ios  = '0;
    must_row  = '0;
    must_io   = '0;
    for (int p = 0; p < Np; p++) begin
      logic [PosW-1:0] row_pos;
      logic [PosW-1:0] io_pos;
      row_pos = '0;
      io_pos  = '0;
      for (int q = 0; q < p; q++) begin
        row_pos = row_pos + PosW'(row_commit[q]);
        io_pos  = io_pos + PosW'(io_commit[q]);
      end
      for (int k = 0; k < Rs; k++) begin
        if (row_commit[p] && row_pos == PosW'(k)) begin
          must_row[k] = fault_row_q[p];
        end
      end
      for (int k = 0; k < Cs; k++) begin
        if (io_commit[p] && io_pos == PosW'(k)) begin
          must_io[k] = fault_io_q[p];
        end
      end
      must_rows = must_rows + PosW'(row_commit[p]);
      must_ios  = must_ios + PosW'(io_commit[p]);
    end
  end

  // The fault flag adds nothing to the parent entries
  logic unused_any_fault;
  assign unused_any_fault = hdr_q.any_fault;

  assign ar_usable = (hdr_q.spares.ar > SpareCntW'(Rs)) ? SpareCntW'(Rs) : hdr_q.spares.ar;
  assign ac_usable = (hdr_q.spares.ac > SpareCntW'(Cs)) ? SpareCntW'(Cs) : hdr_q.spares.ac;

  // Outcome known without a search
  logic go_search;

  always_comb begin
    go_search = 1'b0;
    if (hdr_q.parent_overflow) begin
      status_d = ResIrrParent;
    end else if (hdr_q.child_overflow) begin
      status_d = ResIrrChild;
    end else if (hdr_q.must_overflow
                 || must_rows > PosW'(ar_usable) || must_ios > PosW'(ac_usable)) begin
      status_d = ResIrrMust;
    end else if (parent_valid_q == '0) begin
      status_d = ResNoFault;
    end else if (root_uncov == '0) begin
      status_d = ResRepaired;
    end else begin
      status_d  = ResRepaired;
      go_search = 1'b1;
    end
  end

  // The node units, the best solution and the cycle count are cleared in
  // every load cycle, also when no search follows, to keep the root check off
  // their wide clear. Nothing reads them before the next search.
  assign start = state_q == StLoad;

  always_ff @(posedge clk_i) begin
    if (state_q == StLoad) begin
      row_match_q <= row_match;
      io_match_q  <= io_match;
      root_need_q <= root_need;
      rows_left_q <= ar_usable - SpareCntW'(must_rows);
      ios_left_q  <= ac_usable - SpareCntW'(must_ios);
      must_row_q  <= must_row;
      must_io_q   <= must_io;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      must_rows_q <= '0;
      must_ios_q  <= '0;
    end else if (state_q == StLoad) begin
      must_rows_q <= must_rows;
      must_ios_q  <= must_ios;
    end
  end

  // ---------------------------------------------------------------------------
  // Search: four node units, two subtrees each
  // ---------------------------------------------------------------------------
  solution_t                   cand     [NumUnits];
  logic      [NumContexts-1:0] ctx_done;

  for (genvar u = 0; u < NumUnits; u++) begin : g_unit
    bgw_analyze_node #(
        .Rs        (Rs),
        .Cs        (Cs),
        .Unit      (u),
        .SplitDepth(SplitDepth)
    ) u_node (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .start_i        (start),
        .run_i          (state_q == StSearch),
        .root_uncov_i   (root_uncov),
        .root_need_i    (root_need_q),
        .rows_left_i    (rows_left_q),
        .ios_left_i     (ios_left_q),
        .row_match_i    (row_match_q),
        .io_match_i     (io_match_q),
        .best_valid_i   (best_q.valid),
        .best_cost_i    (best_q.cost),
        .best_owner_i   (best_q.owner),
        .cand_valid_o   (cand[u].valid),
        .cand_cost_o    (cand[u].cost),
        .cand_owner_o   (cand[u].owner),
        .cand_rows_o    (cand[u].rows),
        .cand_ios_o     (cand[u].ios),
        .cand_row_pick_o(cand[u].row_pick),
        .cand_io_pick_o (cand[u].io_pick),
        .done_o         (ctx_done[2*u+1:2*u])
    );
  end

  // Best solution. The candidates of one cycle and the best so far are
  // compared in pairs at once, and the choice of the former tree (pairs of
  // units, then the two winners, then the best) is decoded from the pairwise
  // results, so a single compare sits on the path.
  logic [NumUnits-1:0][NumUnits-1:0] cand_wins;
  logic [NumUnits-1:0]               cand_beats_best;
  logic [NumUnits-1:0]               cand_take;

  always_comb begin
    for (int u = 0; u < NumUnits; u++) begin
      for (int v = 0; v < NumUnits; v++) begin
        cand_wins[u][v] = wins(cand[u].valid, {cand[u].cost, cand[u].owner}, cand[v].valid,
                               {cand[v].cost, cand[v].owner});
      end
      cand_beats_best[u] = wins(cand[u].valid, {cand[u].cost, cand[u].owner}, best_q.valid,
                                {best_q.cost, best_q.owner});
    end
  end

  always_comb begin
    logic [NumUnits-1:0] alive;
    alive = '1;
    for (int stride = 1; stride < NumUnits; stride = stride * 2) begin
      for (int u = 0; u + stride < NumUnits; u = u + 2 * stride) begin
        logic left_wins;
        left_wins = 1'b0;
        for (int l = u; l < u + stride; l++) begin
          for (int r = u + stride; r < u + 2 * stride && r < NumUnits; r++) begin
            left_wins = left_wins | (alive[l] & alive[r] & cand_wins[l][r]);
          end
        end
        for (int l = u; l < u + stride; l++) begin
          alive[l] = alive[l] & left_wins;
        end
        for (int r = u + stride; r < u + 2 * stride && r < NumUnits; r++) begin
          alive[r] = alive[r] & ~left_wins;
        end
      end
    end
    cand_take = alive & cand_beats_best;
  end

  always_comb begin
    best_d = best_q;
    if (start) begin
      best_d = '0;
    end else if (state_q == StSearch && (|cand_take)) begin
      best_d = '0;
      for (int u = 0; u < NumUnits; u++) begin
        if (cand_take[u]) begin
          best_d = best_d | cand[u];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      best_q <= '0;
    end else begin
      best_q <= best_d;
    end
  end

  assign all_done   = &ctx_done;
  assign cap_hit    = cycles_q == CycleW'(SearchCap - 1);
  assign search_end = (state_q == StSearch) & (all_done | cap_hit);

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------
  bgw_result_t                    result_d;
  logic        [Rs-1:0][RowW-1:0] pick_row;
  logic        [Cs-1:0][ IoW-1:0] pick_io;
  logic                           repaired;

  always_comb begin
    pick_row = '0;
    pick_io  = '0;
    for (int j = 0; j < Rs; j++) begin
      for (int f = 0; f < Nf; f++) begin
        if (best_q.row_pick[j] == IdxW'(f)) begin
          pick_row[j] = fault_row_q[f];
        end
      end
    end
    for (int j = 0; j < Cs; j++) begin
      for (int f = 0; f < Nf; f++) begin
        if (best_q.io_pick[j] == IdxW'(f)) begin
          pick_io[j] = fault_io_q[f];
        end
      end
    end
  end

  // Committed lines first, then the search's lines in the order chosen
  always_comb begin
    logic [SpareCntW-1:0] search_rows;
    logic [SpareCntW-1:0] search_ios;

    repaired = (status_q == ResRepaired) & (finish_q | best_q.valid);
    search_rows = finish_q ? '0 : best_q.rows;
    search_ios = finish_q ? '0 : best_q.ios;

    result_d = '0;
    result_d.macro = hdr_q.spares.macro;
    result_d.status = repaired ? ResRepaired : (status_q == ResRepaired) ? ResIrrSearch : status_q;
    result_d.finished = finish_q | all_done;

    if (repaired) begin
      for (int k = 0; k < SpareRows; k++) begin
        if (k < Rs && PosW'(k) < must_rows_q) begin
          result_d.row_en[k] = 1'b1;
          result_d.rows[k]   = must_row_q[k];
        end
        for (int j = 0; j < Rs; j++) begin
          if (32'(k) == 32'(must_rows_q) + 32'(j) && SpareCntW'(j) < search_rows) begin
            result_d.row_en[k] = 1'b1;
            result_d.rows[k]   = pick_row[j];
          end
        end
      end
      for (int k = 0; k < SpareIos; k++) begin
        if (k < Cs && PosW'(k) < must_ios_q) begin
          result_d.io_en[k] = 1'b1;
          result_d.ios[k]   = must_io_q[k];
        end
        for (int j = 0; j < Cs; j++) begin
          if (32'(k) == 32'(must_ios_q) + 32'(j) && SpareCntW'(j) < search_ios) begin
            result_d.io_en[k] = 1'b1;
            result_d.ios[k]   = pick_io[j];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_q <= '0;
    end else if (finish_q || search_end) begin
      result_q <= result_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  always_comb begin
    state_d  = state_q;
    finish_d = 1'b0;
    unique case (state_q)
      StIdle: begin
        if (bank_valid_i) begin
          state_d = StLoad;
        end
      end
      StLoad: begin
        if (go_search) begin
          state_d = StSearch;
        end else begin
          finish_d = 1'b1;
          state_d  = StHold;
        end
      end
      StSearch: begin
        if (search_end) begin
          state_d = StHold;
        end
      end
      default: begin
        if (finish_q) begin
          state_d = StHold;
        end else if (result_ready_i) begin
          state_d = StIdle;
        end
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= StIdle;
      finish_q       <= 1'b0;
      status_q       <= ResNotRun;
      release_q      <= 1'b0;
      result_valid_q <= 1'b0;
      cycles_q       <= '0;
    end else begin
      state_q        <= state_d;
      finish_q       <= finish_d;
      release_q      <= capture;
      result_valid_q <= (state_d == StHold) & ~finish_d;
      if (state_q == StLoad) begin
        status_q <= status_d;
      end
      if (start) begin
        cycles_q <= '0;
      end else if (state_q == StSearch) begin
        cycles_q <= cycles_q + CycleW'(1);
      end
    end
  end

  assign bank_release_o = release_q;
  // Registered from the next state to keep the state decode off the port path
  assign result_valid_o = result_valid_q;
  assign result_o       = result_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [SpareCntW:0] result_rows;
  logic [SpareCntW:0] result_ios;
  logic               result_covers;

  always_comb begin
    result_rows = '0;
    result_ios  = '0;
    for (int k = 0; k < SpareRows; k++) begin
      result_rows = result_rows + (SpareCntW + 1)'(result_o.row_en[k]);
    end
    for (int k = 0; k < SpareIos; k++) begin
      result_ios = result_ios + (SpareCntW + 1)'(result_o.io_en[k]);
    end
    result_covers = 1'b1;
    for (int f = 0; f < Nf; f++) begin
      logic hit;
      hit = 1'b0;
      for (int k = 0; k < SpareRows; k++) begin
        hit = hit | (result_o.row_en[k] & (result_o.rows[k] == fault_row_q[f]));
      end
      for (int k = 0; k < SpareIos; k++) begin
        hit = hit | (result_o.io_en[k] & (result_o.ios[k] == fault_io_q[f]));
      end
      result_covers = result_covers & (~fault_valid_q[f] | hit);
    end
  end
`endif

  `BGW_ASSERT(ResultRows_A, !result_valid_o || result_rows <= (SpareCntW + 1)'(hdr_q.spares.ar),
              clk_i, rst_ni)
  `BGW_ASSERT(ResultIos_A, !result_valid_o || result_ios <= (SpareCntW + 1)'(hdr_q.spares.ac),
              clk_i, rst_ni)
  `BGW_ASSERT(ResultCovers_A, !result_valid_o || result_o.status != ResRepaired || result_covers,
              clk_i, rst_ni)
  `BGW_ASSERT(ResultValidDecode_A, result_valid_q == ((state_q == StHold) & ~finish_q), clk_i,
              rst_ni)
  `BGW_ASSERT(ResultHeld_A, result_valid_o && !result_ready_i |=> result_valid_o, clk_i, rst_ni)
  `BGW_ASSERT(ResultStable_A, result_valid_o && !result_ready_i |=> $stable(result_o), clk_i,
              rst_ni)
  `BGW_ASSERT(ReleaseOnce_A, bank_release_o |=> !bank_release_o, clk_i, rst_ni)
  `BGW_ASSERT(ReleaseLoad_A, bank_release_o |-> state_q == StLoad, clk_i, rst_ni)
  `BGW_ASSERT(ReleaseHeld_A, bank_release_o |-> !result_valid_o, clk_i, rst_ni)

  // A cap below the worst tree is only built to test the capped outcome
  if (SearchCap >= WorstSearch) begin : g_cap_not_hit
    `BGW_ASSERT(CapNotHit_A, !(state_q == StSearch && cap_hit && !all_done), clk_i, rst_ni)
  end

  `BGW_ASSERT_KNOWN(ResultValidKnown_A, result_valid_o, clk_i, rst_ni)
  `BGW_ASSERT_KNOWN(ReleaseKnown_A, bank_release_o, clk_i, rst_ni)
  `BGW_ASSUME(BankHeld_M, bank_valid_i && !bank_release_o |=> bank_valid_i, clk_i, rst_ni)

endmodule
