// =============================================================================
// bgw_analyze_check.sv
// Analyzer result against the frozen bank it was given
// =============================================================================

`include "bgw_assert.svh"

module bgw_analyze_check
  import bgw_pkg::*;
#(
    parameter int unsigned Rs       = 2,
    parameter int unsigned Cs       = 2,
    parameter int unsigned RowLimit = 16,
    parameter int unsigned IoLimit  = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic          bank_valid_i,
    input  bgw_bank_hdr_t bank_hdr_i,
    input  bgw_parent_t   bank_parent_i [              Rs+Cs],
    input  bgw_child_t    bank_child_i  [Rs*(Cs-1)+Cs*(Rs-1)],
    output logic          bank_release_o,
    output logic          result_valid_o,
    output bgw_result_t   result_o,
    input  logic          result_ready_i
);

  localparam int unsigned Np = Rs + Cs;
  localparam int unsigned Nc = Rs * (Cs - 1) + Cs * (Rs - 1);

  bgw_analyze #(
      .Rs(Rs),
      .Cs(Cs)
  ) u_analyze (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .bank_valid_i  (bank_valid_i),
      .bank_hdr_i    (bank_hdr_i),
      .bank_parent_i (bank_parent_i),
      .bank_child_i  (bank_child_i),
      .bank_release_o(bank_release_o),
      .result_valid_o(result_valid_o),
      .result_o      (result_o),
      .result_ready_i(result_ready_i)
  );

  // ---------------------------------------------------------------------------
  // Bank taken by the analyzer
  // ---------------------------------------------------------------------------
  bgw_bank_hdr_t hdr_q;
  bgw_parent_t   parent_q [Np];
  bgw_child_t    child_q  [Nc];
  logic [1:0]    owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + {1'b0, bank_release_o} - {1'b0, result_valid_o && result_ready_i};
    end
  end

  // Taken when the analyzer takes it, the cycle before its release
  always_ff @(posedge clk_i) begin
    if (u_analyze.capture) begin
      hdr_q    <= bank_hdr_i;
      parent_q <= bank_parent_i;
      child_q  <= bank_child_i;
    end
  end

  // Faults of the bank in full coordinates, and its committed lines
  logic [RowW-1:0] rows_used;
  logic [RowW-1:0] ios_used;
  logic            all_covered;
  logic            any_entry;

  function automatic logic row_taken(input bgw_result_t result, input logic [RowW-1:0] row);
    for (int k = 0; k < SpareRows; k++) begin
      if (result.row_en[k] && (result.rows[k] == row)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic io_taken(input bgw_result_t result, input logic [IoW-1:0] io);
    for (int k = 0; k < SpareIos; k++) begin
      if (result.io_en[k] && (result.ios[k] == io)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  always_comb begin
    rows_used   = '0;
    ios_used    = '0;
    all_covered = 1'b1;
    any_entry   = 1'b0;
    for (int k = 0; k < SpareRows; k++) begin
      rows_used = rows_used + RowW'(result_o.row_en[k]);
    end
    for (int k = 0; k < SpareIos; k++) begin
      ios_used = ios_used + RowW'(result_o.io_en[k]);
    end
    for (int p = 0; p < Np; p++) begin
      if (parent_q[p].valid) begin
        any_entry = 1'b1;
        if (!parent_q[p].line_only) begin
          all_covered = all_covered &&
              (row_taken(result_o, parent_q[p].row) || io_taken(result_o, parent_q[p].io));
        end
        if (parent_q[p].row_must) begin
          all_covered = all_covered && row_taken(result_o, parent_q[p].row);
        end
        if (parent_q[p].io_must) begin
          all_covered = all_covered && io_taken(result_o, parent_q[p].io);
        end
      end
    end
    for (int c = 0; c < Nc; c++) begin
      if (child_q[c].valid) begin
        logic [RowW-1:0] row;
        logic [ IoW-1:0] io;
        any_entry = 1'b1;
        row = child_q[c].on_row ? parent_q[child_q[c].parent].row : child_q[c].other;
        io = child_q[c].on_row ? child_q[c].other[IoW-1:0] : parent_q[child_q[c].parent].io;
        all_covered = all_covered && (row_taken(result_o, row) || io_taken(result_o, io));
      end
    end
  end

  // Committed lines and overflow flags of the captured bank
  logic [SpareCntW:0] must_rows;
  logic [SpareCntW:0] must_ios;
  logic               flagged;
  logic               early;

  always_comb begin
    must_rows = '0;
    must_ios  = '0;
    for (int p = 0; p < Np; p++) begin
      must_rows = must_rows + (SpareCntW + 1)'(parent_q[p].valid && parent_q[p].row_must);
      must_ios  = must_ios + (SpareCntW + 1)'(parent_q[p].valid && parent_q[p].io_must);
    end
  end

  assign flagged = hdr_q.parent_overflow || hdr_q.child_overflow || hdr_q.must_overflow;
  assign early   = result_valid_o && ((result_o.status == ResIrrParent) ||
                                      (result_o.status == ResIrrChild) ||
                                      (result_o.status == ResIrrMust));

  // Cycles from the capture to the result
  logic [31:0] wait_bound;

  assign wait_bound = 32'(u_analyze.SearchCap) + 32'd1;

  logic [7:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if ((u_analyze.state_q == 2'd0) || result_valid_o) begin
      wait_q <= '0;
    end else if (wait_q != '1) begin
      wait_q <= wait_q + 8'd1;
    end
  end

  logic repaired;
  logic chk_has_bank;
  logic chk_macro;
  logic chk_rows;
  logic chk_ios;
  logic chk_covers;
  logic chk_no_fault;

  assign repaired     = result_valid_o && (result_o.status == ResRepaired);
  assign chk_has_bank = !result_valid_o || (owed_q == 2'd1);
  assign chk_macro    = !result_valid_o || (result_o.macro == hdr_q.spares.macro);
  assign chk_rows     = !repaired || (rows_used <= RowW'(hdr_q.spares.ar));
  assign chk_ios      = !repaired || (ios_used <= RowW'(hdr_q.spares.ac));
  assign chk_covers   = !repaired || all_covered;
  assign chk_no_fault = !(result_valid_o && (result_o.status == ResNoFault)) || !any_entry;

  logic chk_early;
  logic chk_flagged;
  logic chk_done;

  assign chk_early   = !early || flagged || (must_rows > (SpareCntW + 1)'(hdr_q.spares.ar)) ||
      (must_ios > (SpareCntW + 1)'(hdr_q.spares.ac));
  assign chk_flagged = !result_valid_o || !flagged || early;
  assign chk_done    = 32'(wait_q) <= wait_bound;

  // ---------------------------------------------------------------------------
  // Induction invariants
  // ---------------------------------------------------------------------------
  // Every node of the search marks a fault covered only when one of its chosen
  // lines holds it, and the analyzer's copy of the bank matches the one taken.
  localparam int unsigned Nf = Np + Nc;
  localparam int unsigned NumUnits = 4;

  typedef logic [$clog2(Nf)-1:0] index_t;

  function automatic logic node_sound(
      input logic [Nf-1:0] uncov, input logic [SpareCntW-1:0] rows, input logic [SpareCntW-1:0] ios,
      input index_t [Rs-1:0] row_pick, input index_t [Cs-1:0] io_pick);
    logic ok;
    ok = (32'(rows) <= Rs) && (32'(ios) <= Cs);
    for (int f = 0; f < Nf; f++) begin
      logic hit;
      hit = uncov[f] || !u_analyze.root_uncov[f];
      for (int j = 0; j < Rs; j++) begin
        hit = hit || ((SpareCntW'(j) < rows) && u_analyze.row_match_q[f][row_pick[j]]);
      end
      for (int j = 0; j < Cs; j++) begin
        hit = hit || ((SpareCntW'(j) < ios) && u_analyze.io_match_q[f][io_pick[j]]);
      end
      ok = ok && hit;
    end
    return ok;
  endfunction

  logic searching;
  logic loaded;
  logic nodes_sound;
  logic stage_sound;
  logic best_sound;
  logic copy_matches;
  logic load_matches;

  assign searching = u_analyze.state_q == 2'd2;
  assign loaded    = (u_analyze.state_q == 2'd2) || (u_analyze.state_q == 2'd3);

  localparam int unsigned StackDepth = (Rs + Cs > 4) ? Rs + Cs - 3 : 1;

  logic [NumUnits-1:0] unit_sound;

  for (genvar u = 0; u < NumUnits; u++) begin : g_unit_inv
    logic sound;
    assign unit_sound[u] = sound;
    always_comb begin
      sound = 1'b1;
      for (int c = 0; c < 2; c++) begin
        sound = sound && node_sound(
          u_analyze.g_unit[u].u_node.node_q[c].uncov,
          u_analyze.g_unit[u].u_node.node_q[c].rows,
          u_analyze.g_unit[u].u_node.node_q[c].ios,
          u_analyze.g_unit[u].u_node.node_q[c].row_pick,
          u_analyze.g_unit[u].u_node.node_q[c].io_pick
        ) && (u_analyze.g_unit[u].u_node.node_q[c].rows <= u_analyze.rows_left_q) &&
            (u_analyze.g_unit[u].u_node.node_q[c].ios <= u_analyze.ios_left_q);
        for (int j = 0; j < StackDepth; j++) begin
          if (32'(j) < 32'(u_analyze.g_unit[u].u_node.sp_q[c])) begin
            sound = sound && node_sound(
              u_analyze.g_unit[u].u_node.stack_q[c][j].uncov,
              u_analyze.g_unit[u].u_node.stack_q[c][j].rows,
              u_analyze.g_unit[u].u_node.stack_q[c][j].ios,
              u_analyze.g_unit[u].u_node.stack_q[c][j].row_pick,
              u_analyze.g_unit[u].u_node.stack_q[c][j].io_pick
            ) && (u_analyze.g_unit[u].u_node.stack_q[c][j].rows <= u_analyze.rows_left_q) &&
                (u_analyze.g_unit[u].u_node.stack_q[c][j].ios <= u_analyze.ios_left_q);
          end
        end
      end
      if (u_analyze.g_unit[u].u_node.stage_q.valid) begin
        sound = sound && node_sound(
          u_analyze.g_unit[u].u_node.stage_q.node.uncov,
          u_analyze.g_unit[u].u_node.stage_q.node.rows,
          u_analyze.g_unit[u].u_node.stage_q.node.ios,
          u_analyze.g_unit[u].u_node.stage_q.node.row_pick,
          u_analyze.g_unit[u].u_node.stage_q.node.io_pick
        ) && (u_analyze.g_unit[u].u_node.stage_q.node.rows <= u_analyze.rows_left_q) &&
            (u_analyze.g_unit[u].u_node.stage_q.node.ios <= u_analyze.ios_left_q);
        for (int g = 0; g < Nf; g++) begin
          sound = sound &&
              (!u_analyze.g_unit[u].u_node.stage_q.on_row[g] ||
               u_analyze.row_match_q[g][u_analyze.g_unit[u].u_node.stage_q.fault]) &&
              (!u_analyze.g_unit[u].u_node.stage_q.on_io[g] ||
               u_analyze.io_match_q[g][u_analyze.g_unit[u].u_node.stage_q.fault]);
        end
      end
    end
  end

  assign nodes_sound = &unit_sound;

  // The wait follows the search's own cycle count
  logic wait_inv;

  assign wait_inv = ((u_analyze.state_q != 2'd1) || (wait_q == '0)) &&
      ((u_analyze.state_q != 2'd2) ||
       ((32'(wait_q) == 32'(u_analyze.cycles_q) + 1) &&
        (32'(u_analyze.cycles_q) < 32'(u_analyze.SearchCap)))) &&
      ((u_analyze.state_q != 2'd3) || (32'(wait_q) <= wait_bound)) &&
      (!u_analyze.finish_q || (wait_q <= 8'd1));

  assign best_sound = !u_analyze.best_q.valid || (node_sound(
      '0,
      u_analyze.best_q.rows,
      u_analyze.best_q.ios,
      u_analyze.best_q.row_pick,
      u_analyze.best_q.io_pick
  ) && (u_analyze.best_q.rows <= u_analyze.rows_left_q) &&
      (u_analyze.best_q.ios <= u_analyze.ios_left_q));

  // Registers set at load still describe the bank
  bgw_result_e status_expect;

  assign load_matches = (u_analyze.row_match_q == u_analyze.row_match) &&
      (u_analyze.io_match_q == u_analyze.io_match) &&
      (u_analyze.must_rows_q == u_analyze.must_rows) &&
      (u_analyze.must_ios_q == u_analyze.must_ios) &&
      (u_analyze.must_row_q == u_analyze.must_row) &&
      (u_analyze.must_io_q == u_analyze.must_io) &&
      (u_analyze.rows_left_q == u_analyze.ar_usable - SpareCntW'(u_analyze.must_rows)) &&
      (u_analyze.ios_left_q == u_analyze.ac_usable - SpareCntW'(u_analyze.must_ios)) &&
      ((status_expect != ResRepaired) ||
       ((32'(u_analyze.must_rows) <= 32'(u_analyze.ar_usable)) &&
        (32'(u_analyze.must_ios) <= 32'(u_analyze.ac_usable)))) &&
      (u_analyze.status_q == status_expect) &&
      (!searching || (u_analyze.status_q == ResRepaired));

  always_comb begin
    if (hdr_q.parent_overflow) begin
      status_expect = ResIrrParent;
    end else if (hdr_q.child_overflow) begin
      status_expect = ResIrrChild;
    end else if (hdr_q.must_overflow || (u_analyze.must_rows > u_analyze.ar_usable) ||
                 (u_analyze.must_ios > u_analyze.ac_usable)) begin
      status_expect = ResIrrMust;
    end else if (u_analyze.parent_valid_q == '0) begin
      status_expect = ResNoFault;
    end else begin
      status_expect = ResRepaired;
    end
  end

  always_comb begin
    copy_matches = (u_analyze.hdr_q == hdr_q);
    for (int p = 0; p < Np; p++) begin
      copy_matches = copy_matches && (u_analyze.fault_row_q[p] == parent_q[p].row) &&
          (u_analyze.fault_io_q[p] == parent_q[p].io) &&
          (u_analyze.fault_valid_q[p] == (parent_q[p].valid && !parent_q[p].line_only)) &&
          (u_analyze.parent_valid_q[p] == parent_q[p].valid) &&
          (u_analyze.row_must_q[p] == parent_q[p].row_must) &&
          (u_analyze.io_must_q[p] == parent_q[p].io_must);
    end
    for (int c = 0; c < Nc; c++) begin
      copy_matches = copy_matches && (u_analyze.fault_valid_q[Np+c] == child_q[c].valid);
      if (child_q[c].valid) begin
        copy_matches = copy_matches &&
            (u_analyze.fault_row_q[Np+c] == (child_q[c].on_row ?
                                             parent_q[child_q[c].parent].row : child_q[c].other)) &&
            (u_analyze.fault_io_q[Np+c] == (child_q[c].on_row ? child_q[c].other[IoW-1:0] :
                                            parent_q[child_q[c].parent].io)) &&
            (32'(child_q[c].parent) < Np) && parent_q[child_q[c].parent].valid &&
            !parent_q[child_q[c].parent].line_only;
      end
    end
    copy_matches = copy_matches && (32'(hdr_q.spares.ar) <= Rs) && (32'(hdr_q.spares.ac) <= Cs);
  end

`ifdef FORMAL
  // In the slot proof the analyzer's proved properties are assumed, and the
  // bank it is given is checked against its environment instead.
