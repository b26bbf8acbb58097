// =============================================================================
// bgw_collect_check.sv
// Collection banks hold every reported fault
// =============================================================================

`include "bgw_assert.svh"

module bgw_collect_check
  import bgw_pkg::*;
#(
    parameter int unsigned Rs       = 2,
    parameter int unsigned Cs       = 2,
    parameter int unsigned RowLimit = 16,
    parameter int unsigned IoLimit  = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input  bgw_fail_t     fail_i,
    input  logic          spares_valid_i,
    input  bgw_spares_t   spares_i,
    output logic          idle_free_o,
    output logic          bank_valid_o,
    output bgw_bank_hdr_t bank_hdr_o,
    output bgw_parent_t   bank_parent_o[Rs+Cs],
    output bgw_child_t    bank_child_o [Rs*(Cs-1)+Cs*(Rs-1)],
    input  logic          bank_release_i,

    // Watched fault, sampled in the first cycle under proof
    input logic [RowW-1:0] watch_row_i,
    input logic [ IoW-1:0] watch_io_i,

    output logic [31:0] checks_o,
    output logic [31:0] errors_o
);

  localparam int unsigned Np = Rs + Cs;
  localparam int unsigned Nc = Rs * (Cs - 1) + Cs * (Rs - 1);
  localparam int unsigned Depth = 4;
  localparam int unsigned RowBits = $clog2(RowLimit);
  localparam int unsigned IoBits = $clog2(IoLimit);
  localparam int unsigned SpareBits = $clog2(((Rs > Cs) ? Rs : Cs) + 1);
  localparam int unsigned MacroBits = 2;
  localparam int unsigned CntW = $clog2(Np + Nc + ReportIos + 1);

  // ---------------------------------------------------------------------------
  // Inputs cut to the proof's sizes
  // ---------------------------------------------------------------------------
  // Rows, I/Os, spares and macro numbers above the proof's range are tied to
  // zero, so the unit's upper address bits are constant and drop out of the
  // model. The stimulus of the simulator stays inside that range anyway.
  bgw_fail_t   fail;
  bgw_spares_t spares;

  always_comb begin
    fail     = fail_i;
    fail.row = RowW'(fail_i.row[RowBits-1:0]);
    for (int k = 0; k < ReportIos; k++) begin
      fail.io[k] = IoW'(fail_i.io[k][IoBits-1:0]);
    end
    spares       = '0;
    spares.macro = MacroW'(spares_i.macro[MacroBits-1:0]);
    spares.ar    = SpareCntW'(spares_i.ar[SpareBits-1:0]);
    spares.ac    = SpareCntW'(spares_i.ac[SpareBits-1:0]);
  end

  // ---------------------------------------------------------------------------
  // Design under proof
  // ---------------------------------------------------------------------------
  logic        eos;
  logic        eos_abort;
  bgw_parent_t bank_parent [Np];
  bgw_child_t  bank_child  [Nc];

  bgw_collect #(
      .Rs(Rs),
      .Cs(Cs)
  ) u_collect (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .fail_i        (fail),
      .spares_valid_i(spares_valid_i),
      .spares_i      (spares),
      .idle_free_o   (idle_free_o),
      .eos_o         (eos),
      .eos_abort_o   (eos_abort),
      .bank_valid_o  (bank_valid_o),
      .bank_hdr_o    (bank_hdr_o),
      .bank_parent_o (bank_parent),
      .bank_child_o  (bank_child),
      .bank_release_i(bank_release_i)
  );

  always_comb begin
    for (int p = 0; p < Np; p++) begin
      bank_parent_o[p] = bank_parent[p];
    end
    for (int c = 0; c < Nc; c++) begin
      bank_child_o[c] = bank_child[c];
    end
  end

  // ---------------------------------------------------------------------------
  // Watched fault
  // ---------------------------------------------------------------------------
  logic [RowW-1:0] watch_row;
  logic [ IoW-1:0] watch_io;

`ifdef FORMAL
  logic            init_q = 1'b1;
  logic [RowW-1:0] watch_row_q;
  logic [ IoW-1:0] watch_io_q;

  always_ff @(posedge clk_i) begin
    init_q      <= 1'b0;
    watch_row_q <= watch_row;
    watch_io_q  <= watch_io;
  end

  assign watch_row = init_q ? RowW'(watch_row_i[RowBits-1:0]) : watch_row_q;
  assign watch_io  = init_q ? IoW'(watch_io_i[IoBits-1:0]) : watch_io_q;
