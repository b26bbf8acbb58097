// =============================================================================
// bgw_collect.sv
// Fault collection into double-buffered parent and child CAMs
// =============================================================================

`include "bgw_assert.svh"

module bgw_collect
  import bgw_pkg::*;
  import bgw_collect_pkg::*;
#(
    parameter  int unsigned Rs = SpareRows,
    parameter  int unsigned Cs = SpareIos,
    localparam int unsigned Np = Rs + Cs,
    localparam int unsigned Nc = Rs * (Cs - 1) + Cs * (Rs - 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Fail report of this slot
    input bgw_fail_t fail_i,

    // Free spares of the next session, written into the idle bank
    input  logic        spares_valid_i,
    input  bgw_spares_t spares_i,
    output logic        idle_free_o,

    // Session end
    output logic eos_o,
    output logic eos_abort_o,

    // Frozen bank towards the analyzer
    output logic          bank_valid_o,
    output bgw_bank_hdr_t bank_hdr_o,
    output bgw_parent_t   bank_parent_o [Np],
    output bgw_child_t    bank_child_o  [Nc],
    input  logic          bank_release_i
);

  localparam int unsigned CntW = $clog2(Np + Nc + ReportIos + 1);
  localparam int unsigned LookupCopies = 2;
  localparam int unsigned ParentCopies = 4;
  localparam int unsigned ReadCopies = 3;

  // ---------------------------------------------------------------------------
  // Bank storage
  // ---------------------------------------------------------------------------
  bgw_bank_state_e                  state_q         [NumBanks];
  bgw_bank_hdr_t                    hdr_q           [NumBanks];
  bgw_parent_t                      parent_q        [NumBanks] [Np];
  logic            [        Nc-1:0] child_valid_q   [NumBanks];
  logic            [        Nc-1:0] child_on_row_q  [NumBanks];
  logic            [ParentIdxW-1:0] child_parent_q  [NumBanks] [Nc];
  logic            [      RowW-1:0] child_row_q     [NumBanks] [Nc];
  logic            [       IoW-1:0] child_io_q      [NumBanks] [Nc];
  logic                             first_frozen_q;
  logic                             has_open_q;
  logic                             open_idx_q;
  logic            [ReadCopies-1:0] open_read_q;
  logic                             present_idx_q;
  logic                             present_child_q;
  logic                             present_other_q;
  logic                             bank_dead_q;

  // ---------------------------------------------------------------------------
  // Bank state decode
  // ---------------------------------------------------------------------------
  logic            [  NumBanks-1:0] bank_free;
  logic            [  NumBanks-1:0] bank_pending;
  logic            [  NumBanks-1:0] bank_open;
  logic            [  NumBanks-1:0] bank_frozen;
  logic                             has_open;
  logic                             has_pending;
  logic                             open_idx;
  logic                             pending_idx;
  logic                             free_idx;
  logic                             present_idx;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      bank_free[b]    = state_q[b] == BankFree;
      bank_pending[b] = state_q[b] == BankPending;
      bank_open[b]    = state_q[b] == BankOpen;
      bank_frozen[b]  = state_q[b] == BankFrozen;
    end
  end

  assign has_open    = has_open_q;
  assign has_pending = |bank_pending;
  assign open_idx    = open_idx_q;
  assign pending_idx = bank_pending[1];
  assign free_idx    = !bank_free[0];
  assign present_idx = present_idx_q;

  // ---------------------------------------------------------------------------
  // Input stage
  // ---------------------------------------------------------------------------
  bgw_fail_t report_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_q <= '0;
    end else begin
      report_q <= fail_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Lookup stage
  // ---------------------------------------------------------------------------
  // The lookup reads the bank that will be open when the report reaches the
  // update stage, so a report right behind a marker already sees its new bank.
  logic                             b_valid_q;
  logic                             b_eos_q;
  logic                             b_abort_q;
  logic [        RowW-1:0]          b_row_q;
  logic [   ReportIos-1:0][IoW-1:0] b_io_q;
  logic [   ReportIos-1:0]          b_io_valid_q;

  logic                             lookup_idx;
  logic                             lookup_idx_d;
  logic                             lookup_idx_q;
  logic                             lookup_valid_q;
  logic [ParentCopies-1:0]          lookup_parent_q;
  logic [LookupCopies-1:0]          lookup_row_q;
  logic [LookupCopies-1:0]          lookup_io_q;
  logic                             lookup_fwd;
  logic [   ReportIos-1:0]          lookup_io_valid;

  assign lookup_idx = lookup_idx_q;
  assign lookup_fwd = b_valid_q && has_open && !b_eos_q;

  // Spares of the lookup bank, written before the bank opened
  logic [SpareCntW-1:0] lookup_ar;
  logic [SpareCntW-1:0] lookup_ac;

  assign lookup_ar = hdr_q[lookup_idx].spares.ar;
  assign lookup_ac = hdr_q[lookup_idx].spares.ac;

  always_comb begin
    for (int k = 0; k < ReportIos; k++) begin
      lookup_io_valid[k] = report_q.valid && (report_q.count > FailCountW'(k));
    end
  end

  // Entries of the lookup bank, each group of entries on its own copy of the
  // select
  bgw_parent_t            lookup_parent      [Np];
  logic        [  Nc-1:0] lookup_child_valid;
  logic        [RowW-1:0] lookup_child_row   [Nc];
  logic        [ IoW-1:0] lookup_child_io    [Nc];

  always_comb begin
    for (int j = 0; j < Np; j++) begin
      lookup_parent[j] = parent_q[lookup_parent_q[j%ParentCopies]][j];
    end
    lookup_child_valid = child_valid_q[lookup_valid_q];
    for (int c = 0; c < Nc; c++) begin
      lookup_child_row[c] = child_row_q[lookup_row_q[c%LookupCopies]][c];
      lookup_child_io[c]  = child_io_q[lookup_io_q[c%LookupCopies]][c];
    end
  end

  logic                                a_row_must;
  logic [ReportIos-1:0]                a_io_must;
  logic [ReportIos-1:0]                a_stored;
  logic [       Np-1:0]                a_par_row_hit;
  logic [ReportIos-1:0][       Np-1:0] a_par_io_hit;
  logic                                a_row_over;
  logic [     CntW-1:0]                a_row_count;
  logic [ReportIos-1:0][     CntW-1:0] a_io_count;
  logic [       Nc-1:0]                a_child_on_row;
  logic [ReportIos-1:0][       Nc-1:0] a_child_on_io;
  logic                                a_same_row;
  logic [ReportIos-1:0][ReportIos-1:0] a_same_io;
  logic [ReportIos-1:0]                a_cross_row;
  logic [ReportIos-1:0]                a_cross_io;

  bgw_collect_match #(
      .Np  (Np),
      .Nc  (Nc),
      .CntW(CntW)
  ) u_match (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .row_i          (report_q.row),
      .io_i           (report_q.io),
      .io_valid_i     (lookup_io_valid),
      .count_i        (report_q.count),
      .ac_i           (lookup_ac),
      .prev_valid_i   (lookup_fwd),
      .prev_row_i     (b_row_q),
      .prev_io_i      (b_io_q),
      .prev_io_valid_i(b_io_valid_q),
      .parent_i       (lookup_parent),
      .child_valid_i  (lookup_child_valid),
      .child_row_i    (lookup_child_row),
      .child_io_i     (lookup_child_io),
      .row_must_o     (a_row_must),
      .io_must_o      (a_io_must),
      .stored_o       (a_stored),
      .par_row_hit_o  (a_par_row_hit),
      .par_io_hit_o   (a_par_io_hit),
      .row_over_o     (a_row_over),
      .row_count_o    (a_row_count),
      .io_count_o     (a_io_count),
      .child_on_row_o (a_child_on_row),
      .child_on_io_o  (a_child_on_io),
      .same_row_o     (a_same_row),
      .same_io_o      (a_same_io),
      .cross_row_o    (a_cross_row),
      .cross_io_o     (a_cross_io)
  );

  logic                                b_row_must_q;
  logic [ReportIos-1:0]                b_io_must_q;
  logic [ReportIos-1:0]                b_stored_q;
  logic [       Np-1:0]                b_par_row_hit_q;
  logic [ReportIos-1:0][       Np-1:0] b_par_io_hit_q;
  logic [SpareCntW-1:0]                b_ar_q;
  logic [SpareCntW-1:0]                b_ac_q;
  logic                                b_row_over_q;
  logic [     CntW-1:0]                b_row_count_q;
  logic [ReportIos-1:0][     CntW-1:0] b_io_count_q;
  logic [       Nc-1:0]                b_child_on_row_q;
  logic [ReportIos-1:0][       Nc-1:0] b_child_on_io_q;
  logic                                b_same_row_q;
  logic [ReportIos-1:0][ReportIos-1:0] b_same_io_q;
  logic [ReportIos-1:0]                b_cross_row_q;
  logic [ReportIos-1:0]                b_cross_io_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q        <= 1'b0;
      b_eos_q          <= 1'b0;
      b_abort_q        <= 1'b0;
      b_row_q          <= '0;
      b_io_q           <= '0;
      b_io_valid_q     <= '0;
      b_row_must_q     <= 1'b0;
      b_io_must_q      <= '0;
      b_stored_q       <= '0;
      b_par_row_hit_q  <= '0;
      b_par_io_hit_q   <= '0;
      b_ar_q           <= '0;
      b_ac_q           <= '0;
      b_row_over_q     <= 1'b0;
      b_row_count_q    <= '0;
      b_io_count_q     <= '0;
      b_child_on_row_q <= '0;
      b_child_on_io_q  <= '0;
      b_same_row_q     <= 1'b0;
      b_same_io_q      <= '0;
      b_cross_row_q    <= '0;
      b_cross_io_q     <= '0;
    end else begin
      b_valid_q        <= report_q.valid;
      b_eos_q          <= report_q.eos;
      b_abort_q        <= report_q.eos && report_q.abort;
      b_row_q          <= report_q.row;
      b_io_q           <= report_q.io;
      b_io_valid_q     <= lookup_io_valid;
      b_row_must_q     <= a_row_must;
      b_io_must_q      <= a_io_must;
      b_stored_q       <= a_stored;
      b_par_row_hit_q  <= a_par_row_hit;
      b_par_io_hit_q   <= a_par_io_hit;
      b_ar_q           <= lookup_ar;
      b_ac_q           <= lookup_ac;
      b_row_over_q     <= a_row_over;
      b_row_count_q    <= a_row_count;
      b_io_count_q     <= a_io_count;
      b_child_on_row_q <= a_child_on_row;
      b_child_on_io_q  <= a_child_on_io;
      b_same_row_q     <= a_same_row;
      b_same_io_q      <= a_same_io;
      b_cross_row_q    <= a_cross_row;
      b_cross_io_q     <= a_cross_io;
    end
  end

  // ---------------------------------------------------------------------------
  // Update stage
  // ---------------------------------------------------------------------------
  logic                         bank_dead;
  logic                         update_valid;

  logic                         prev_commit_row_q;
  logic [ReportIos-1:0]         prev_commit_io_q;
  logic [ReportIos-1:0]         prev_stored_q;
  logic [ReportIos-1:0]         prev_new_parent_q;
  logic [       Np-1:0]         prev_parent_entry_q;
  logic [       Nc-1:0]         prev_child_touched_q;
  logic [ReportIos-1:0][Nc-1:0] prev_child_alloc_q;

  assign bank_dead    = bank_dead_q;
  assign update_valid = b_valid_q && has_open && !bank_dead;

  logic                                 d_commit_row;
  logic [ReportIos-1:0]                 d_commit_io;
  logic [ReportIos-1:0]                 d_keep;
  logic [ReportIos-1:0]                 d_new_parent;
  logic                                 d_parent_overflow;
  logic                                 d_child_overflow;
  logic                                 d_must_overflow;
  logic                                 d_overflow;
  logic [       Np-1:0]                 d_parent_alloc;
  logic [       Np-1:0]                 d_parent_line_only;
  logic [       Np-1:0]                 d_parent_set_row_must;
  logic [       Np-1:0]                 d_parent_set_io_must;
  logic [       Np-1:0][ ReportIos-1:0] d_parent_io_sel;
  logic [       Nc-1:0]                 d_child_free;
  logic [ReportIos-1:0][        Nc-1:0] d_child_alloc;
  logic [       Nc-1:0]                 d_child_on_row;
  logic [       Nc-1:0][ParentIdxW-1:0] d_child_parent;

  bgw_collect_decide #(
      .Np  (Np),
      .Nc  (Nc),
      .CntW(CntW)
  ) u_decide (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .report_valid_i       (update_valid),
      .io_valid_i           (b_io_valid_q),
      .ar_i                 (b_ar_q),
      .ac_i                 (b_ac_q),
      .row_must_i           (b_row_must_q),
      .io_must_i            (b_io_must_q),
      .stored_i             (b_stored_q),
      .par_row_hit_i        (b_par_row_hit_q),
      .par_io_hit_i         (b_par_io_hit_q),
      .row_over_i           (b_row_over_q),
      .row_count_i          (b_row_count_q),
      .io_count_i           (b_io_count_q),
      .child_on_row_i       (b_child_on_row_q),
      .child_on_io_i        (b_child_on_io_q),
      .same_row_i           (b_same_row_q),
      .same_io_i            (b_same_io_q),
      .cross_row_i          (b_cross_row_q),
      .cross_io_i           (b_cross_io_q),
      .prev_commit_row_i    (prev_commit_row_q),
      .prev_commit_io_i     (prev_commit_io_q),
      .prev_stored_i        (prev_stored_q),
      .prev_new_parent_i    (prev_new_parent_q),
      .prev_parent_entry_i  (prev_parent_entry_q),
      .prev_child_touched_i (prev_child_touched_q),
      .prev_child_alloc_i   (prev_child_alloc_q),
      .bank_i               (open_read_q),
      .parent_i             (parent_q),
      .child_valid_i        (child_valid_q),
      .commit_row_o         (d_commit_row),
      .commit_io_o          (d_commit_io),
      .keep_o               (d_keep),
      .new_parent_o         (d_new_parent),
      .parent_overflow_o    (d_parent_overflow),
      .child_overflow_o     (d_child_overflow),
      .must_overflow_o      (d_must_overflow),
      .overflow_o           (d_overflow),
      .parent_alloc_o       (d_parent_alloc),
      .parent_line_only_o   (d_parent_line_only),
      .parent_set_row_must_o(d_parent_set_row_must),
      .parent_set_io_must_o (d_parent_set_io_must),
      .parent_io_sel_o      (d_parent_io_sel),
      .child_free_o         (d_child_free),
      .child_alloc_o        (d_child_alloc),
      .child_on_row_o       (d_child_on_row),
      .child_parent_o       (d_child_parent)
  );

  logic          overflow;
  logic          apply;
  logic [Nc-1:0] child_alloc_any;

  assign overflow = d_overflow;
  assign apply    = update_valid && !overflow;

  always_comb begin
    child_alloc_any = '0;
    for (int k = 0; k < ReportIos; k++) begin
      child_alloc_any = child_alloc_any | d_child_alloc[k];
    end
  end

  // Outcome kept one cycle for the report behind. It is gated here with the
  // forwarding condition of that report, to keep the gate off the update path.
  logic forward;

  assign forward = apply && lookup_fwd;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_commit_row_q    <= 1'b0;
      prev_commit_io_q     <= '0;
      prev_stored_q        <= '0;
      prev_new_parent_q    <= '0;
      prev_parent_entry_q  <= '0;
      prev_child_touched_q <= '0;
      prev_child_alloc_q   <= '0;
    end else begin
      prev_commit_row_q    <= forward && d_commit_row;
      prev_commit_io_q     <= forward ? d_commit_io : '0;
      prev_stored_q        <= forward ? d_keep : '0;
      prev_new_parent_q    <= forward ? d_new_parent : '0;
      prev_parent_entry_q  <= forward ? (d_parent_alloc & ~d_parent_line_only) : '0;
      prev_child_touched_q <= forward ? (d_child_free | child_alloc_any) : '0;
      prev_child_alloc_q   <= forward ? d_child_alloc : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Bank state and contents
  // ---------------------------------------------------------------------------
  logic make_pending;
  logic open_pending;
  logic close_open;
  logic release_present;

  assign make_pending    = spares_valid_i && !has_pending && (|bank_free);
  assign open_pending    = has_pending && (b_eos_q || !has_open);
  assign close_open      = has_open && b_eos_q;
  assign release_present = bank_release_i && (|bank_frozen);

  bgw_bank_state_e state_d        [NumBanks];
  logic            first_frozen_d;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      state_d[b] = state_q[b];
    end
    first_frozen_d = first_frozen_q;
    if (release_present) begin
      state_d[present_idx] = BankFree;
    end
    if (close_open) begin
      state_d[open_idx] = b_abort_q ? BankFree : BankFrozen;
      if (!b_abort_q) begin
        first_frozen_d = !open_idx;
      end
    end
    if (open_pending) begin
      state_d[pending_idx] = BankOpen;
    end
    if (make_pending) begin
      state_d[free_idx] = BankPending;
    end
  end

  // The open, shown and lookup banks are decoded from the next state and
  // registered, to keep the decode off the paths behind their wide muxes.
  // The open bank has one copy for the reads of the update stage and one for
  // its writes, and the lookup and shown banks one copy per group of bank
  // fields, to share out the load of the selects. A bank that opens was
  // cleared when it was taken from free, so its overflow flags start low.
  logic [NumBanks-1:0] open_d;
  logic [NumBanks-1:0] frozen_d;
  logic [NumBanks-1:0] free_d;
  logic [NumBanks-1:0] waiting_d;
  logic                pending_d;
  logic                present_idx_d;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      open_d[b]    = state_d[b] == BankOpen;
      frozen_d[b]  = state_d[b] == BankFrozen;
      free_d[b]    = state_d[b] == BankFree;
      waiting_d[b] = state_d[b] == BankPending;
    end
  end

  assign pending_d     = state_d[1] == BankPending;
  assign present_idx_d = (&frozen_d) ? first_frozen_d : frozen_d[1];
  assign lookup_idx_d  = ((|open_d) && !report_q.eos) ? open_d[1] : pending_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int b = 0; b < NumBanks; b++) begin
        state_q[b] <= BankFree;
      end
      first_frozen_q  <= 1'b0;
      has_open_q      <= 1'b0;
      open_idx_q      <= 1'b0;
      open_read_q     <= '0;
      present_idx_q   <= 1'b0;
      present_child_q <= 1'b0;
      present_other_q <= 1'b0;
      bank_dead_q     <= 1'b0;
      lookup_idx_q    <= 1'b0;
      lookup_valid_q  <= 1'b0;
      lookup_parent_q <= '0;
      lookup_row_q    <= '0;
      lookup_io_q     <= '0;
    end else begin
      for (int b = 0; b < NumBanks; b++) begin
        state_q[b] <= state_d[b];
      end
      first_frozen_q  <= first_frozen_d;
      has_open_q      <= |open_d;
      open_idx_q      <= open_d[1];
      open_read_q     <= {ReadCopies{open_d[1]}};
      present_idx_q   <= present_idx_d;
      present_child_q <= present_idx_d;
      present_other_q <= present_idx_d;
      bank_dead_q     <= has_open && !close_open && (bank_dead || (update_valid && overflow));
      lookup_idx_q    <= lookup_idx_d;
      lookup_valid_q  <= lookup_idx_d;
      lookup_parent_q <= {ParentCopies{lookup_idx_d}};
      lookup_row_q    <= {LookupCopies{lookup_idx_d}};
      lookup_io_q     <= {LookupCopies{lookup_idx_d}};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int b = 0; b < NumBanks; b++) begin
        hdr_q[b]          <= '0;
        child_valid_q[b]  <= '0;
        child_on_row_q[b] <= '0;
        for (int j = 0; j < Np; j++) begin
          parent_q[b][j] <= '0;
        end
        for (int e = 0; e < Nc; e++) begin
          child_parent_q[b][e] <= '0;
          child_row_q[b][e]    <= '0;
          child_io_q[b][e]     <= '0;
        end
      end
    end else begin
      // Report into the open bank
      if (update_valid) begin
        hdr_q[open_idx].any_fault <= 1'b1;
      end
      if (update_valid && overflow) begin
        hdr_q[open_idx].parent_overflow <= d_parent_overflow;
        hdr_q[open_idx].child_overflow  <= d_child_overflow;
        hdr_q[open_idx].must_overflow   <= d_must_overflow;
      end
      if (apply) begin
        for (int j = 0; j < Np; j++) begin
          if (d_parent_alloc[j]) begin
            parent_q[open_idx][j].valid <= 1'b1;
            parent_q[open_idx][j].line_only <= d_parent_line_only[j];
            parent_q[open_idx][j].row       <= (d_parent_line_only[j] && !d_parent_set_row_must[j]) ?
                                               '0 : b_row_q;
            parent_q[open_idx][j].io <= '0;
            for (int k = 0; k < ReportIos; k++) begin
              if (d_parent_io_sel[j][k]) begin
                parent_q[open_idx][j].io <= b_io_q[k];
              end
            end
          end
          if (d_parent_set_row_must[j]) begin
            parent_q[open_idx][j].row_must <= 1'b1;
          end else if (d_parent_alloc[j]) begin
            parent_q[open_idx][j].row_must <= 1'b0;
          end
          if (d_parent_set_io_must[j]) begin
            parent_q[open_idx][j].io_must <= 1'b1;
          end else if (d_parent_alloc[j]) begin
            parent_q[open_idx][j].io_must <= 1'b0;
          end
        end
        for (int e = 0; e < Nc; e++) begin
          if (d_child_free[e]) begin
            child_valid_q[open_idx][e] <= 1'b0;
          end
          if (child_alloc_any[e]) begin
            child_valid_q[open_idx][e]  <= 1'b1;
            child_on_row_q[open_idx][e] <= d_child_on_row[e];
            child_parent_q[open_idx][e] <= d_child_parent[e];
            child_row_q[open_idx][e]    <= b_row_q;
            for (int k = 0; k < ReportIos; k++) begin
              if (d_child_alloc[k][e]) begin
                child_io_q[open_idx][e] <= b_io_q[k];
              end
            end
          end
        end
      end

      // Spares of the next session; a bank taken from free starts empty
      if (make_pending) begin
        hdr_q[free_idx]         <= '0;
        hdr_q[free_idx].spares  <= spares_i;
        child_valid_q[free_idx] <= '0;
        for (int j = 0; j < Np; j++) begin
          parent_q[free_idx][j] <= '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  logic eos_q;
  logic eos_abort_q;
  logic idle_free_q;
  logic bank_valid_q;

  // The offer and the bank valid are decodes of the bank state, registered
  // from its next value to keep the decode off the port paths. The offer is
  // for the repair unit to register its write on. Only that write ends it,
  // which keeps it good when the write arrives a cycle later, also with a
  // marker in flight.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eos_q        <= 1'b0;
      eos_abort_q  <= 1'b0;
      idle_free_q  <= 1'b1;
      bank_valid_q <= 1'b0;
    end else begin
      eos_q        <= b_eos_q;
      eos_abort_q  <= b_abort_q;
      idle_free_q  <= (|free_d) && !(|waiting_d);
      bank_valid_q <= |frozen_d;
    end
  end

  assign eos_o        = eos_q;
  assign eos_abort_o  = eos_abort_q;
  assign idle_free_o  = idle_free_q;
  assign bank_valid_o = bank_valid_q;
  assign bank_hdr_o   = hdr_q[present_idx];

  always_comb begin
    for (int j = 0; j < Np; j++) begin
      bank_parent_o[j] = parent_q[present_idx][j];
    end
    for (int e = 0; e < Nc; e++) begin
      bank_child_o[e].valid = child_valid_q[present_child_q][e];
      bank_child_o[e].on_row = child_on_row_q[present_child_q][e];
      bank_child_o[e].parent = child_parent_q[present_child_q][e];
      bank_child_o[e].other  = child_on_row_q[present_child_q][e] ?
                               RowW'(child_io_q[present_other_q][e]) :
                               child_row_q[present_other_q][e];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [NumBanks-1:0] lines_apart;
  logic [NumBanks-1:0] children_owned;
  logic [NumBanks-1:0] faults_unique;
  logic [NumBanks-1:0] children_uncommitted;
  logic [NumBanks-1:0] must_within_spares;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      int unsigned rows_must;
      int unsigned ios_must;
      lines_apart[b]          = 1'b1;
      children_owned[b]       = 1'b1;
      faults_unique[b]        = 1'b1;
      children_uncommitted[b] = 1'b1;
      rows_must               = 0;
      ios_must                = 0;
      for (int i = 0; i < Np; i++) begin
        automatic bgw_parent_t pi = parent_q[b][i];
        automatic logic row_i_held = pi.valid && (!pi.line_only || pi.row_must);
        automatic logic io_i_held = pi.valid && (!pi.line_only || pi.io_must);
        rows_must += (pi.valid && pi.row_must) ? 1 : 0;
        ios_must += (pi.valid && pi.io_must) ? 1 : 0;
        for (int j = i + 1; j < Np; j++) begin
          automatic bgw_parent_t pj = parent_q[b][j];
          if (row_i_held && pj.valid && (!pj.line_only || pj.row_must) && (pi.row == pj.row)) begin
            lines_apart[b] = 1'b0;
          end
          if (io_i_held && pj.valid && (!pj.line_only || pj.io_must) && (pi.io == pj.io)) begin
            lines_apart[b] = 1'b0;
          end
        end
      end
      for (int e = 0; e < Nc; e++) begin
        if (child_valid_q[b][e]) begin
          if (32'(child_parent_q[b][e]) >= Np) begin
            children_owned[b] = 1'b0;
          end
          for (int j = 0; j < Np; j++) begin
            automatic bgw_parent_t pj = parent_q[b][j];
            if ((32'(child_parent_q[b][e]) == j) &&
                (!pj.valid || pj.line_only ||
                 (child_on_row_q[b][e] && (child_row_q[b][e] != pj.row)) ||
                 (!child_on_row_q[b][e] && (child_io_q[b][e] != pj.io)))) begin
              children_owned[b] = 1'b0;
            end
            if (pj.valid && !pj.line_only && (pj.row == child_row_q[b][e]) &&
                (pj.io == child_io_q[b][e])) begin
              faults_unique[b] = 1'b0;
            end
            if (pj.valid && ((pj.row_must && (pj.row == child_row_q[b][e])) ||
                             (pj.io_must && (pj.io == child_io_q[b][e])))) begin
              children_uncommitted[b] = 1'b0;
            end
          end
          for (int f = e + 1; f < Nc; f++) begin
            if (child_valid_q[b][f] && (child_row_q[b][f] == child_row_q[b][e]) &&
                (child_io_q[b][f] == child_io_q[b][e])) begin
              faults_unique[b] = 1'b0;
            end
          end
        end
      end
      must_within_spares[b] = hdr_q[b].must_overflow ||
                              ((rows_must <= 32'(hdr_q[b].spares.ar)) &&
                               (ios_must <= 32'(hdr_q[b].spares.ac)));
    end
  end

  logic held_q;
  logic bank_held;
  logic report_ascending;
  logic [Nc-1:0] child_taken;
  logic [$bits(bgw_bank_hdr_t):0] bank_shown;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
    end else begin
      held_q <= bank_valid_o && !bank_release_i;
    end
  end

  assign bank_held   = bank_valid_o && held_q;
  assign bank_shown  = {bank_hdr_o, present_idx};
  assign child_taken = child_valid_q[open_idx] & ~d_child_free;

  always_comb begin
    report_ascending = 1'b1;
    for (int k = 1; k < ReportIos; k++) begin
      if ((fail_i.count > FailCountW'(k)) && (fail_i.io[k] <= fail_i.io[k-1])) begin
        report_ascending = 1'b0;
      end
    end
  end
`endif

  `BGW_ASSERT(OneOpenBank, $onehot0(bank_open), clk_i, rst_ni)
  `BGW_ASSERT(IdleFreeDecode, idle_free_q == ((|bank_free) && !has_pending), clk_i, rst_ni)
  `BGW_ASSERT(BankValidDecode, bank_valid_q == (|bank_frozen), clk_i, rst_ni)
  `BGW_ASSERT(OnePendingBank, $onehot0(bank_pending), clk_i, rst_ni)
  `BGW_ASSERT(OpenBank, {has_open_q, open_idx_q} == {|bank_open, bank_open[1]}, clk_i, rst_ni)
  `BGW_ASSERT(OpenBankCopy, open_read_q == {ReadCopies{open_idx_q}}, clk_i, rst_ni)
  `BGW_ASSERT(PresentBankCopy, {present_child_q, present_other_q} == {2{present_idx_q}}, clk_i,
              rst_ni)
  `BGW_ASSERT(
      DeadBank,
      has_open |-> (bank_dead_q == (hdr_q[open_idx].parent_overflow || hdr_q[open_idx].child_overflow || hdr_q[open_idx].must_overflow)),
      clk_i, rst_ni)
  `BGW_ASSERT(
      LookupBankCopy,
      {lookup_parent_q, lookup_valid_q, lookup_row_q, lookup_io_q} == {(ParentCopies + 2 * LookupCopies + 1) {lookup_idx_q}},
      clk_i, rst_ni)
  `BGW_ASSERT(PresentBank, present_idx_q == ((&bank_frozen) ? first_frozen_q : bank_frozen[1]),
              clk_i, rst_ni)
  `BGW_ASSERT(LookupBank, lookup_idx_q == ((has_open && !b_eos_q) ? open_idx : pending_idx), clk_i,
              rst_ni)
  `BGW_ASSERT(
      LookupSpares,
      update_valid |-> ({b_ar_q, b_ac_q} == {hdr_q[open_idx].spares.ar, hdr_q[open_idx].spares.ac}),
      clk_i, rst_ni)
  `BGW_ASSERT_KNOWN(BankStateKnown, {state_q[0], state_q[1]}, clk_i, rst_ni)
  `BGW_ASSERT(ParentsShareNoLine, &lines_apart, clk_i, rst_ni)
  `BGW_ASSERT(ChildHasParent, &children_owned, clk_i, rst_ni)
  `BGW_ASSERT(NoDuplicateFault, &faults_unique, clk_i, rst_ni)
  `BGW_ASSERT(NoChildOnMustLine, &children_uncommitted, clk_i, rst_ni)
  `BGW_ASSERT(MustWithinSpares, &must_within_spares, clk_i, rst_ni)
  `BGW_ASSERT(SparesOnlyWhenIdle, spares_valid_i |-> idle_free_o, clk_i, rst_ni)
  `BGW_ASSERT(IdleFreeHeld, (idle_free_o && !spares_valid_i) |=> idle_free_o, clk_i, rst_ni)
  `BGW_ASSERT(ReleaseOnlyWhenValid, bank_release_i |-> bank_valid_o, clk_i, rst_ni)
  `BGW_ASSERT(AbortOnlyWithEos, eos_abort_o |-> eos_o, clk_i, rst_ni)
  `BGW_ASSERT(BankStable, bank_held |-> $stable(bank_shown), clk_i, rst_ni)
  `BGW_ASSERT(ChildAllocFree, apply |-> ((child_alloc_any & child_taken) == '0), clk_i, rst_ni)
  `BGW_ASSUME(ReportIosAscending, fail_i.valid |-> report_ascending, clk_i, rst_ni)

endmodule