`ifdef SLOT_PROOF
`define BGW_PROVED(name, prop) name: assume property (@(posedge clk_i) init_q || (prop));
`define BGW_GIVEN(name, prop) name: assert property (@(posedge clk_i) init_q || (prop));
`else
`define BGW_PROVED(name, prop) name: assert property (@(posedge clk_i) init_q || (prop));
`define BGW_GIVEN(name, prop) name: assume property (@(posedge clk_i) init_q || (prop));
`endif

  // ---------------------------------------------------------------------------
  // Environment: a bank as collection presents it
  // ---------------------------------------------------------------------------
  logic          init_q = 1'b1;
  logic          held_q;
  bgw_bank_hdr_t hdr_in_q;
  bgw_parent_t   parent_in_q   [Np];
  bgw_child_t    child_in_q    [Nc];
  logic          bank_ok;

  always_ff @(posedge clk_i) begin
    init_q      <= 1'b0;
    held_q      <= bank_valid_i && !bank_release_o;
    hdr_in_q    <= bank_hdr_i;
    parent_in_q <= bank_parent_i;
    child_in_q  <= bank_child_i;
  end

  always_comb begin
    bank_ok = (32'(bank_hdr_i.spares.ar) <= Rs) && (32'(bank_hdr_i.spares.ac) <= Cs);
    for (int p = 0; p < Np; p++) begin
      bank_ok = bank_ok && (32'(bank_parent_i[p].row) < RowLimit) &&
          (32'(bank_parent_i[p].io) < IoLimit);
    end
    for (int c = 0; c < Nc; c++) begin
      bank_ok = bank_ok && (32'(bank_child_i[c].other) < (bank_child_i[c].on_row ? IoLimit : RowLimit));
      // A stored child belongs to a parent that holds a fault
      if (bank_child_i[c].valid) begin
        bank_ok = bank_ok && (32'(bank_child_i[c].parent) < Np) &&
            bank_parent_i[bank_child_i[c].parent].valid &&
            !bank_parent_i[bank_child_i[c].parent].line_only;
      end
    end
  end

  logic bank_still;

  assign bank_still = bank_valid_i && (bank_hdr_i == hdr_in_q) && (bank_parent_i == parent_in_q) &&
      (bank_child_i == child_in_q);

`ifndef SLOT_PROOF
  always_comb begin
    assume (rst_ni == !init_q);
  end