`else
  assign watch_row = RowW'(watch_row_i[RowBits-1:0]);
  assign watch_io  = IoW'(watch_io_i[IoBits-1:0]);
`endif

  // The reference follows fail_i two cycles late, in step with the unit's
  // update stage, so that its sessions line up with the banks.
  bgw_fail_t stream_d1_q;
  bgw_fail_t seen;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_d1_q <= '0;
      seen        <= '0;
    end else begin
      stream_d1_q <= fail;
      seen        <= stream_d1_q;
    end
  end

  // A count of 5 means more failing I/Os than the four listed, all above the
  // fourth, so the watched I/O counts as reported there too.
  logic report_hit;

  always_comb begin
    report_hit = 1'b0;
    for (int k = 0; k < ReportIos; k++) begin
      if ((seen.count > FailCountW'(k)) && (seen.io[k] == watch_io)) begin
        report_hit = 1'b1;
      end
    end
    if ((seen.count == FailCountW'(FailCountSat)) && (watch_io > seen.io[ReportIos-1])) begin
      report_hit = 1'b1;
    end
    report_hit = report_hit && seen.valid && (seen.row == watch_row);
  end

  // The watched row and I/O as lines of a report, for the committed lines
  logic row_hit;
  logic io_hit;

  always_comb begin
    io_hit = 1'b0;
    for (int k = 0; k < ReportIos; k++) begin
      if ((seen.count > FailCountW'(k)) && (seen.io[k] == watch_io)) begin
        io_hit = 1'b1;
      end
    end
    io_hit  = io_hit && seen.valid;
    row_hit = seen.valid && (seen.row == watch_row);
  end

  // ---------------------------------------------------------------------------
  // Sessions of the slot
  // ---------------------------------------------------------------------------
  // Each spares write prepares one session, and each marker closes the oldest
  // prepared one. A closed session waits for its bank's release.
  typedef struct packed {
    bgw_spares_t spares;
    logic        reported;
    logic        row_seen;
    logic        io_seen;
  } closed_t;

  bgw_spares_t [1:0]       prepared_q;
  logic        [1:0]       prepared_count_q;
  logic                    reported_q;
  logic                    row_seen_q;
  logic                    io_seen_q;
  closed_t     [Depth-1:0] closed_q;
  logic        [2:0]       closed_count_q;
  logic        [1:0]       arrived_count_q;

  logic    item;
  logic    marker;
  logic    close_normal;
  logic    reported_now;
  logic    row_seen_now;
  logic    io_seen_now;
  logic    result_take;
  closed_t closed_head;

  assign item         = fail.valid || fail.eos;
  assign marker       = seen.eos;
  assign close_normal = seen.eos && !seen.abort;
  assign reported_now = reported_q || report_hit;
  assign row_seen_now = row_seen_q || row_hit;
  assign io_seen_now  = io_seen_q || io_hit;
  assign result_take  = bank_release_i && bank_valid_o;
  assign closed_head  = closed_q[0];

  // Prepared sessions: a marker takes the oldest, a spares write adds one
  bgw_spares_t [      1:0] prepared_d;
  logic        [      1:0] prepared_count_d;
  closed_t     [Depth-1:0] closed_d;
  logic        [      2:0] closed_count_d;

  always_comb begin
    prepared_d       = prepared_q;
    prepared_count_d = prepared_count_q;
    if (marker && (prepared_count_d != '0)) begin
      prepared_d[0]    = prepared_d[1];
      prepared_count_d = prepared_count_d - 2'd1;
    end
    if (spares_valid_i && (prepared_count_d != 2'd2)) begin
      prepared_d[prepared_count_d[0]] = spares;
      prepared_count_d                = prepared_count_d + 2'd1;
    end
  end

  // Closed sessions: a release takes the oldest, a normal marker adds one
  always_comb begin
    closed_d       = closed_q;
    closed_count_d = closed_count_q;
    if (result_take && (closed_count_d != '0)) begin
      for (int i = 0; i < Depth - 1; i++) begin
        closed_d[i] = closed_d[i+1];
      end
      closed_d[Depth-1] = '0;
      closed_count_d    = closed_count_d - 3'd1;
    end
    if (close_normal && (closed_count_d < 3'(Depth))) begin
      closed_d[closed_count_d[1:0]].spares   = prepared_q[0];
      closed_d[closed_count_d[1:0]].reported = reported_now;
      closed_d[closed_count_d[1:0]].row_seen = row_seen_now;
      closed_d[closed_count_d[1:0]].io_seen  = io_seen_now;
      closed_count_d                         = closed_count_d + 3'd1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prepared_q       <= '0;
      prepared_count_q <= '0;
      reported_q       <= 1'b0;
      row_seen_q       <= 1'b0;
      io_seen_q        <= 1'b0;
      closed_q         <= '0;
      closed_count_q   <= '0;
      arrived_count_q  <= '0;
    end else begin
      // Sessions prepared as fail_i sees them
      arrived_count_q  <= arrived_count_q + {1'b0, spares_valid_i} -
          {1'b0, fail.eos && (arrived_count_q != '0)};
      prepared_q       <= prepared_d;
      prepared_count_q <= prepared_count_d;
      reported_q       <= marker ? 1'b0 : reported_now;
      row_seen_q       <= marker ? 1'b0 : row_seen_now;
      io_seen_q        <= marker ? 1'b0 : io_seen_now;
      closed_q         <= closed_d;
      closed_count_q   <= closed_count_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Bank checks
  // ---------------------------------------------------------------------------
  // The shown bank in full coordinates, as the analyzer reads it
  logic [RowW-1:0] entry_row  [Np+Nc];
  logic [ IoW-1:0] entry_io   [Np+Nc];
  logic [Np+Nc-1:0] entry_valid;
  logic [Np-1:0]    row_line;
  logic [Np-1:0]    io_line;

  always_comb begin
    for (int p = 0; p < Np; p++) begin
      entry_valid[p] = bank_parent[p].valid && !bank_parent[p].line_only;
      entry_row[p]   = bank_parent[p].row;
      entry_io[p]    = bank_parent[p].io;
      row_line[p]    = bank_parent[p].valid && bank_parent[p].row_must;
      io_line[p]     = bank_parent[p].valid && bank_parent[p].io_must;
    end
    for (int c = 0; c < Nc; c++) begin
      entry_valid[Np+c] = bank_child[c].valid;
      entry_row[Np+c]   = bank_child[c].on_row ? bank_parent[bank_child[c].parent].row :
          bank_child[c].other;
      entry_io[Np+c]    = bank_child[c].on_row ? bank_child[c].other[IoW-1:0] :
          bank_parent[bank_child[c].parent].io;
    end
  end

  logic held;
  logic owned;
  logic watched_entry;
  logic watched_twice;
  logic row_committed;
  logic io_committed;
  logic absorbed;

  always_comb begin
    held          = 1'b0;
    owned         = 1'b1;
    watched_entry = 1'b0;
    watched_twice = 1'b0;
    row_committed = 1'b0;
    io_committed  = 1'b0;
    absorbed      = 1'b1;
    for (int p = 0; p < Np; p++) begin
      row_committed = row_committed || (row_line[p] && (bank_parent[p].row == watch_row));
      io_committed  = io_committed || (io_line[p] && (bank_parent[p].io == watch_io));
    end
    for (int e = 0; e < Np + Nc; e++) begin
      if (entry_valid[e] && (entry_row[e] == watch_row) && (entry_io[e] == watch_io)) begin
        watched_twice = watched_twice || watched_entry;
        watched_entry = 1'b1;
      end
      // An entry on a committed line is a parent carrying its flag
      for (int p = 0; p < Np; p++) begin
        if (entry_valid[e] && (e != p) &&
            ((row_line[p] && (bank_parent[p].row == entry_row[e])) ||
             (io_line[p] && (bank_parent[p].io == entry_io[e])))) begin
          absorbed = 1'b0;
        end
      end
    end
    held = watched_entry || row_committed || io_committed;
    for (int c = 0; c < Nc; c++) begin
      if (bank_child[c].valid) begin
        owned = owned && (32'(bank_child[c].parent) < Np) &&
            bank_parent[bank_child[c].parent].valid &&
            !bank_parent[bank_child[c].parent].line_only;
      end
    end
  end

  logic dead;
  logic chk_has_session;
  logic chk_spares;
  logic chk_held;
  logic chk_only;
  logic chk_lines;
  logic chk_unique;
  logic chk_absorbed;
  logic chk_owned;
  logic chk_stable;
  logic chk_queue;

  // The shown bank holds still until it is released
  logic          shown_held_q;
  bgw_bank_hdr_t shown_hdr_q;
  bgw_parent_t   shown_parent_q [Np];
  bgw_child_t    shown_child_q  [Nc];
  logic          shown_same;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shown_held_q <= 1'b0;
    end else begin
      shown_held_q <= bank_valid_o && !bank_release_i;
    end
  end

  always_ff @(posedge clk_i) begin
    shown_hdr_q    <= bank_hdr_o;
    shown_parent_q <= bank_parent;
    shown_child_q  <= bank_child;
  end

  always_comb begin
    shown_same = bank_valid_o && (bank_hdr_o == shown_hdr_q);
    for (int p = 0; p < Np; p++) begin
      shown_same = shown_same && (bank_parent[p] == shown_parent_q[p]);
    end
    for (int c = 0; c < Nc; c++) begin
      shown_same = shown_same && (bank_child[c] == shown_child_q[c]);
    end
  end

  assign dead = bank_hdr_o.parent_overflow || bank_hdr_o.child_overflow ||
      bank_hdr_o.must_overflow;
  assign chk_has_session = !bank_valid_o || (closed_count_q != '0);
  assign chk_spares      = !bank_valid_o || (bank_hdr_o.spares == closed_head.spares);
  assign chk_held        = !bank_valid_o || !closed_head.reported || dead || held;
  assign chk_only        = !bank_valid_o || !watched_entry || closed_head.reported;
  assign chk_lines       = !bank_valid_o || ((!row_committed || closed_head.row_seen) &&
                                             (!io_committed || closed_head.io_seen));
  assign chk_unique      = !bank_valid_o || !watched_twice;
  assign chk_absorbed    = !bank_valid_o || absorbed;
  assign chk_owned       = !bank_valid_o || owned;
  assign chk_stable      = !shown_held_q || shown_same;
  assign chk_queue       = closed_count_q < 3'(Depth);

  // ---------------------------------------------------------------------------
  // Report format
  // ---------------------------------------------------------------------------
  // Interface specification, section 4.2
  function automatic logic well_formed_report(input bgw_fail_t report);
    logic well_formed;
    well_formed = 1'b1;
    if (report.valid) begin
      well_formed = well_formed && (report.count != '0) &&
          (report.count <= FailCountW'(FailCountSat)) && (32'(report.row) < RowLimit);
      for (int k = 0; k < ReportIos; k++) begin
        if (report.count > FailCountW'(k)) begin
          well_formed = well_formed && (32'(report.io[k]) < IoLimit);
          if (k > 0) begin
            well_formed = well_formed && (report.io[k] > report.io[k-1]);
          end
        end else begin
          well_formed = well_formed && (report.io[k] == '0);
        end
      end
      if (report.count == FailCountW'(FailCountSat)) begin
        well_formed = well_formed && (32'(report.io[ReportIos-1]) < IoLimit - 1);
      end
    end else begin
      well_formed = well_formed && (report.row == '0) && (report.count == '0) &&
          (report.io == '0);
    end
    if (report.abort) begin
      well_formed = well_formed && report.eos && !report.valid;
    end
    return well_formed;
  endfunction

  logic well_formed;

  assign well_formed = well_formed_report(fail);

  // ---------------------------------------------------------------------------
  // Decision straight from the open bank
  // ---------------------------------------------------------------------------
  // The update stage decides from a lookup one cycle old, corrected by the
  // registered outcome of the report ahead. The same decision taken from a
  // fresh lookup of the open bank, with nothing forwarded, must be equal.
  // This ties the forwarding registers to the bank contents.
  logic                  ref_bank;
  logic [ReportIos-1:0]  ref_io_valid;
  bgw_parent_t           ref_parent      [Np];
  logic [Nc-1:0]         ref_child_valid;
  logic [RowW-1:0]       ref_child_row   [Nc];
  logic [IoW-1:0]        ref_child_io    [Nc];
  bgw_spares_t           ref_spares;

  assign ref_bank   = u_collect.open_idx;
  assign ref_spares = u_collect.hdr_q[ref_bank].spares;

  always_comb begin
    for (int k = 0; k < ReportIos; k++) begin
      ref_io_valid[k] = seen.valid && (seen.count > FailCountW'(k));
    end
    for (int p = 0; p < Np; p++) begin
      ref_parent[p] = u_collect.parent_q[ref_bank][p];
    end
    ref_child_valid = u_collect.child_valid_q[ref_bank];
    for (int c = 0; c < Nc; c++) begin
      ref_child_row[c] = u_collect.child_row_q[ref_bank][c];
      ref_child_io[c]  = u_collect.child_io_q[ref_bank][c];
    end
  end

  logic                                r_row_must;
  logic [ReportIos-1:0]                r_io_must;
  logic [ReportIos-1:0]                r_stored;
  logic [       Np-1:0]                r_par_row_hit;
  logic [ReportIos-1:0][       Np-1:0] r_par_io_hit;
  logic                                r_row_over;
  logic [     CntW-1:0]                r_row_count;
  logic [ReportIos-1:0][     CntW-1:0] r_io_count;
  logic [       Nc-1:0]                r_child_on_row;
  logic [ReportIos-1:0][       Nc-1:0] r_child_on_io;
  logic                                r_same_row;
  logic [ReportIos-1:0][ReportIos-1:0] r_same_io;
  logic [ReportIos-1:0]                r_cross_row;
  logic [ReportIos-1:0]                r_cross_io;

  bgw_collect_match #(
      .Np  (Np),
      .Nc  (Nc),
      .CntW(CntW)
  ) u_ref_match (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .row_i          (seen.row),
      .io_i           (seen.io),
      .io_valid_i     (ref_io_valid),
      .count_i        (seen.count),
      .ac_i           (ref_spares.ac),
      .prev_valid_i   (1'b0),
      .prev_row_i     ('0),
      .prev_io_i      ('0),
      .prev_io_valid_i('0),
      .parent_i       (ref_parent),
      .child_valid_i  (ref_child_valid),
      .child_row_i    (ref_child_row),
      .child_io_i     (ref_child_io),
      .row_must_o     (r_row_must),
      .io_must_o      (r_io_must),
      .stored_o       (r_stored),
      .par_row_hit_o  (r_par_row_hit),
      .par_io_hit_o   (r_par_io_hit),
      .row_over_o     (r_row_over),
      .row_count_o    (r_row_count),
      .io_count_o     (r_io_count),
      .child_on_row_o (r_child_on_row),
      .child_on_io_o  (r_child_on_io),
      .same_row_o     (r_same_row),
      .same_io_o      (r_same_io),
      .cross_row_o    (r_cross_row),
      .cross_io_o     (r_cross_io)
  );

  logic                                 r_commit_row;
  logic [ReportIos-1:0]                 r_commit_io;
  logic [ReportIos-1:0]                 r_keep;
  logic [ReportIos-1:0]                 r_new_parent;
  logic                                 r_parent_overflow;
  logic                                 r_child_overflow;
  logic                                 r_must_overflow;
  logic                                 r_overflow;
  logic [       Np-1:0]                 r_parent_alloc;
  logic [       Np-1:0]                 r_parent_line_only;
  logic [       Np-1:0]                 r_parent_set_row_must;
  logic [       Np-1:0]                 r_parent_set_io_must;
  logic [       Np-1:0][ ReportIos-1:0] r_parent_io_sel;
  logic [       Nc-1:0]                 r_child_free;
  logic [ReportIos-1:0][        Nc-1:0] r_child_alloc;
  logic [       Nc-1:0]                 r_child_on_row_new;
  logic [       Nc-1:0][ParentIdxW-1:0] r_child_parent;

  bgw_collect_decide #(
      .Np  (Np),
      .Nc  (Nc),
      .CntW(CntW)
  ) u_ref_decide (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .report_valid_i       (u_collect.update_valid),
      .io_valid_i           (ref_io_valid),
      .ar_i                 (ref_spares.ar),
      .ac_i                 (ref_spares.ac),
      .row_must_i           (r_row_must),
      .io_must_i            (r_io_must),
      .stored_i             (r_stored),
      .par_row_hit_i        (r_par_row_hit),
      .par_io_hit_i         (r_par_io_hit),
      .row_over_i           (r_row_over),
      .row_count_i          (r_row_count),
      .io_count_i           (r_io_count),
      .child_on_row_i       (r_child_on_row),
      .child_on_io_i        (r_child_on_io),
      .same_row_i           (1'b0),
      .same_io_i            ('0),
      .cross_row_i          ('0),
      .cross_io_i           ('0),
      .prev_commit_row_i    (1'b0),
      .prev_commit_io_i     ('0),
      .prev_stored_i        ('0),
      .prev_new_parent_i    ('0),
      .prev_parent_entry_i  ('0),
      .prev_child_touched_i ('0),
      .prev_child_alloc_i   ('0),
      .bank_i               ({3{ref_bank}}),
      .parent_i             (u_collect.parent_q),
      .child_valid_i        (u_collect.child_valid_q),
      .commit_row_o         (r_commit_row),
      .commit_io_o          (r_commit_io),
      .keep_o               (r_keep),
      .new_parent_o         (r_new_parent),
      .parent_overflow_o    (r_parent_overflow),
      .child_overflow_o     (r_child_overflow),
      .must_overflow_o      (r_must_overflow),
      .overflow_o           (r_overflow),
      .parent_alloc_o       (r_parent_alloc),
      .parent_line_only_o   (r_parent_line_only),
      .parent_set_row_must_o(r_parent_set_row_must),
      .parent_set_io_must_o (r_parent_set_io_must),
      .parent_io_sel_o      (r_parent_io_sel),
      .child_free_o         (r_child_free),
      .child_alloc_o        (r_child_alloc),
      .child_on_row_o       (r_child_on_row_new),
      .child_parent_o       (r_child_parent)
  );

  logic [Nc-1:0] r_child_alloc_any;
  logic          same_children;
  logic          same_decision;

  always_comb begin
    r_child_alloc_any = '0;
    for (int k = 0; k < ReportIos; k++) begin
      r_child_alloc_any = r_child_alloc_any | r_child_alloc[k];
    end
    same_children = 1'b1;
    for (int c = 0; c < Nc; c++) begin
      if (r_child_alloc_any[c]) begin
        same_children = same_children &&
            (u_collect.d_child_on_row[c] == r_child_on_row_new[c]) &&
            (u_collect.d_child_parent[c] == r_child_parent[c]);
      end
    end
  end

  assign same_decision = !u_collect.update_valid || (same_children &&
      (u_collect.d_commit_row == r_commit_row) && (u_collect.d_commit_io == r_commit_io) &&
      (u_collect.d_keep == r_keep) && (u_collect.d_new_parent == r_new_parent) &&
      (u_collect.d_parent_overflow == r_parent_overflow) &&
      (u_collect.d_child_overflow == r_child_overflow) &&
      (u_collect.d_must_overflow == r_must_overflow) && (u_collect.d_overflow == r_overflow) &&
      (u_collect.d_parent_alloc == r_parent_alloc) &&
      (u_collect.d_parent_line_only == r_parent_line_only) &&
      (u_collect.d_parent_set_row_must == r_parent_set_row_must) &&
      (u_collect.d_parent_set_io_must == r_parent_set_io_must) &&
      (u_collect.d_parent_io_sel == r_parent_io_sel) &&
      (u_collect.d_child_free == r_child_free) && (u_collect.d_child_alloc == r_child_alloc));

  // ---------------------------------------------------------------------------
  // Induction invariants
  // ---------------------------------------------------------------------------
  // Sessions in the reference map onto the banks: the open bank is the oldest
  // prepared session, and the frozen banks are the closed ones, oldest first.
  logic [1:0] bank_held;
  logic [1:0] bank_entry_w;
  logic [1:0] bank_row_w;
  logic [1:0] bank_io_w;
  logic [1:0] bank_only;
  logic [1:0] bank_dead;
  logic [1:0] bank_sound;
  logic [1:0] bank_empty;
  logic [1:0] sound_range;
  logic [1:0] sound_apart;
  logic [1:0] sound_child;
  logic [1:0] sound_owned;

  for (genvar b = 0; b < 2; b++) begin : g_bank_inv
    always_comb begin
      bank_entry_w[b] = 1'b0;
      bank_row_w[b]   = 1'b0;
      bank_io_w[b]    = 1'b0;
      sound_range[b] = 1'b1;
      sound_apart[b] = 1'b1;
      sound_child[b] = 1'b1;
      sound_owned[b] = 1'b1;
      bank_empty[b] = (u_collect.child_valid_q[b] == '0) && !u_collect.hdr_q[b].any_fault &&
          !u_collect.hdr_q[b].parent_overflow && !u_collect.hdr_q[b].child_overflow &&
          !u_collect.hdr_q[b].must_overflow;
      bank_dead[b] = u_collect.hdr_q[b].parent_overflow || u_collect.hdr_q[b].child_overflow ||
          u_collect.hdr_q[b].must_overflow;
      for (int p = 0; p < Np; p++) begin
        if (u_collect.parent_q[b][p].valid) begin
          bank_empty[b] = 1'b0;
          if (!u_collect.parent_q[b][p].line_only &&
              (u_collect.parent_q[b][p].row == watch_row) &&
              (u_collect.parent_q[b][p].io == watch_io)) begin
            bank_entry_w[b] = 1'b1;
          end
          if (u_collect.parent_q[b][p].row_must && (u_collect.parent_q[b][p].row == watch_row)) begin
            bank_row_w[b] = 1'b1;
          end
          if (u_collect.parent_q[b][p].io_must && (u_collect.parent_q[b][p].io == watch_io)) begin
            bank_io_w[b] = 1'b1;
          end
        end
      end
      for (int i = 0; i < Np; i++) begin
        if (u_collect.parent_q[b][i].valid) begin
          sound_range[b] = sound_range[b] && (32'(u_collect.parent_q[b][i].row) < RowLimit) &&
              (32'(u_collect.parent_q[b][i].io) < IoLimit);
          for (int j = i + 1; j < Np; j++) begin
            if (u_collect.parent_q[b][j].valid) begin
              if ((!u_collect.parent_q[b][i].line_only || u_collect.parent_q[b][i].row_must) &&
                  (!u_collect.parent_q[b][j].line_only || u_collect.parent_q[b][j].row_must)) begin
                sound_apart[b] = sound_apart[b] &&
                    (u_collect.parent_q[b][i].row != u_collect.parent_q[b][j].row);
              end
              if ((!u_collect.parent_q[b][i].line_only || u_collect.parent_q[b][i].io_must) &&
                  (!u_collect.parent_q[b][j].line_only || u_collect.parent_q[b][j].io_must)) begin
                sound_apart[b] = sound_apart[b] &&
                    (u_collect.parent_q[b][i].io != u_collect.parent_q[b][j].io);
              end
            end
          end
        end
      end
      for (int c = 0; c < Nc; c++) begin
        if (u_collect.child_valid_q[b][c]) begin
          sound_range[b] = sound_range[b] && (32'(u_collect.child_row_q[b][c]) < RowLimit) &&
              (32'(u_collect.child_io_q[b][c]) < IoLimit);
          for (int p = 0; p < Np; p++) begin
            if (u_collect.parent_q[b][p].valid) begin
              sound_child[b] = sound_child[b] &&
                  !(u_collect.parent_q[b][p].row_must &&
                    (u_collect.parent_q[b][p].row == u_collect.child_row_q[b][c])) &&
                  !(u_collect.parent_q[b][p].io_must &&
                    (u_collect.parent_q[b][p].io == u_collect.child_io_q[b][c])) &&
                  !(!u_collect.parent_q[b][p].line_only &&
                    (u_collect.parent_q[b][p].row == u_collect.child_row_q[b][c]) &&
                    (u_collect.parent_q[b][p].io == u_collect.child_io_q[b][c]));
            end
          end
          for (int d = c + 1; d < Nc; d++) begin
            sound_child[b] = sound_child[b] && !(u_collect.child_valid_q[b][d] &&
                (u_collect.child_row_q[b][d] == u_collect.child_row_q[b][c]) &&
                (u_collect.child_io_q[b][d] == u_collect.child_io_q[b][c]));
          end
        end
      end
      for (int c = 0; c < Nc; c++) begin
        if (u_collect.child_valid_q[b][c]) begin
          if ((u_collect.child_row_q[b][c] == watch_row) &&
              (u_collect.child_io_q[b][c] == watch_io)) begin
            bank_entry_w[b] = 1'b1;
          end
          sound_owned[b] = sound_owned[b] && (32'(u_collect.child_parent_q[b][c]) < Np) &&
              u_collect.parent_q[b][u_collect.child_parent_q[b][c]].valid &&
              !u_collect.parent_q[b][u_collect.child_parent_q[b][c]].line_only &&
              (u_collect.child_on_row_q[b][c] ?
               (u_collect.child_row_q[b][c] ==
                u_collect.parent_q[b][u_collect.child_parent_q[b][c]].row) :
               (u_collect.child_io_q[b][c] ==
                u_collect.parent_q[b][u_collect.child_parent_q[b][c]].io)) &&
              (!u_collect.child_on_row_q[b][c] ||
               (u_collect.child_io_q[b][c][IoW-1:0] == u_collect.child_io_q[b][c]));
        end
      end
    end
  end

  assign bank_sound = sound_range & sound_apart & sound_child & sound_owned;
  assign bank_held  = bank_entry_w | bank_row_w | bank_io_w;

  function automatic logic bank_from(input logic b, input logic reported, input logic row_seen,
                                     input logic io_seen);
    return (!bank_entry_w[b] || reported) && (!bank_row_w[b] || row_seen) &&
        (!bank_io_w[b] || io_seen);
  endfunction

  logic [1:0] frozen_count;
  logic [1:0] live_count;
  logic       open_idx;
  logic       present_idx;
  logic       pending_idx;
  logic       in_flight;
  logic [2:0] stream_markers;
  logic       sessions_match;
  logic       open_matches;
  logic       pending_matches;
  logic       closed_matches;

  assign open_idx    = u_collect.open_idx;
  assign present_idx = u_collect.present_idx;
  assign pending_idx = u_collect.pending_idx;

  always_comb begin
    frozen_count = '0;
    live_count   = '0;
    for (int b = 0; b < 2; b++) begin
      frozen_count = frozen_count + 2'(u_collect.bank_frozen[b]);
      live_count   = live_count + 2'(u_collect.bank_open[b] || u_collect.bank_pending[b]);
    end
  end

  assign stream_markers = 3'(stream_d1_q.eos) + 3'(seen.eos);

  // Every spares value held anywhere was written from the input's range
  function automatic logic spares_ok(input logic [SpareCntW-1:0] ar,
                                     input logic [SpareCntW-1:0] ac);
    return (32'(ar) <= Rs) && (32'(ac) <= Cs);
  endfunction

  logic spares_in_range;
  logic fields_in_range;

  always_comb begin
    fields_in_range = 1'b1;
    for (int b = 0; b < 2; b++) begin
      for (int p = 0; p < Np; p++) begin
        fields_in_range = fields_in_range && (32'(u_collect.parent_q[b][p].row) < RowLimit) &&
            (32'(u_collect.parent_q[b][p].io) < IoLimit);
      end
      for (int c = 0; c < Nc; c++) begin
        fields_in_range = fields_in_range && (32'(u_collect.child_row_q[b][c]) < RowLimit) &&
            (32'(u_collect.child_io_q[b][c]) < IoLimit);
      end
    end
  end

  always_comb begin
    spares_in_range = spares_ok(u_collect.b_ar_q, u_collect.b_ac_q);
    for (int b = 0; b < 2; b++) begin
      spares_in_range = spares_in_range &&
          spares_ok(u_collect.hdr_q[b].spares.ar, u_collect.hdr_q[b].spares.ac) &&
          (u_collect.hdr_q[b].spares.macro < MacroW'(1 << MacroBits)) &&
          spares_ok(prepared_q[b].ar, prepared_q[b].ac);
    end
    for (int i = 0; i < Depth; i++) begin
      spares_in_range = spares_in_range && spares_ok(closed_q[i].spares.ar, closed_q[i].spares.ac);
    end
  end

  // Registered copies of the bank selects, of the open bank's flags and of the
  // port decodes
  logic copies_match;

  assign copies_match =
      ({u_collect.has_open_q, u_collect.open_idx_q} ==
       {|u_collect.bank_open, u_collect.bank_open[1]}) &&
      (u_collect.open_read_q == {3{u_collect.open_idx_q}}) &&
      ({u_collect.present_child_q, u_collect.present_other_q} == {2{u_collect.present_idx_q}}) &&
      (u_collect.present_idx_q == ((&u_collect.bank_frozen) ? u_collect.first_frozen_q :
                                   u_collect.bank_frozen[1])) &&
      ({u_collect.lookup_parent_q, u_collect.lookup_valid_q, u_collect.lookup_row_q,
        u_collect.lookup_io_q} == {9{u_collect.lookup_idx_q}}) &&
      (!u_collect.has_open || (u_collect.bank_dead_q == bank_dead[u_collect.open_idx_q])) &&
      (u_collect.idle_free_q == ((|u_collect.bank_free) && !u_collect.has_pending)) &&
      (u_collect.bank_valid_q == (|u_collect.bank_frozen));

  assign sessions_match = copies_match && !(&u_collect.bank_open) &&
      !(&u_collect.bank_pending) && spares_in_range && fields_in_range &&
      well_formed_report(stream_d1_q) && well_formed_report(seen) &&
      (!reported_q || u_collect.has_open) && (!row_seen_q || u_collect.has_open) &&
      (!io_seen_q || u_collect.has_open) &&
      (3'(prepared_count_q) == 3'(arrived_count_q) + stream_markers) &&
      (!(stream_d1_q.valid && !stream_d1_q.eos) || (arrived_count_q != '0)) &&
      (!(seen.valid && !seen.eos && !stream_d1_q.eos) || (arrived_count_q != '0)) &&
      (live_count == prepared_count_q) && (3'(frozen_count) == closed_count_q) &&
      ((stream_d1_q == u_collect.report_q)) &&
      (u_collect.lookup_idx == (((|u_collect.bank_open) && !u_collect.b_eos_q) ?
                                u_collect.bank_open[1] : u_collect.bank_pending[1])) &&
      (!(seen.valid || seen.eos) || u_collect.has_open) &&
      (seen.valid == u_collect.b_valid_q) && (seen.eos == u_collect.b_eos_q) &&
      (seen.row == u_collect.b_row_q) && (seen.io == u_collect.b_io_q) &&
      (ref_io_valid == u_collect.b_io_valid_q) &&
      ((seen.eos && seen.abort) == u_collect.b_abort_q) &&
      (!u_collect.update_valid || ({u_collect.b_ar_q, u_collect.b_ac_q} ==
                                    {ref_spares.ar, ref_spares.ac}));

  assign open_matches = !u_collect.has_open ||
      ((u_collect.hdr_q[open_idx].spares == prepared_q[0]) && bank_sound[open_idx] &&
       (!reported_q || bank_held[open_idx] || bank_dead[open_idx]) &&
       bank_from(open_idx, reported_q, row_seen_q, io_seen_q));

  assign pending_matches = !u_collect.has_pending ||
      ((u_collect.hdr_q[pending_idx].spares == prepared_q[u_collect.has_open]) &&
       bank_empty[pending_idx] && (!reported_q || u_collect.has_open) &&
       (!row_seen_q || u_collect.has_open) && (!io_seen_q || u_collect.has_open));

  assign closed_matches = (closed_count_q == '0) ||
      ((u_collect.hdr_q[present_idx].spares == closed_q[0].spares) && bank_sound[present_idx] &&
       (!closed_q[0].reported || bank_held[present_idx] || bank_dead[present_idx]) &&
       bank_from(present_idx, closed_q[0].reported, closed_q[0].row_seen, closed_q[0].io_seen) &&
       ((closed_count_q == 3'd1) ||
        ((u_collect.hdr_q[!present_idx].spares == closed_q[1].spares) &&
         bank_sound[!present_idx] &&
         (!closed_q[1].reported || bank_held[!present_idx] || bank_dead[!present_idx]) &&
         bank_from(!present_idx, closed_q[1].reported, closed_q[1].row_seen,
                   closed_q[1].io_seen))));

`ifdef FORMAL
  // In the slot proof collection's proved properties are assumed, and the
  // analyzer's releases are checked against this environment instead.
`ifdef SLOT_PROOF
`define BGW_PROVED(name, prop) name: assume property (@(posedge clk_i) init_q || (prop));
`define BGW_GIVEN(name, prop) name: assert property (@(posedge clk_i) init_q || (prop));
`else
`define BGW_PROVED(name, prop) name: assert property (@(posedge clk_i) init_q || (prop));
`define BGW_GIVEN(name, prop) name: assume property (@(posedge clk_i) init_q || (prop));
`endif

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  always_comb begin
    assume (rst_ni == !init_q);
    assume (well_formed);
    assume ((32'(watch_row) < RowLimit) && (32'(watch_io) < IoLimit));
    assume (32'(spares.ar) <= Rs);
    assume (32'(spares.ac) <= Cs);

    // A report or marker only within a prepared session
    if (item) begin
      assume (arrived_count_q != '0);
    end

    // One prepare per session, into a free bank: a second write would only
    // replace the spares of the bank still pending
    if (spares_valid_i) begin
      assume (idle_free_o && !u_collect.has_pending && (arrived_count_q != 2'd2));
    end
  end

  // The analyzer releases only a presented bank
  `BGW_GIVEN(ReleaseShown_A, !bank_release_i || bank_valid_o)

  `BGW_PROVED(Sessions_A, sessions_match)
  `BGW_PROVED(Forward_A, same_decision)
  `BGW_PROVED(OpenBank_A, open_matches)
  `BGW_PROVED(PendingBank_A, pending_matches)
  `BGW_PROVED(ClosedBanks_A, closed_matches)

  // ---------------------------------------------------------------------------
  // Proof obligations
  // ---------------------------------------------------------------------------
  `BGW_PROVED(HasSession_A, chk_has_session)
  `BGW_PROVED(Spares_A, chk_spares)
  `BGW_PROVED(Held_A, chk_held)
  `BGW_PROVED(Only_A, chk_only)
  `BGW_PROVED(Lines_A, chk_lines)
  `BGW_PROVED(Unique_A, chk_unique)
  `BGW_PROVED(Absorbed_A, chk_absorbed)
  `BGW_PROVED(Owned_A, chk_owned)
  `BGW_PROVED(Stable_A, chk_stable)
  `BGW_PROVED(Queue_A, chk_queue)

`ifndef SLOT_PROOF
  Held_C: cover property (@(posedge clk_i) !init_q && bank_valid_o && closed_head.reported &&
                          !dead && (closed_head.spares.ar != '0));
  Full_C: cover property (@(posedge clk_i) !init_q && bank_valid_o && !dead && (&entry_valid));
`endif

`undef BGW_PROVED
`undef BGW_GIVEN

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
    if (rst_ni && bank_valid_o && bank_release_i) begin
      checks_q <= checks_q + 32'd1;
    end
  end

  `define BGW_CHECK(name, prop) \
    name: assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
      else begin errors_q <= errors_q + 32'd1; $error("%m: assertion %s failed", `"name`"); end

  `BGW_CHECK(Sessions_A, sessions_match)
  `BGW_CHECK(Forward_A, u_collect.update_valid |-> same_decision)
  `BGW_CHECK(OpenBank_A, u_collect.has_open |-> open_matches)
  `BGW_CHECK(PendingBank_A, u_collect.has_pending |-> pending_matches)
  `BGW_CHECK(ClosedBanks_A, closed_count_q != '0 |-> closed_matches)
  `BGW_CHECK(HasSession_A, bank_valid_o |-> closed_count_q != '0)
  `BGW_CHECK(Spares_A, bank_valid_o |-> bank_hdr_o.spares == closed_head.spares)
  `BGW_CHECK(Held_A, bank_valid_o && closed_head.reported |-> dead || held)
  `BGW_CHECK(Only_A, bank_valid_o && watched_entry |-> closed_head.reported)
  `BGW_CHECK(Lines_A, bank_valid_o |-> chk_lines)
  `BGW_CHECK(Unique_A, bank_valid_o |-> !watched_twice)
  `BGW_CHECK(Absorbed_A, bank_valid_o |-> absorbed)
  `BGW_CHECK(Owned_A, bank_valid_o |-> owned)
  `BGW_CHECK(Stable_A, shown_held_q |-> shown_same)
  `BGW_CHECK(Queue_A, closed_count_q < 3'(Depth))

  `undef BGW_CHECK

  assign checks_o = checks_q;
  assign errors_o = errors_q;
`endif

endmodule
