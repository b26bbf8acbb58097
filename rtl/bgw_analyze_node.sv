// =============================================================================
// bgw_analyze_node.sv
// Two-stage search node unit shared by two subtrees
// =============================================================================

`include "bgw_assert.svh"

module bgw_analyze_node
  import bgw_pkg::*;
#(
    parameter  int unsigned Rs         = SpareRows,
    parameter  int unsigned Cs         = SpareIos,
    parameter  int unsigned Unit       = 0,
    parameter  int unsigned SplitDepth = 3,
    localparam int unsigned Np         = Rs + Cs,
    localparam int unsigned Nc         = Rs * (Cs - 1) + Cs * (Rs - 1),
    localparam int unsigned Nf         = Np + Nc,
    localparam int unsigned IdxW       = $clog2(Nf),
    localparam int unsigned CostW      = $clog2(Rs + Cs + 1),
    localparam int unsigned CtxW       = SplitDepth
) (
    input logic clk_i,
    input logic rst_ni,

    // Search control
    input logic                         start_i,
    input logic                         run_i,
    input logic [       Nf-1:0]         root_uncov_i,
    input logic [    CostW-1:0]         root_need_i,
    input logic [SpareCntW-1:0]         rows_left_i,
    input logic [SpareCntW-1:0]         ios_left_i,
    input logic [       Nf-1:0][Nf-1:0] row_match_i,
    input logic [       Nf-1:0][Nf-1:0] io_match_i,

    // Shared best solution
    input logic             best_valid_i,
    input logic [CostW-1:0] best_cost_i,
    input logic [ CtxW-1:0] best_owner_i,

    // Solution found in this cycle
    output logic                           cand_valid_o,
    output logic [    CostW-1:0]           cand_cost_o,
    output logic [     CtxW-1:0]           cand_owner_o,
    output logic [SpareCntW-1:0]           cand_rows_o,
    output logic [SpareCntW-1:0]           cand_ios_o,
    output logic [       Rs-1:0][IdxW-1:0] cand_row_pick_o,
    output logic [       Cs-1:0][IdxW-1:0] cand_io_pick_o,

    output logic [1:0] done_o
);

  // ---------------------------------------------------------------------------
  // Node state and sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned StackDepth = (Rs + Cs > SplitDepth + 1) ? Rs + Cs - SplitDepth : 1;
  localparam int unsigned SpW = $clog2(StackDepth + 1);
  localparam int unsigned PopW = $clog2(Nf + 1);
  localparam int unsigned ParentPopW = $clog2(Np + 1);

  typedef struct packed {
    logic [Nf-1:0]           uncov;
    logic [SpareCntW-1:0]    rows;
    logic [SpareCntW-1:0]    ios;
    logic [Rs-1:0][IdxW-1:0] row_pick;
    logic [Cs-1:0][IdxW-1:0] io_pick;
  } node_t;

  typedef struct packed {
    logic            valid;
    logic            ctx;
    node_t           node;
    logic [IdxW-1:0] fault;
    logic [Nf-1:0]   on_row;
    logic [Nf-1:0]   on_io;
  } stage_t;

  function automatic logic [PopW-1:0] popcount(input logic [Nf-1:0] bits);
    logic [PopW-1:0] sum;
    sum = '0;
    for (int i = 0; i < Nf; i++) begin
      sum = sum + PopW'(bits[i]);
    end
    return sum;
  endfunction

  function automatic logic [ParentPopW-1:0] parent_count(input logic [Nf-1:0] bits);
    logic [ParentPopW-1:0] sum;
    sum = '0;
    for (int i = 0; i < Np; i++) begin
      sum = sum + ParentPopW'(bits[i]);
    end
    return sum;
  endfunction

  // ---------------------------------------------------------------------------
  // Context state
  // ---------------------------------------------------------------------------
  node_t             node_q       [2];
  node_t             node_d       [2];
  logic   [     1:0] done_q;
  logic   [     1:0] done_d;
  node_t             stack_q      [2] [StackDepth];
  node_t             stack_d      [2] [StackDepth];
  logic   [ SpW-1:0] sp_q         [2];
  logic   [ SpW-1:0] sp_d         [2];
  logic              phase_q;
  logic              phase_node_q;
  stage_t            stage_q;
  stage_t            stage_d;

  // Context identifiers, one per subtree in depth-first order
  logic   [CtxW-1:0] ctx_id       [2];
  assign ctx_id[0] = CtxW'(2 * Unit);
  assign ctx_id[1] = CtxW'(2 * Unit + 1);

  // ---------------------------------------------------------------------------
  // Stage A: first uncovered fault and its two lines
  // ---------------------------------------------------------------------------
  logic  [  Nf-1:0] first_hot;
  logic  [IdxW-1:0] first_idx;
  logic  [  Nf-1:0] row_mask;
  logic  [  Nf-1:0] io_mask;
  node_t            node_a;

  // Own copy of the phase for the wide node select
  assign node_a = node_q[phase_node_q];

  // Every bit below is a reduction OR of its own, so each one maps to a
  // balanced tree rather than a chain across the faults.
  always_comb begin
    for (int i = 0; i < Nf; i++) begin
      logic [Nf-1:0] below;
      below        = node_a.uncov & ((Nf'(1) << i) - Nf'(1));
      first_hot[i] = node_a.uncov[i] & ~(|below);
    end
  end

  always_comb begin
    for (int w = 0; w < IdxW; w++) begin
      logic [Nf-1:0] index_terms;
      for (int i = 0; i < Nf; i++) begin
        index_terms[i] = first_hot[i] & (((i >> w) & 1) == 1);
      end
      first_idx[w] = |index_terms;
    end
    for (int b = 0; b < Nf; b++) begin
      logic [Nf-1:0] row_terms;
      logic [Nf-1:0] io_terms;
      for (int i = 0; i < Nf; i++) begin
        row_terms[i] = first_hot[i] & row_match_i[i][b];
        io_terms[i]  = first_hot[i] & io_match_i[i][b];
      end
      row_mask[b] = |row_terms;
      io_mask[b]  = |io_terms;
    end
  end

  always_comb begin
    stage_d.valid  = run_i & ~done_q[phase_q] & ~start_i;
    stage_d.ctx    = phase_q;
    stage_d.node   = node_a;
    stage_d.fault  = first_idx;
    stage_d.on_row = node_a.uncov & row_mask;
    stage_d.on_io  = node_a.uncov & io_mask;
  end

  // ---------------------------------------------------------------------------
  // Stage B: line counts, cuts and the two children
  // ---------------------------------------------------------------------------
  logic                  ctx_b;
  logic  [     CtxW-1:0] id_b;
  node_t                 node_b;
  logic  [     PopW-1:0] row_count;
  logic  [     PopW-1:0] io_count;
  logic  [SpareCntW-1:0] rows_free;
  logic  [SpareCntW-1:0] ios_free;
  logic                  row_forced;
  logic                  io_forced;
  logic                  row_allowed;
  logic                  io_allowed;
  logic                  row_first;
  logic  [    CostW-1:0] child_used;
  logic  [    CostW-1:0] spares_after;
  logic  [    CostW-1:0] depth_b;
  logic                  prefix_mode;

  assign ctx_b        = stage_q.ctx;
  assign id_b         = ctx_id[ctx_b];
  assign node_b       = stage_q.node;

  assign row_count    = popcount(stage_q.on_row);
  assign io_count     = popcount(stage_q.on_io);
  assign rows_free    = rows_left_i - node_b.rows;
  assign ios_free     = ios_left_i - node_b.ios;

  // A line with more uncovered faults than the opposite spares left is forced
  assign row_forced   = row_count > PopW'(ios_free);
  assign io_forced    = io_count > PopW'(rows_free);
  assign row_allowed  = (rows_free != '0) & (row_forced | ~io_forced);
  assign io_allowed   = (ios_free != '0) & ~row_forced;
  assign row_first    = row_count >= io_count;

  assign child_used   = CostW'(node_b.rows) + CostW'(node_b.ios) + CostW'(1);
  assign spares_after = CostW'(rows_free) + CostW'(ios_free) - CostW'(1);
  assign depth_b      = CostW'(node_b.rows) + CostW'(node_b.ios);
  assign prefix_mode  = depth_b < CostW'(SplitDepth);

  // Cost first, then the subtree order, against the shared best
  function automatic logic beats(input logic [CostW-1:0] cost, input logic [CtxW-1:0] owner,
                                 input logic best_valid, input logic [CostW-1:0] best_cost,
                                 input logic [CtxW-1:0] best_owner);
    return ~best_valid | (cost < best_cost) | ((cost == best_cost) & (owner < best_owner));
  endfunction

  // Children
  node_t                  row_child;
  node_t                  io_child;
  logic  [ParentPopW-1:0] row_parents;
  logic  [ParentPopW-1:0] io_parents;
  logic  [     CostW-1:0] row_need;
  logic  [     CostW-1:0] io_need;
  logic                   row_solved;
  logic                   io_solved;
  logic                   row_beats;
  logic                   io_beats;
  logic                   row_viable;
  logic                   io_viable;

  always_comb begin
    row_child       = node_b;
    row_child.uncov = node_b.uncov & ~stage_q.on_row;
    row_child.rows  = node_b.rows + SpareCntW'(1);
    for (int j = 0; j < Rs; j++) begin
      if (node_b.rows == SpareCntW'(j)) begin
        row_child.row_pick[j] = stage_q.fault;
      end
    end

    io_child       = node_b;
    io_child.uncov = node_b.uncov & ~stage_q.on_io;
    io_child.ios   = node_b.ios + SpareCntW'(1);
    for (int j = 0; j < Cs; j++) begin
      if (node_b.ios == SpareCntW'(j)) begin
        io_child.io_pick[j] = stage_q.fault;
      end
    end
  end

  assign row_parents = parent_count(row_child.uncov);
  assign io_parents  = parent_count(io_child.uncov);
  assign row_solved  = row_child.uncov == '0;
  assign io_solved   = io_child.uncov == '0;

  // Parents pairwise share no line, so each uncovered parent needs its own spare
  always_comb begin
    row_need = CostW'(row_parents);
    io_need  = CostW'(io_parents);
    if (!row_solved && row_parents == '0) begin
      row_need = CostW'(1);
    end
    if (!io_solved && io_parents == '0) begin
      io_need = CostW'(1);
    end
  end

  assign row_beats  = beats(child_used + row_need, id_b, best_valid_i, best_cost_i, best_owner_i);
  assign io_beats   = beats(child_used + io_need, id_b, best_valid_i, best_cost_i, best_owner_i);
  assign row_viable = row_allowed & (row_need <= spares_after) & row_beats;
  assign io_viable  = io_allowed & (io_need <= spares_after) & io_beats;

  // Branch order: higher uncovered count first, the row on a tie
  node_t first_child;
  node_t second_child;
  logic  first_viable;
  logic  second_viable;
  logic  first_solved;
  logic  second_solved;

  assign first_child   = row_first ? row_child : io_child;
  assign second_child  = row_first ? io_child : row_child;
  assign first_viable  = row_first ? row_viable : io_viable;
  assign second_viable = row_first ? io_viable : row_viable;
  assign first_solved  = row_first ? row_solved : io_solved;
  assign second_solved = row_first ? io_solved : row_solved;

  // ---------------------------------------------------------------------------
  // Stage B: next node of the context
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    NextPop  = 2'd0,
    NextGo   = 2'd1,
    NextDone = 2'd2
  } next_e;

  next_e next_sel;
  node_t go_node;
  logic  push;
  logic  record;
  logic  record_second;

  always_comb begin
    logic            take_second;
    logic [CtxW-1:0] below_mask;

    next_sel      = NextPop;
    go_node       = first_child;
    push          = 1'b0;
    record        = 1'b0;
    record_second = 1'b0;

    // The path to the own subtree root follows the context number, MSB first
    take_second   = 1'b0;
    below_mask    = '0;
    for (int d = 0; d < SplitDepth; d++) begin
      if (depth_b == CostW'(d)) begin
        take_second = id_b[SplitDepth-1-d];
        below_mask  = CtxW'((1 << (SplitDepth - 1 - d)) - 1);
      end
    end

    if (prefix_mode) begin
      go_node       = take_second ? second_child : first_child;
      record_second = take_second;
      if (take_second ? second_viable : first_viable) begin
        if (take_second ? second_solved : first_solved) begin
          // A leaf above the split depth belongs to the first subtree below it
          record   = (id_b & below_mask) == '0;
          next_sel = NextDone;
        end else begin
          next_sel = NextGo;
        end
      end else begin
        next_sel = NextDone;
      end
    end else if (first_viable && first_solved) begin
      record = 1'b1;
    end else if (first_viable) begin
      next_sel = NextGo;
      if (second_viable && second_solved) begin
        // One spare cheaper than anything below the first child
        record        = 1'b1;
        record_second = 1'b1;
      end else if (second_viable) begin
        push = 1'b1;
      end
    end else if (second_viable) begin
      record_second = 1'b1;
      go_node       = second_child;
      if (second_solved) begin
        record = 1'b1;
      end else begin
        next_sel = NextGo;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Context registers
  // ---------------------------------------------------------------------------
  logic [1:0] early_end;

  // Nothing cheaper than the root bound exists, and later subtrees cannot win a tie
  for (genvar k = 0; k < 2; k++) begin : g_early
    assign early_end[k] = best_valid_i & (best_cost_i == root_need_i) & (best_owner_i <= ctx_id[k]);
  end

  always_comb begin
    node_d  = node_q;
    done_d  = done_q;
    stack_d = stack_q;
    sp_d    = sp_q;

    if (start_i) begin
      for (int k = 0; k < 2; k++) begin
        node_d[k]       = '0;
        node_d[k].uncov = root_uncov_i;
        done_d[k]       = 1'b0;
        sp_d[k]         = '0;
      end
    end else if (stage_q.valid && !done_q[ctx_b]) begin
      unique case (next_sel)
        NextGo: begin
          node_d[ctx_b] = go_node;
          if (push) begin
            for (int d = 0; d < StackDepth; d++) begin
              if (sp_q[ctx_b] == SpW'(d)) begin
                stack_d[ctx_b][d] = second_child;
              end
            end
            sp_d[ctx_b] = sp_q[ctx_b] + SpW'(1);
          end
        end
        NextPop: begin
          if (sp_q[ctx_b] == '0) begin
            done_d[ctx_b] = 1'b1;
          end else begin
            for (int d = 0; d < StackDepth; d++) begin
              if (sp_q[ctx_b] == SpW'(d + 1)) begin
                node_d[ctx_b] = stack_q[ctx_b][d];
              end
            end
            sp_d[ctx_b] = sp_q[ctx_b] - SpW'(1);
          end
        end
        default: begin
          done_d[ctx_b] = 1'b1;
        end
      endcase
    end

    if (!start_i && !run_i) begin
      done_d = '1;
    end else if (!start_i) begin
      done_d = done_d | early_end;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q       <= '1;
      phase_q      <= 1'b0;
      phase_node_q <= 1'b0;
      stage_q      <= '0;
      for (int k = 0; k < 2; k++) begin
        sp_q[k] <= '0;
      end
    end else begin
      done_q       <= done_d;
      phase_q      <= start_i ? 1'b0 : ~phase_q;
      phase_node_q <= start_i ? 1'b0 : ~phase_q;
      stage_q      <= stage_d;
      sp_q         <= sp_d;
    end
  end

  // Datapath only, qualified by done and the stage valid
  always_ff @(posedge clk_i) begin
    node_q  <= node_d;
    stack_q <= stack_d;
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign cand_valid_o    = stage_q.valid & ~done_q[ctx_b] & ~start_i & record;
  assign cand_cost_o     = child_used;
  assign cand_owner_o    = id_b;
  assign cand_rows_o     = record_second ? second_child.rows : first_child.rows;
  assign cand_ios_o      = record_second ? second_child.ios : first_child.ios;
  assign cand_row_pick_o = record_second ? second_child.row_pick : first_child.row_pick;
  assign cand_io_pick_o  = record_second ? second_child.io_pick : first_child.io_pick;
  assign done_o          = done_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  for (genvar k = 0; k < 2; k++) begin : g_assert
    `BGW_ASSERT(RowsBound_A, done_q[k] || node_q[k].rows <= rows_left_i, clk_i, rst_ni)
    `BGW_ASSERT(IosBound_A, done_q[k] || node_q[k].ios <= ios_left_i, clk_i, rst_ni)
  end

  `BGW_ASSERT(PushRoom_A, !(stage_q.valid && push) || sp_q[ctx_b] < SpW'(StackDepth), clk_i, rst_ni)
  `BGW_ASSERT(NodeUncovered_A, !stage_q.valid || done_q[ctx_b] || stage_q.node.uncov != '0, clk_i,
              rst_ni)
  `BGW_ASSERT(PhaseCopy_A, phase_node_q == phase_q, clk_i, rst_ni)
  `BGW_ASSERT_KNOWN(DoneKnown_A, done_o, clk_i, rst_ni)

endmodule
