// =============================================================================
// bgw_signature_check.sv
// Signature soundness of collection and analysis
// =============================================================================

`include "bgw_assert.svh"

module bgw_signature_check
  import bgw_pkg::*;
#(
    parameter int unsigned Rs       = 2,
    parameter int unsigned Cs       = 2,
    parameter int unsigned RowLimit = 16,
    parameter int unsigned IoLimit  = 8,
    parameter int unsigned Bound    = 160
) (
    input logic clk_i,
    input logic rst_ni,

    // Slot traffic
    input  bgw_fail_t   fail_i,
    input  logic        spares_valid_i,
    input  bgw_spares_t spares_i,
    output logic        idle_free_o,
    output logic        result_valid_o,
    output bgw_result_t result_o,
    input  logic        result_ready_i,

    // Watched fault, sampled in the first cycle under proof
    input logic [RowW-1:0] watch_row_i,
    input logic [ IoW-1:0] watch_io_i,

    output logic [31:0] checks_o,
    output logic [31:0] errors_o
);

  localparam int unsigned Np = Rs + Cs;
  localparam int unsigned Nc = Rs * (Cs - 1) + Cs * (Rs - 1);
  localparam int unsigned TimerW = $clog2(Bound + 2);

  // ---------------------------------------------------------------------------
  // Collection and analysis with their own checks
  // ---------------------------------------------------------------------------
  logic          bank_valid;
  bgw_bank_hdr_t bank_hdr;
  bgw_parent_t   bank_parent  [Np];
  bgw_child_t    bank_child   [Nc];
  logic          bank_release;
  logic [31:0]   collect_checks;
  logic [31:0]   collect_errors;

  bgw_collect_check #(
      .Rs      (Rs),
      .Cs      (Cs),
      .RowLimit(RowLimit),
      .IoLimit (IoLimit)
  ) u_collect_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .fail_i        (fail_i),
      .spares_valid_i(spares_valid_i),
      .spares_i      (spares_i),
      .idle_free_o   (idle_free_o),
      .bank_valid_o  (bank_valid),
      .bank_hdr_o    (bank_hdr),
      .bank_parent_o (bank_parent),
      .bank_child_o  (bank_child),
      .bank_release_i(bank_release),
      .watch_row_i   (watch_row_i),
      .watch_io_i    (watch_io_i),
      .checks_o      (collect_checks),
      .errors_o      (collect_errors)
  );

  bgw_analyze_check #(
      .Rs      (Rs),
      .Cs      (Cs),
      .RowLimit(RowLimit),
      .IoLimit (IoLimit)
  ) u_analyze_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .bank_valid_i  (bank_valid),
      .bank_hdr_i    (bank_hdr),
      .bank_parent_i (bank_parent),
      .bank_child_i  (bank_child),
      .bank_release_o(bank_release),
      .result_valid_o(result_valid_o),
      .result_o      (result_o),
      .result_ready_i(result_ready_i)
  );

  logic [RowW-1:0] watch_row;
  logic [ IoW-1:0] watch_io;

  assign watch_row = u_collect_check.watch_row;
  assign watch_io  = u_collect_check.watch_io;

  // ---------------------------------------------------------------------------
  // Session under analysis
  // ---------------------------------------------------------------------------
  // The analyzer takes the shown bank, which belongs to the oldest closed
  // session of collection's reference, and owes that session its result.
  typedef struct packed {
    bgw_spares_t spares;
    logic        reported;
    logic        row_seen;
    logic        io_seen;
  } session_t;

  logic     capture;
  logic     result_take;
  logic     held_valid_q;
  session_t held_q;

  assign capture     = u_analyze_check.u_analyze.capture;
  assign result_take = result_valid_o && result_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
    end else if (capture) begin
      held_valid_q <= 1'b1;
    end else if (result_take) begin
      held_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (capture) begin
      held_q <= u_collect_check.closed_head;
    end
  end

  // Sessions waiting for their result, and the cycles without one
  logic              waiting;
  logic [TimerW-1:0] timer_q;

  assign waiting = held_valid_q || (u_collect_check.closed_count_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_q <= '0;
    end else if (result_valid_o || !waiting) begin
      timer_q <= '0;
    end else if (timer_q != '1) begin
      timer_q <= timer_q + TimerW'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Result checks
  // ---------------------------------------------------------------------------
  logic [SpareCntW:0] rows_used;
  logic [SpareCntW:0] ios_used;
  logic               covered;
  logic               repaired;
  logic               early;

  always_comb begin
    rows_used = '0;
    ios_used  = '0;
    covered   = 1'b0;
    for (int k = 0; k < SpareRows; k++) begin
      rows_used = rows_used + (SpareCntW + 1)'(result_o.row_en[k]);
      covered   = covered | (result_o.row_en[k] && (result_o.rows[k] == watch_row));
    end
    for (int k = 0; k < SpareIos; k++) begin
      ios_used = ios_used + (SpareCntW + 1)'(result_o.io_en[k]);
      covered  = covered | (result_o.io_en[k] && (result_o.ios[k] == watch_io));
    end
  end

  assign repaired = result_valid_o && (result_o.status == ResRepaired);
  assign early = result_valid_o && ((result_o.status == ResIrrParent) ||
                                    (result_o.status == ResIrrChild) ||
                                    (result_o.status == ResIrrMust));

  // Overflow flags and committed lines of the bank the session froze, as the
  // analyzer took it
  logic               flagged;
  logic [SpareCntW:0] must_rows;
  logic [SpareCntW:0] must_ios;

  assign flagged   = u_analyze_check.flagged;
  assign must_rows = u_analyze_check.must_rows;
  assign must_ios  = u_analyze_check.must_ios;

  logic chk_has_session;
  logic chk_order;
  logic chk_rows;
  logic chk_ios;
  logic chk_covers;
  logic chk_no_fault;
  logic chk_early;
  logic chk_overflow;
  logic chk_progress;

  assign chk_has_session = !result_valid_o || held_valid_q;
  assign chk_order = !result_valid_o || (result_o.macro == held_q.spares.macro);
  assign chk_rows = !repaired || (rows_used <= (SpareCntW + 1)'(held_q.spares.ar));
  assign chk_ios = !repaired || (ios_used <= (SpareCntW + 1)'(held_q.spares.ac));
  assign chk_covers = !repaired || !held_q.reported || covered;
  assign chk_no_fault = !(result_valid_o && (result_o.status == ResNoFault)) || !held_q.reported;
  assign chk_early = !early || flagged || (must_rows > (SpareCntW + 1)'(held_q.spares.ar)) ||
      (must_ios > (SpareCntW + 1)'(held_q.spares.ac));
  assign chk_overflow = !result_valid_o || !flagged || early;
  assign chk_progress = 32'(timer_q) <= Bound;

  // ---------------------------------------------------------------------------
  // Induction invariants
  // ---------------------------------------------------------------------------
  // The session held matches the analyzer's copy of its bank, and the wait
  // for a result follows the analyzer's own wait.
  logic [RowW-1:0] copy_row  [Np+Nc];
  logic [ IoW-1:0] copy_io   [Np+Nc];
  logic [Np+Nc-1:0] copy_valid;
  logic             copy_held;

  always_comb begin
    for (int p = 0; p < Np; p++) begin
      copy_valid[p] = u_analyze_check.parent_q[p].valid && !u_analyze_check.parent_q[p].line_only;
      copy_row[p]   = u_analyze_check.parent_q[p].row;
      copy_io[p]    = u_analyze_check.parent_q[p].io;
    end
    for (int c = 0; c < Nc; c++) begin
      copy_valid[Np+c] = u_analyze_check.child_q[c].valid;
      copy_row[Np+c] = u_analyze_check.child_q[c].on_row ?
          u_analyze_check.parent_q[u_analyze_check.child_q[c].parent].row :
          u_analyze_check.child_q[c].other;
      copy_io[Np+c] = u_analyze_check.child_q[c].on_row ?
          u_analyze_check.child_q[c].other[IoW-1:0] :
          u_analyze_check.parent_q[u_analyze_check.child_q[c].parent].io;
    end
    copy_held = 1'b0;
    for (int e = 0; e < Np + Nc; e++) begin
      copy_held = copy_held ||
          (copy_valid[e] && (copy_row[e] == watch_row) && (copy_io[e] == watch_io));
    end
    for (int p = 0; p < Np; p++) begin
      copy_held = copy_held || (u_analyze_check.parent_q[p].valid &&
                                ((u_analyze_check.parent_q[p].row_must &&
                                  (u_analyze_check.parent_q[p].row == watch_row)) ||
                                 (u_analyze_check.parent_q[p].io_must &&
                                  (u_analyze_check.parent_q[p].io == watch_io))));
    end
  end

  logic analyzer_busy;
  logic held_matches;
  logic timer_matches;

  assign analyzer_busy = u_analyze_check.u_analyze.state_q != 2'd0;

  assign held_matches = (held_valid_q == analyzer_busy) &&
      (!held_valid_q || ((u_analyze_check.hdr_q.spares == held_q.spares) &&
                         (!held_q.reported || flagged || copy_held)));

  assign timer_matches = analyzer_busy ? (32'(timer_q) <= 32'(u_analyze_check.wait_q) + 2) :
      (32'(timer_q) <= 1);

`ifdef FORMAL
  // ---------------------------------------------------------------------------
  // Proof obligations
  // ---------------------------------------------------------------------------
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  Held_A: assert property (@(posedge clk_i) init_q || held_matches);
  Timer_A: assert property (@(posedge clk_i) init_q || timer_matches);

  HasSession_A: assert property (@(posedge clk_i) init_q || chk_has_session);
  Order_A: assert property (@(posedge clk_i) init_q || chk_order);
  Rows_A: assert property (@(posedge clk_i) init_q || chk_rows);
  Ios_A: assert property (@(posedge clk_i) init_q || chk_ios);
  Covers_A: assert property (@(posedge clk_i) init_q || chk_covers);
  NoFault_A: assert property (@(posedge clk_i) init_q || chk_no_fault);
  Early_A: assert property (@(posedge clk_i) init_q || chk_early);
  Overflow_A: assert property (@(posedge clk_i) init_q || chk_overflow);
  Progress_A: assert property (@(posedge clk_i) init_q || chk_progress);

  Repaired_C: cover property (@(posedge clk_i) !init_q && repaired && held_q.reported &&
                              (rows_used != '0) && (ios_used != '0));

  assign checks_o = '0;
  assign errors_o = '0;
