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
  localparam int unsigned Depth = 4;
  localparam int unsigned TimerW = $clog2(Bound + 2);

  // ---------------------------------------------------------------------------
  // Design under proof
  // ---------------------------------------------------------------------------
  logic          eos;
  logic          eos_abort;
  logic          bank_valid;
  bgw_bank_hdr_t bank_hdr;
  bgw_parent_t   bank_parent  [Np];
  bgw_child_t    bank_child   [Nc];
  logic          bank_release;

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
      .bank_valid_o  (bank_valid),
      .bank_hdr_o    (bank_hdr),
      .bank_parent_o (bank_parent),
      .bank_child_o  (bank_child),
      .bank_release_i(bank_release)
  );

  bgw_analyze #(
      .Rs(Rs),
      .Cs(Cs)
  ) u_analyze (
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

  // A count of 5 means more failing I/Os than the four listed, all above the
  // fourth, so the watched I/O counts as reported there too.
  logic report_hit;

  always_comb begin
    report_hit = 1'b0;
    for (int k = 0; k < ReportIos; k++) begin
      if ((fail_i.count > FailCountW'(k)) && (fail_i.io[k] == watch_io)) begin
        report_hit = 1'b1;
      end
    end
    if ((fail_i.count == FailCountW'(FailCountSat)) && (watch_io > fail_i.io[ReportIos-1])) begin
      report_hit = 1'b1;
    end
    report_hit = report_hit && fail_i.valid && (fail_i.row == watch_row);
  end

  // ---------------------------------------------------------------------------
  // Sessions of the slot
  // ---------------------------------------------------------------------------
  // Each spares write prepares one session, and each marker on fail_i closes
  // the oldest prepared one. A closed session waits for its result.
  typedef struct packed {
    bgw_spares_t spares;
    logic        reported;
  } closed_t;

  bgw_spares_t [       1:0] prepared_q;
  logic        [       1:0] prepared_count_q;
  logic                     reported_q;
  closed_t     [ Depth-1:0] closed_q;
  logic        [       2:0] closed_count_q;
  logic        [TimerW-1:0] timer_q;

  logic                     item;
  logic                     marker;
  logic                     close_normal;
  logic                     reported_now;
  logic                     result_take;
  closed_t                  closed_head;

  assign item         = fail_i.valid || fail_i.eos;
  assign marker       = fail_i.eos;
  assign close_normal = fail_i.eos && !fail_i.abort;
  assign reported_now = reported_q || report_hit;
  assign result_take  = result_valid_o && result_ready_i;
  assign closed_head  = closed_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prepared_q       <= '0;
      prepared_count_q <= '0;
      reported_q       <= 1'b0;
      closed_q         <= '0;
      closed_count_q   <= '0;
      timer_q          <= '0;
    end else begin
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

      // closed sessions waiting for their result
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

      if (result_valid_o || (closed_count_q == '0)) begin
        timer_q <= '0;
      end else if (timer_q != '1) begin
        timer_q <= timer_q + TimerW'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Result checks
  // ---------------------------------------------------------------------------
  logic [SpareCntW:0] rows_used;
  logic [SpareCntW:0] ios_used;
  logic               covered;
  logic               repaired;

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

  logic chk_has_bank;
  logic chk_order;
  logic chk_rows;
  logic chk_ios;
  logic chk_covers;
  logic chk_no_fault;
  logic chk_queue;
  logic chk_progress;

  assign chk_has_bank = !result_valid_o || (closed_count_q != '0);
  assign chk_order = !result_valid_o || (result_o.macro == closed_head.spares.macro);
  assign chk_rows = !repaired || (rows_used <= (SpareCntW + 1)'(closed_head.spares.ar));
  assign chk_ios = !repaired || (ios_used <= (SpareCntW + 1)'(closed_head.spares.ac));
  assign chk_covers = !repaired || !closed_head.reported || covered;
  assign chk_no_fault = !(result_valid_o && (result_o.status == ResNoFault)) ||
      !closed_head.reported;
  assign chk_queue = closed_count_q < 3'(Depth);
  assign chk_progress = 32'(timer_q) <= Bound;

`ifdef FORMAL
  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  logic well_formed;

  always_comb begin
    well_formed = 1'b1;
    if (fail_i.valid) begin
      well_formed = well_formed && (fail_i.count != '0) &&
          (fail_i.count <= FailCountW'(FailCountSat)) && (32'(fail_i.row) < RowLimit);
      for (int k = 0; k < ReportIos; k++) begin
        if (fail_i.count > FailCountW'(k)) begin
          well_formed = well_formed && (32'(fail_i.io[k]) < IoLimit);
          if (k > 0) begin
            well_formed = well_formed && (fail_i.io[k] > fail_i.io[k-1]);
          end
        end else begin
          well_formed = well_formed && (fail_i.io[k] == '0);
        end
      end
      if (fail_i.count == FailCountW'(FailCountSat)) begin
        well_formed = well_formed && (32'(fail_i.io[ReportIos-1]) < IoLimit - 1);
      end
    end else begin
      well_formed = well_formed && (fail_i.row == '0) && (fail_i.count == '0) && (fail_i.io == '0);
    end
    if (fail_i.abort) begin
      well_formed = well_formed && fail_i.eos && !fail_i.valid;
    end
  end

  always_comb begin
    assume (rst_ni == !init_q);
    assume (well_formed);
    assume (32'(spares_i.ar) <= Rs);
    assume (32'(spares_i.ac) <= Cs);

    // A report or marker only within a prepared session
    if (item) begin
      assume (prepared_count_q != '0);
    end

    // One prepare per session, into a free bank: a second write would only
    // replace the spares of the bank still pending
    if (spares_valid_i) begin
      assume (idle_free_o && !u_collect.has_pending && (prepared_count_q != 2'd2));
    end
  end

  // ---------------------------------------------------------------------------
  // Proof obligations
  // ---------------------------------------------------------------------------
  HasBank_A :
  assert property (@(posedge clk_i) init_q || chk_has_bank);
  Order_A :
  assert property (@(posedge clk_i) init_q || chk_order);
  Rows_A :
  assert property (@(posedge clk_i) init_q || chk_rows);
  Ios_A :
  assert property (@(posedge clk_i) init_q || chk_ios);
  Covers_A :
  assert property (@(posedge clk_i) init_q || chk_covers);
  NoFault_A :
  assert property (@(posedge clk_i) init_q || chk_no_fault);
  Queue_A :
  assert property (@(posedge clk_i) init_q || chk_queue);
  Progress_A :
  assert property (@(posedge clk_i) init_q || chk_progress);

  Repaired_C :
  cover property (@(posedge clk_i) !init_q && repaired && closed_head.reported &&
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

  `BGW_CHECK(HasBank_A, result_valid_o |-> closed_count_q != '0)
  `BGW_CHECK(Order_A, result_valid_o |-> result_o.macro == closed_head.spares.macro)
  `BGW_CHECK(Rows_A, repaired |-> rows_used <= (SpareCntW + 1)'(closed_head.spares.ar))
  `BGW_CHECK(Ios_A, repaired |-> ios_used <= (SpareCntW + 1)'(closed_head.spares.ac))
  `BGW_CHECK(Covers_A, repaired && closed_head.reported |-> covered)
  `BGW_CHECK(NoFault_A, result_valid_o && result_o.status == ResNoFault |-> !closed_head.reported)
  `BGW_CHECK(Queue_A, close_normal |=> closed_count_q <= 3'(Depth - 1))
  `BGW_CHECK(Progress_A, closed_count_q != '0 && !result_valid_o |-> ##[0:Bound] result_valid_o)

  `undef BGW_CHECK

  assign checks_o = checks_q;
  assign errors_o = errors_q;
`endif

endmodule
