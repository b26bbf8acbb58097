// =============================================================================
// bgw_collar.sv
// Per-macro test mux, compare and fail reduction
// =============================================================================

`include "bgw_assert.svh"

module bgw_collar
  import bgw_pkg::*;
#(
    parameter  int unsigned Group      = 0,
    parameter  int unsigned Words      = DataWords,
    parameter  int unsigned Bits       = DataBits,
    parameter  int unsigned Depth      = 1,
    parameter  int unsigned ReadLat    = 1,
    parameter  int unsigned ReadLatMax = 1,
    localparam int unsigned MemAddrW   = $clog2(Words)
) (
    input logic clk_i,
    input logic rst_ni,

    // Test path
    input  bgw_test_req_t test_req_i,
    output bgw_fail_t     fail_o,

    // Functional side
    input  logic                func_ce_i,
    input  logic                func_we_i,
    input  logic [MemAddrW-1:0] func_addr_i,
    input  logic [    Bits-1:0] func_wdata_i,
    output logic [    Bits-1:0] func_rdata_o,
    output logic                func_hold_o,

    // Macro side
    output logic                mem_ce_o,
    output logic                mem_we_o,
    output logic [MemAddrW-1:0] mem_addr_o,
    output logic [    Bits-1:0] mem_wdata_o,
    input  logic [    Bits-1:0] mem_rdata_i
);

  // ---------------------------------------------------------------------------
  // Pipeline shape
  // ---------------------------------------------------------------------------
  // The request is padded on its way in, where it is narrowest, so every
  // collar of the slice returns its report L cycles after the request.
  localparam int unsigned PadStages = ReadLatMax - ReadLat;
  localparam int unsigned IssueStages = Depth + PadStages;
  localparam int unsigned Latency = 2 * Depth + ReadLatMax + 3;
  localparam int unsigned MarkerW = $clog2(Latency + 2);

  // Merge tree over the failing bits, two levels in each of the last stages
  localparam int unsigned Levels = $clog2(Bits);
  localparam int unsigned Leaves = 2 ** Levels;
  localparam int unsigned Split1 = Levels - 4;
  localparam int unsigned Split2 = Levels - 2;

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                valid;
    logic                write;
    logic [MemAddrW-1:0] addr;
    logic                data;
    logic                eos;
    logic                abort;
  } issue_t;

  typedef struct packed {
    logic            read;
    logic            data;
    logic [RowW-1:0] row;
    logic            eos;
    logic            abort;
  } check_t;

  typedef struct packed {
    logic [RowW-1:0] row;
    logic            eos;
    logic            abort;
  } side_t;

  // ge[k] is set when the segment holds more than k failing I/Os
  typedef struct packed {
    logic [FailCountSat-1:0]       ge;
    logic [ReportIos-1:0][IoW-1:0] io;
  } node_t;

  // First failing I/Os of two neighbouring segments, high half offset by 2^(height-1)
  function automatic node_t merge(input node_t low, input node_t high, input int unsigned height);
    node_t                 out;
    logic  [ReportIos-1:0] low_exact;
    logic  [      IoW-1:0] pick;

    for (int k = 0; k < FailCountSat; k++) begin
      out.ge[k] = low.ge[k] | high.ge[k];
      for (int i = 1; i <= k; i++) begin
        out.ge[k] = out.ge[k] | (low.ge[i-1] & high.ge[k-i]);
      end
    end

    low_exact[0] = !low.ge[0];
    for (int i = 1; i < ReportIos; i++) begin
      low_exact[i] = low.ge[i-1] & !low.ge[i];
    end

    for (int j = 0; j < ReportIos; j++) begin
      pick = '0;
      for (int i = 0; i <= j; i++) begin
        pick = pick | ({IoW{low_exact[i]}} & high.io[j-i]);
      end
      out.io[j] = low.ge[j] ? low.io[j] : (pick | (IoW'(1) << (height - 1)));
    end
    return out;
  endfunction

  // ---------------------------------------------------------------------------
  // Selection and functional hold
  // ---------------------------------------------------------------------------
  logic               selected;
  logic               hold_q;
  logic               hold_d;
  logic [MarkerW-1:0] markers_q;
  logic [MarkerW-1:0] markers_d;
  logic               marker_in;
  logic               marker_out;

  assign selected   = test_req_i.active && (test_req_i.group == GroupW'(Group));
  assign marker_in  = selected && test_req_i.eos;
  assign marker_out = fail_o.eos;

  // Markers of this group between test_req_i and fail_o
  always_comb begin
    markers_d = markers_q;
    if (marker_in && !marker_out) begin
      markers_d = markers_q + MarkerW'(1);
    end else if (!marker_in && marker_out) begin
      markers_d = markers_q - MarkerW'(1);
    end
  end

  assign hold_d = selected || (markers_d != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      markers_q <= '0;
      hold_q    <= 1'b0;
    end else begin
      markers_q <= markers_d;
      hold_q    <= hold_d;
    end
  end

  assign func_hold_o = hold_q;

  // ---------------------------------------------------------------------------
  // Issue stages
  // ---------------------------------------------------------------------------
  issue_t issue_in;
  issue_t issue_q[IssueStages];
  issue_t mem_issue;

  always_comb begin
    issue_in = '0;
    if (selected) begin
      issue_in.valid = test_req_i.valid;
      issue_in.write = test_req_i.write;
      issue_in.addr = test_req_i.addr[MemAddrW-1:0];
      issue_in.data = test_req_i.inverse ^
          bg_bit(test_req_i.bg, test_req_i.addr[AddrW-1:MuxW], test_req_i.addr[MuxW-1:0]);
      issue_in.eos = test_req_i.eos;
      issue_in.abort = test_req_i.abort;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < IssueStages; s++) begin
        issue_q[s] <= '0;
      end
    end else begin
      issue_q[0] <= issue_in;
      for (int s = 1; s < IssueStages; s++) begin
        issue_q[s] <= issue_q[s-1];
      end
    end
  end

  assign mem_issue    = issue_q[IssueStages-1];

  // ---------------------------------------------------------------------------
  // Macro port
  // ---------------------------------------------------------------------------
  assign mem_ce_o     = hold_q ? mem_issue.valid : func_ce_i;
  assign mem_we_o     = hold_q ? mem_issue.write : func_we_i;
  assign mem_addr_o   = hold_q ? mem_issue.addr : func_addr_i;
  assign mem_wdata_o  = hold_q ? {Bits{mem_issue.data}} : func_wdata_i;
  assign func_rdata_o = mem_rdata_i;

  // ---------------------------------------------------------------------------
  // Expected data, aligned to the read data
  // ---------------------------------------------------------------------------
  check_t check_in;
  check_t check_q  [ReadLat];
  check_t check;

  always_comb begin
    check_in       = '0;
    check_in.read  = mem_issue.valid && !mem_issue.write;
    check_in.data  = mem_issue.data;
    check_in.row   = RowW'(mem_issue.addr >> MuxW);
    check_in.eos   = mem_issue.eos;
    check_in.abort = mem_issue.abort;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < ReadLat; s++) begin
        check_q[s] <= '0;
      end
    end else begin
      check_q[0] <= check_in;
      for (int s = 1; s < ReadLat; s++) begin
        check_q[s] <= check_q[s-1];
      end
    end
  end

  assign check = check_q[ReadLat-1];

  // ---------------------------------------------------------------------------
  // Compare
  // ---------------------------------------------------------------------------
  logic [Bits-1:0] fail_bits;

  assign fail_bits = {Bits{check.read}} & (mem_rdata_i ^ {Bits{check.data}});

  // ---------------------------------------------------------------------------
  // Reduction tree
  // ---------------------------------------------------------------------------
  // Heap order: node n merges nodes 2n and 2n+1, the leaves are the bits. The
  // nodes at heights Split1 and Split2 are registers, the root feeds stage 3.
  node_t node[1:2*Leaves-1];

  for (genvar leaf = 0; leaf < Leaves; leaf++) begin : g_leaf
    if (leaf < Bits) begin : g_bit
      assign node[Leaves+leaf] = '{ge: FailCountSat'(fail_bits[leaf]), io: '0};
    end else begin : g_pad
      assign node[Leaves+leaf] = '0;
    end
  end

  for (genvar n = 1; n < Leaves; n++) begin : g_node
    localparam int unsigned Height = Levels + 1 - $clog2(n + 1);

    node_t merged;

    assign merged = merge(node[2*n], node[2*n+1], Height);

    if (Height == Split1 || Height == Split2) begin : g_reg
      node_t merged_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          merged_q <= '0;
        end else begin
          merged_q <= merged;
        end
      end

      assign node[n] = merged_q;
    end else begin : g_comb
      assign node[n] = merged;
    end
  end

  // ---------------------------------------------------------------------------
  // Side band and report stages
  // ---------------------------------------------------------------------------
  side_t     side1_q;
  side_t     side2_q;
  node_t     root;
  bgw_fail_t report_d;
  bgw_fail_t report_q;
  bgw_fail_t return_q [Depth];

  assign root = node[1];

  always_comb begin
    report_d       = '0;
    report_d.valid = root.ge[0];
    report_d.row   = root.ge[0] ? side2_q.row : '0;
    report_d.count = FailCountW'($countones(root.ge));
    for (int j = 0; j < ReportIos; j++) begin
      report_d.io[j] = root.ge[j] ? root.io[j] : '0;
    end
    report_d.eos   = side2_q.eos;
    report_d.abort = side2_q.abort;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side1_q  <= '0;
      side2_q  <= '0;
      report_q <= '0;
      for (int s = 0; s < Depth; s++) begin
        return_q[s] <= '0;
      end
    end else begin
      side1_q <= '{row: check.row, eos: check.eos, abort: check.abort};
      side2_q <= side1_q;
      report_q <= report_d;
      return_q[0] <= report_q;
      for (int s = 1; s < Depth; s++) begin
        return_q[s] <= return_q[s-1];
      end
    end
  end

  assign fail_o = return_q[Depth-1];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin : p_params
    assert (Depth >= 1 && Depth <= 3)
    else $fatal(1, "%m: Depth %0d outside 1 to 3", Depth);
    assert (ReadLat >= 1 && ReadLat <= ReadLatMax)
    else $fatal(1, "%m: ReadLat %0d outside 1 to ReadLatMax", ReadLat);
    assert (Levels >= 5 && Levels <= IoW && Words == 2 ** MemAddrW)
    else $fatal(1, "%m: unsupported geometry %0d x %0d", Words, Bits);
  end
`endif

  // Reports only for the group under test, so the slot OR never mixes macros
  `BGW_ASSERT(a_zero_unselected, fail_o != '0 |-> func_hold_o, clk_i, rst_ni)
  `BGW_ASSERT(a_test_under_hold, mem_issue != '0 |-> hold_q, clk_i, rst_ni)
  `BGW_ASSERT(a_marker_bound, markers_q <= MarkerW'(Latency), clk_i, rst_ni)

  // Report fields
  `BGW_ASSERT(a_count_valid,
              fail_o.valid == (fail_o.count != '0) && fail_o.count <= FailCountW'(FailCountSat),
              clk_i, rst_ni)
  `BGW_ASSERT(a_row_quiet, !fail_o.valid |-> fail_o.row == '0, clk_i, rst_ni)
  `BGW_ASSERT(a_row_range, (RowW + 1)'(fail_o.row) < (RowW + 1)'(Words >> MuxW), clk_i, rst_ni)
  for (genvar j = 0; j < ReportIos; j++) begin : g_io_check
    `BGW_ASSERT(a_io_unused, fail_o.count <= FailCountW'(j) |-> fail_o.io[j] == '0, clk_i, rst_ni)
    `BGW_ASSERT(a_io_range, fail_o.io[j] < IoW'(Bits), clk_i, rst_ni)
    if (j > 0) begin : g_order
      `BGW_ASSERT(a_io_ascending, fail_o.count > FailCountW'(j) |-> fail_o.io[j] > fail_o.io[j-1],
                  clk_i, rst_ni)
    end
  end

  // Fixed issue-to-report latency
  `BGW_ASSERT(a_marker_latency, marker_in |-> ##Latency fail_o.eos, clk_i, rst_ni)
  `BGW_ASSERT(a_write_silent,
              selected && test_req_i.valid && test_req_i.write |-> ##Latency !fail_o.valid, clk_i,
              rst_ni)
`ifndef SYNTHESIS
  property p_read_row;
    logic [RowW-1:0] row;
    (selected && test_req_i.valid && !test_req_i.write,
    row = RowW'(test_req_i.addr[MemAddrW-1:MuxW])
    ) |-> ##Latency !fail_o.valid || fail_o.row == row;
  endproperty
`endif

  `BGW_ASSERT(a_read_row, p_read_row, clk_i, rst_ni)
  `BGW_ASSERT_KNOWN(a_fail_known, fail_o, clk_i, rst_ni)
  `BGW_ASSERT_KNOWN(a_hold_known, func_hold_o, clk_i, rst_ni)

  `BGW_COVER(c_count_saturated, fail_o.count == FailCountW'(FailCountSat), clk_i, rst_ni)
  `BGW_COVER(c_fail_on_marker, fail_o.valid && fail_o.eos, clk_i, rst_ni)

endmodule