`else
  // ---------------------------------------------------------------------------
  // Concurrent form for simulation
  // ---------------------------------------------------------------------------
  // Counters read by the testbench, so a failed check fails the test
  logic [31:0] checks_q = '0;
  logic [31:0] errors_q = '0;

  always @(posedge clk_i) begin
    if (rst_ni && result_take) begin
      checks_q <= checks_q + 32'd1;
    end
  end

  `define BGW_CHECK(name, prop) \
    name: assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
      else begin errors_q <= errors_q + 32'd1; $error("%m: assertion %s failed", `"name`"); end

  `BGW_CHECK(Held_A, held_matches)
  `BGW_CHECK(Timer_A, timer_matches)
  `BGW_CHECK(HasSession_A, result_valid_o |-> held_valid_q)
  `BGW_CHECK(Order_A, result_valid_o |-> result_o.macro == held_q.spares.macro)
  `BGW_CHECK(Rows_A, repaired |-> rows_used <= (SpareCntW + 1)'(held_q.spares.ar))
  `BGW_CHECK(Ios_A, repaired |-> ios_used <= (SpareCntW + 1)'(held_q.spares.ac))
  `BGW_CHECK(Covers_A, repaired && held_q.reported |-> covered)
  `BGW_CHECK(NoFault_A, result_valid_o && result_o.status == ResNoFault |-> !held_q.reported)
  `BGW_CHECK(Early_A, early |-> chk_early)
  `BGW_CHECK(Overflow_A, result_valid_o && flagged |-> early)
  `BGW_CHECK(Progress_A, waiting && !result_valid_o |-> ##[0:Bound] result_valid_o)

  `undef BGW_CHECK

  assign checks_o = checks_q + collect_checks;
  assign errors_o = errors_q + collect_errors;
`endif

endmodule
