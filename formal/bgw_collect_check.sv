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
    input  logic          bank_release_i,

    // Watched fault, sampled in the first cycle under proof
    input logic [RowW-1:0] watch_row_i,
    input logic [ IoW-1:0] watch_io_i
);

  localparam int unsigned Np = Rs + Cs;
  localparam int unsigned Nc = Rs * (Cs - 1) + Cs * (Rs - 1);
  localparam int unsigned Depth = 4;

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
      .fail_i        (fail_i),
      .spares_valid_i(spares_valid_i),
      .spares_i      (spares_i),
      .idle_free_o   (idle_free_o),
      .eos_o         (eos),
      .eos_abort_o   (eos_abort),
      .bank_valid_o  (bank_valid_o),
      .bank_hdr_o    (bank_hdr_o),
      .bank_parent_o (bank_parent),
      .bank_child_o  (bank_child),
      .bank_release_i(bank_release_i)
  );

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

  assign watch_row = init_q ? watch_row_i : watch_row_q;
  assign watch_io  = init_q ? watch_io_i : watch_io_q;
`else
  assign watch_row = watch_row_i;
  assign watch_io  = watch_io_i;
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
      stream_d1_q <= fail_i;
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

  // ---------------------------------------------------------------------------
  // Sessions of the slot
  // ---------------------------------------------------------------------------
  // Each spares write prepares one session, and each marker closes the oldest
  // prepared one. A closed session waits for its bank's release.
  typedef struct packed {
    bgw_spares_t spares;
    logic        reported;
  } closed_t;

  bgw_spares_t [1:0]       prepared_q;
  logic        [1:0]       prepared_count_q;
  logic                    reported_q;
  closed_t     [Depth-1:0] closed_q;
  logic        [2:0]       closed_count_q;
  logic        [1:0]       arrived_count_q;

  logic    item;
  logic    marker;
  logic    close_normal;
  logic    reported_now;
  logic    result_take;
  closed_t closed_head;

  assign item         = fail_i.valid || fail_i.eos;
  assign marker       = seen.eos;
  assign close_normal = seen.eos && !seen.abort;
  assign reported_now = reported_q || report_hit;
  assign result_take  = bank_release_i && bank_valid_o;
  assign closed_head  = closed_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prepared_q       <= '0;
      prepared_count_q <= '0;
      reported_q       <= 1'b0;
      closed_q         <= '0;
      closed_count_q   <= '0;
      arrived_count_q  <= '0;
    end else begin
      // prepared sessions as fail_i sees them
      arrived_count_q <= arrived_count_q + {1'b0, spares_valid_i} -
          {1'b0, fail_i.eos && (arrived_count_q != '0)};

      // prepared sessions
      begin
        bgw_spares_t [1:0] prepared;
        logic [1:0] count;
        prepared = prepared_q;
        count    = prepared_count_q;
        if (marker && (count != '0)) begin
          prepared[0] = prepared[1];
          count       = count - 2'd1;
        end
        if (spares_valid_i && (count != 2'd2)) begin
          prepared[count[0]] = spares_i;
          count              = count + 2'd1;
        end
        prepared_q       <= prepared;
        prepared_count_q <= count;
      end

      reported_q <= marker ? 1'b0 : reported_now;

      // closed sessions waiting for analysis
      begin
        closed_t [Depth-1:0] closed;
        logic [2:0] count;
        closed = closed_q;
        count  = closed_count_q;
        if (result_take && (count != '0)) begin
          for (int i = 0; i < Depth - 1; i++) begin
            closed[i] = closed[i+1];
          end
          closed[Depth-1] = '0;
          count           = count - 3'd1;
        end
        if (close_normal && (count < 3'(Depth))) begin
          closed[count[1:0]].spares   = prepared_q[0];
          closed[count[1:0]].reported = reported_now;
          count                       = count + 3'd1;
        end
        closed_q       <= closed;
        closed_count_q <= count;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bank checks
  // ---------------------------------------------------------------------------
  logic held;
  logic owned;

  always_comb begin
    held  = 1'b0;
    owned = 1'b1;
    for (int p = 0; p < Np; p++) begin
      if (bank_parent[p].valid) begin
        if (!bank_parent[p].line_only && (bank_parent[p].row == watch_row) &&
            (bank_parent[p].io == watch_io)) begin
          held = 1'b1;
        end
        if (bank_parent[p].row_must && (bank_parent[p].row == watch_row)) begin
          held = 1'b1;
        end
        if (bank_parent[p].io_must && (bank_parent[p].io == watch_io)) begin
          held = 1'b1;
        end
      end
    end
    for (int c = 0; c < Nc; c++) begin
      if (bank_child[c].valid) begin
        logic [RowW-1:0] row;
        logic [ IoW-1:0] io;
        row = bank_child[c].on_row ? bank_parent[bank_child[c].parent].row : bank_child[c].other;
        io  = bank_child[c].on_row ? bank_child[c].other[IoW-1:0] :
            bank_parent[bank_child[c].parent].io;
        if ((row == watch_row) && (io == watch_io)) begin
          held = 1'b1;
        end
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
  logic chk_owned;
  logic chk_queue;

  assign dead = bank_hdr_o.parent_overflow || bank_hdr_o.child_overflow ||
      bank_hdr_o.must_overflow;
  assign chk_has_session = !bank_valid_o || (closed_count_q != '0);
  assign chk_spares      = !bank_valid_o || (bank_hdr_o.spares == closed_head.spares);
  assign chk_held        = !bank_valid_o || !closed_head.reported || dead || held;
  assign chk_owned       = !bank_valid_o || owned;
  assign chk_queue       = closed_count_q < 3'(Depth);

`ifdef FORMAL
  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // Report format of the interface specification, section 4.2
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

  assign well_formed = well_formed_report(fail_i);

  always_comb begin
    assume (rst_ni == !init_q);
    assume (well_formed);
    assume ((32'(watch_row) < RowLimit) && (32'(watch_io) < IoLimit));
    assume (32'(spares_i.ar) <= Rs);
    assume (32'(spares_i.ac) <= Cs);

    // A report or marker only within a prepared session
    if (item) begin
      assume (arrived_count_q != '0);
    end

    // One prepare per session, into a free bank: a second write would only
    // replace the spares of the bank still pending
    if (spares_valid_i) begin
      assume (idle_free_o && !u_collect.has_pending && (arrived_count_q != 2'd2));
    end

    // The analyzer releases only a presented bank
    if (bank_release_i) begin
      assume (bank_valid_o);
    end
  end

  // ---------------------------------------------------------------------------
  // Induction invariants
  // ---------------------------------------------------------------------------
  // Sessions in the reference map onto the banks: the open bank is the oldest
  // prepared session, and the frozen banks are the closed ones, oldest first.
  logic [1:0] bank_held;
  logic [1:0] bank_dead;
  logic [1:0] bank_sound;
  logic [1:0] bank_empty;
  logic [1:0] sound_range;
  logic [1:0] sound_apart;
  logic [1:0] sound_child;
  logic [1:0] sound_owned;

  for (genvar b = 0; b < 2; b++) begin : g_bank_inv
    always_comb begin
      bank_held[b]   = 1'b0;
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
            bank_held[b] = 1'b1;
          end
          if (u_collect.parent_q[b][p].row_must && (u_collect.parent_q[b][p].row == watch_row)) begin
            bank_held[b] = 1'b1;
          end
          if (u_collect.parent_q[b][p].io_must && (u_collect.parent_q[b][p].io == watch_io)) begin
            bank_held[b] = 1'b1;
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
            bank_held[b] = 1'b1;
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

  assign sessions_match = !(&u_collect.bank_open) && !(&u_collect.bank_pending) &&
      well_formed_report(stream_d1_q) && well_formed_report(seen) &&
      (!reported_q || u_collect.has_open) &&
      (3'(prepared_count_q) == 3'(arrived_count_q) + stream_markers) &&
      (live_count == prepared_count_q) && (3'(frozen_count) == closed_count_q) &&
      ((stream_d1_q == u_collect.report_q)) &&
      (u_collect.lookup_idx == (((|u_collect.bank_open) && !u_collect.b_eos_q) ?
                                u_collect.bank_open[1] : u_collect.bank_pending[1])) &&
      (!(seen.valid || seen.eos) || u_collect.has_open) &&
      (seen.valid == u_collect.b_valid_q) && (seen.eos == u_collect.b_eos_q) &&
      (seen.row == u_collect.b_row_q) && (seen.io == u_collect.b_io_q) &&
      ((seen.eos && seen.abort) == u_collect.b_abort_q);

  assign open_matches = !u_collect.has_open ||
      ((u_collect.hdr_q[open_idx].spares == prepared_q[0]) && bank_sound[open_idx] &&
       (!reported_q || bank_held[open_idx] || bank_dead[open_idx]));

  assign pending_matches = !u_collect.has_pending ||
      ((u_collect.hdr_q[pending_idx].spares == prepared_q[u_collect.has_open]) &&
       bank_empty[pending_idx] && (!reported_q || u_collect.has_open));

  assign closed_matches = (closed_count_q == '0) ||
      ((u_collect.hdr_q[present_idx].spares == closed_q[0].spares) && bank_sound[present_idx] &&
       (!closed_q[0].reported || bank_held[present_idx] || bank_dead[present_idx]) &&
       ((closed_count_q == 3'd1) ||
        ((u_collect.hdr_q[!present_idx].spares == closed_q[1].spares) &&
         bank_sound[!present_idx] &&
         (!closed_q[1].reported || bank_held[!present_idx] || bank_dead[!present_idx]))));

  Sessions_A: assert property (@(posedge clk_i) init_q || sessions_match);
  OpenBank_A: assert property (@(posedge clk_i) init_q || open_matches);
  PendingBank_A: assert property (@(posedge clk_i) init_q || pending_matches);
  ClosedBanks_A: assert property (@(posedge clk_i) init_q || closed_matches);

  // ---------------------------------------------------------------------------
  // Proof obligations
  // ---------------------------------------------------------------------------
  HasSession_A: assert property (@(posedge clk_i) init_q || chk_has_session);
  Spares_A: assert property (@(posedge clk_i) init_q || chk_spares);
  Held_A: assert property (@(posedge clk_i) init_q || chk_held);
  Owned_A: assert property (@(posedge clk_i) init_q || chk_owned);
  Queue_A: assert property (@(posedge clk_i) init_q || chk_queue);

  Held_C: cover property (@(posedge clk_i) !init_q && bank_valid_o && closed_head.reported &&
                          !dead && (closed_head.spares.ar != '0));
`endif

endmodule