`endif

  `BGW_GIVEN(BankOk_A, !bank_valid_i || bank_ok)
  `BGW_GIVEN(BankStill_A, !held_q || bank_still)

  `BGW_PROVED(Nodes_A, !searching || nodes_sound)
  `BGW_PROVED(Best_A, !searching || best_sound)
  `BGW_PROVED(Load_A, !loaded || load_matches)
  `BGW_PROVED(Copy_A, !(loaded || (u_analyze.state_q == 2'd1)) ||
                           copy_matches)
  `BGW_PROVED(Release_A, (bank_release_o == (u_analyze.state_q == 2'd1)))
  `BGW_PROVED(ResultValid_A, (result_valid_o == ((u_analyze.state_q == 2'd3) &&
                                                 !u_analyze.finish_q)))
  `BGW_PROVED(Owed_A, (owed_q == (loaded ? 2'd1 : 2'd0)))
  `BGW_PROVED(Finish_A, !u_analyze.finish_q ||
                             ((u_analyze.state_q == 2'd3) &&
                              ((u_analyze.status_q != ResRepaired) ||
                               (u_analyze.root_uncov == '0))))
  `BGW_PROVED(HasBank_A, chk_has_bank)
  `BGW_PROVED(Macro_A, chk_macro)
  `BGW_PROVED(Rows_A, chk_rows)
  `BGW_PROVED(Ios_A, chk_ios)
  `BGW_PROVED(Covers_A, chk_covers)
  `BGW_PROVED(NoFault_A, chk_no_fault)
  `BGW_PROVED(Early_A, chk_early)
  `BGW_PROVED(Flagged_A, chk_flagged)
  `BGW_PROVED(Done_A, chk_done)
  `BGW_PROVED(Wait_A, wait_inv)

`ifndef SLOT_PROOF
  Repaired_C :
  cover property (@(posedge clk_i) !init_q && repaired && (rows_used == RowW'(2)) &&
                              (ios_used == RowW'(2)));
`endif

`undef BGW_PROVED
`undef BGW_GIVEN
`else
  // ---------------------------------------------------------------------------
  // Concurrent form for simulation
  // ---------------------------------------------------------------------------
  `BGW_ASSERT(HasBank_A, chk_has_bank, clk_i, rst_ni)
  `BGW_ASSERT(Macro_A, chk_macro, clk_i, rst_ni)
  `BGW_ASSERT(Rows_A, chk_rows, clk_i, rst_ni)
  `BGW_ASSERT(Ios_A, chk_ios, clk_i, rst_ni)
  `BGW_ASSERT(Covers_A, chk_covers, clk_i, rst_ni)
  `BGW_ASSERT(NoFault_A, chk_no_fault, clk_i, rst_ni)
  `BGW_ASSERT(Early_A, chk_early, clk_i, rst_ni)
  `BGW_ASSERT(Flagged_A, chk_flagged, clk_i, rst_ni)
  `BGW_ASSERT(Done_A, chk_done, clk_i, rst_ni)
  `BGW_ASSERT(Nodes_A, !searching || nodes_sound, clk_i, rst_ni)
  `BGW_ASSERT(Best_A, !searching || best_sound, clk_i, rst_ni)
  `BGW_ASSERT(Load_A, !loaded || load_matches, clk_i, rst_ni)
  `BGW_ASSERT(Copy_A, !(loaded || (u_analyze.state_q == 2'd1)) || copy_matches, clk_i, rst_ni)
  `BGW_ASSERT(Release_A, bank_release_o == (u_analyze.state_q == 2'd1), clk_i, rst_ni)
  `BGW_ASSERT(ResultValid_A, result_valid_o == ((u_analyze.state_q == 2'd3) && !u_analyze.finish_q),
              clk_i, rst_ni)
  `BGW_ASSERT(Owed_A, owed_q == (loaded ? 2'd1 : 2'd0), clk_i, rst_ni)
  `BGW_ASSERT(Finish_A, !u_analyze.finish_q || ((u_analyze.state_q == 2'd3) &&
      ((u_analyze.status_q != ResRepaired) || (u_analyze.root_uncov == '0))), clk_i, rst_ni)
  `BGW_ASSERT(Wait_A, wait_inv, clk_i, rst_ni)
`endif

endmodule
