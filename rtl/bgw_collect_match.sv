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
  // Report under lookup
  input  logic [RowW-1:0]                     row_i,
  input  logic [ReportIos-1:0][IoW-1:0]       io_i,
  input  logic [ReportIos-1:0]                io_valid_i,

  // Report one stage ahead, whose update is not yet in the bank
  input  logic                                prev_valid_i,
  input  logic [RowW-1:0]                     prev_row_i,
  input  logic [ReportIos-1:0][IoW-1:0]       prev_io_i,
  input  logic [ReportIos-1:0]                prev_io_valid_i,

  // Bank contents
  input  bgw_parent_t                         parent_i    [Np],
  input  logic [Nc-1:0]                       child_valid_i,
  input  logic [RowW-1:0]                     child_row_i [Nc],
  input  logic [IoW-1:0]                      child_io_i  [Nc],

  // Committed lines and stored faults
  output logic                                row_must_o,
  output logic [ReportIos-1:0]                io_must_o,
  output logic [ReportIos-1:0]                stored_o,
  output logic [Np-1:0]                       par_row_hit_o,
  output logic [ReportIos-1:0][Np-1:0]        par_io_hit_o,

  // Line fail counts and children on the report's lines
  output logic [CntW-1:0]                     row_count_o,
  output logic [ReportIos-1:0][CntW-1:0]      io_count_o,
  output logic [Nc-1:0]                       child_on_row_o,
  output logic [ReportIos-1:0][Nc-1:0]        child_on_io_o,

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
  function automatic logic [CntW-1:0] count_ones(input logic [Nc+Np-1:0] bits);
    logic [CntW-1:0] sum;
    sum = '0;
    for (int pos = 0; pos < Nc + Np; pos++) begin
      sum = sum + CntW'(bits[pos]);
    end
    return sum;
  endfunction

  assign row_count_o = count_ones({par_row_hit_o, child_row_eq});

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
      cross_io_o[k]  = prev_valid_i && io_valid_i[k] &&
                       (|(child_prev_row_eq & child_io_eq[k]));
    end
  end

endmodule
