// =============================================================================
// bgw_collect_match.sv
// Report lookup against one collection bank
// =============================================================================

`include "bgw_assert.svh"

module bgw_collect_match
  import bgw_pkg::*;
#(
    parameter int unsigned Np   = NumParents,
    parameter int unsigned Nc   = NumChildren,
    parameter int unsigned CntW = 5
) (
    input logic clk_i,
    input logic rst_ni,

    // Report under lookup
    input logic [      RowW-1:0]          row_i,
    input logic [ ReportIos-1:0][IoW-1:0] io_i,
    input logic [ ReportIos-1:0]          io_valid_i,
    input logic [FailCountW-1:0]          count_i,

    // Free I/O spares of the bank when the report reaches the update stage
    input logic [SpareCntW-1:0] ac_i,

    // Report one stage ahead, whose update is not yet in the bank
    input logic                          prev_valid_i,
    input logic [     RowW-1:0]          prev_row_i,
    input logic [ReportIos-1:0][IoW-1:0] prev_io_i,
    input logic [ReportIos-1:0]          prev_io_valid_i,

    // Bank contents
    input bgw_parent_t            parent_i     [Np],
    input logic        [  Nc-1:0] child_valid_i,
    input logic        [RowW-1:0] child_row_i  [Nc],
    input logic        [ IoW-1:0] child_io_i   [Nc],

    // Committed lines and stored faults
    output logic                         row_must_o,
    output logic [ReportIos-1:0]         io_must_o,
    output logic [ReportIos-1:0]         stored_o,
    output logic [       Np-1:0]         par_row_hit_o,
    output logic [ReportIos-1:0][Np-1:0] par_io_hit_o,

    // Line fail counts and children on the report's lines
    output logic                           row_over_o,
    output logic [     CntW-1:0]           row_count_o,
    output logic [ReportIos-1:0][CntW-1:0] io_count_o,
    output logic [       Nc-1:0]           child_on_row_o,
    output logic [ReportIos-1:0][  Nc-1:0] child_on_io_o,

    // Overlap with the report ahead
    output logic                                same_row_o,
    output logic [ReportIos-1:0][ReportIos-1:0] same_io_o,
    output logic [ReportIos-1:0]                cross_row_o,
    output logic [ReportIos-1:0]                cross_io_o
);

  // ---------------------------------------------------------------------------
  // Parent lookup
  // ---------------------------------------------------------------------------
  logic [Np-1:0] par_real;
  logic [Np-1:0] par_row_eq;
  logic [Np-1:0] par_row_must;
  logic [ReportIos-1:0][Np-1:0] par_io_eq;
  logic [ReportIos-1:0][Np-1:0] par_io_must;

  always_comb begin
    for (int j = 0; j < Np; j++) begin
      par_real[j]     = parent_i[j].valid && !parent_i[j].line_only;
      par_row_eq[j]   = parent_i[j].valid && (parent_i[j].row == row_i);
      par_row_must[j] = par_row_eq[j] && parent_i[j].row_must;
      for (int k = 0; k < ReportIos; k++) begin
        par_io_eq[k][j]   = parent_i[j].valid && (parent_i[j].io == io_i[k]);
        par_io_must[k][j] = par_io_eq[k][j] && parent_i[j].io_must;
      end
    end
  end

  assign row_must_o    = |par_row_must;
  assign par_row_hit_o = par_row_eq & par_real;

  always_comb begin
    for (int k = 0; k < ReportIos; k++) begin
      io_must_o[k]    = io_valid_i[k] && (|par_io_must[k]);
      par_io_hit_o[k] = par_io_eq[k] & par_real & {Np{io_valid_i[k]}};
    end
  end

  // ---------------------------------------------------------------------------
  // Child lookup
  // ---------------------------------------------------------------------------
  logic [Nc-1:0] child_row_eq;
  logic [Nc-1:0] child_prev_row_eq;
  logic [ReportIos-1:0][Nc-1:0] child_io_eq;
  logic [ReportIos-1:0][Nc-1:0] child_prev_io_eq;

  always_comb begin
    for (int e = 0; e < Nc; e++) begin
      child_row_eq[e]      = child_valid_i[e] && (child_row_i[e] == row_i);
      child_prev_row_eq[e] = child_valid_i[e] && (child_row_i[e] == prev_row_i);
      for (int k = 0; k < ReportIos; k++) begin
        child_io_eq[k][e]      = child_valid_i[e] && (child_io_i[e] == io_i[k]);
        child_prev_io_eq[k][e] = child_valid_i[e] && (child_io_i[e] == prev_io_i[k]);
      end
    end
  end

  assign child_on_row_o = child_row_eq;

  always_comb begin
    for (int k = 0; k < ReportIos; k++) begin
      child_on_io_o[k] = child_io_eq[k] & {Nc{io_valid_i[k]}};
      stored_o[k]      = io_valid_i[k] &&
                         ((|(par_row_hit_o & par_io_hit_o[k])) || (|(child_row_eq & child_io_eq[k])));
    end
  end

  // ---------------------------------------------------------------------------
  // Line fail counts
  // ---------------------------------------------------------------------------
  // Balanced adder tree, to keep the count as shallow as its width
  function automatic logic [CntW-1:0] count_ones(input logic [Nc+Np-1:0] bits);
    logic [Nc+Np-1:0][CntW-1:0] part;
    for (int pos = 0; pos < Nc + Np; pos++) begin
      part[pos] = CntW'(bits[pos]);
    end
    for (int width = 1; width < Nc + Np; width = width * 2) begin
      for (int pos = 0; pos + width < Nc + Np; pos = pos + 2 * width) begin
        part[pos] = part[pos] + part[pos+width];
      end
    end
    return part[0];
  endfunction

  assign row_count_o = count_ones({par_row_hit_o, child_row_eq});
  assign row_over_o  = (count_i > FailCountW'(ac_i)) || (count_i >= FailCountW'(FailCountSat));

  always_comb begin
    for (int k = 0; k < ReportIos; k++) begin
      io_count_o[k] = count_ones({par_io_hit_o[k], child_on_io_o[k]});
    end
  end

  // ---------------------------------------------------------------------------
  // Overlap with the report ahead
  // ---------------------------------------------------------------------------
  // The cross terms find children that a commit of the report ahead frees from
  // this report's lines, so that the counts can be corrected one stage later.
  assign same_row_o = prev_valid_i && (prev_row_i == row_i);

  always_comb begin
    for (int k = 0; k < ReportIos; k++) begin
      for (int i = 0; i < ReportIos; i++) begin
        same_io_o[k][i] = prev_valid_i && io_valid_i[k] && prev_io_valid_i[i] &&
                          (prev_io_i[i] == io_i[k]);
      end
      cross_row_o[k] = prev_valid_i && prev_io_valid_i[k] &&
                       (|(child_row_eq & child_prev_io_eq[k]));
      cross_io_o[k] = prev_valid_i && io_valid_i[k] && (|(child_prev_row_eq & child_io_eq[k]));
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [ReportIos-1:0] io_hit_single;
  logic [ReportIos-1:0] io_overlap_single;

  always_comb begin
    for (int k = 0; k < ReportIos; k++) begin
      io_hit_single[k]     = $onehot0(par_io_hit_o[k]);
      io_overlap_single[k] = $onehot0(same_io_o[k]);
    end
  end
`endif

  `BGW_ASSERT(OneParentOnRow, $onehot0(par_row_hit_o), clk_i, rst_ni)
  `BGW_ASSERT(OneParentOnIo, &io_hit_single, clk_i, rst_ni)
  `BGW_ASSERT(OneOverlapPerIo, &io_overlap_single, clk_i, rst_ni)
  `BGW_ASSERT(RowCountInRange, row_count_o <= CntW'(Np + Nc), clk_i, rst_ni)
  `BGW_ASSERT(StoredFaultCounted, (|stored_o) |-> (row_count_o != '0), clk_i, rst_ni)

endmodule
