// =============================================================================
// errlog_ingress_check.sv
// Report conservation of one ingress port
// =============================================================================

module errlog_ingress_check
  import bgw_el_pkg::*;
#(
    parameter int unsigned CounterW = 8
) (
    input logic clk_i,
    input logic por_ni,
    input logic rst_ni,
    input logic enable_i,

    input logic              err_valid_i,
    input logic              err_uncorrectable_i,
    input logic [       1:0] err_set_i,
    input logic [       1:0] err_way_i,
    input logic [MacroW-1:0] err_macro_i,
    input logic              take_i
);

  localparam int unsigned SumW = CounterW + 3;
  typedef logic [SumW-1:0] sum_t;

  // ---------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------
  logic init_q = 1'b1;
  logic warm_n;
  logic warm_enter;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  bgw_warm_sync u_warm_sync (
      .clk_i  (clk_i),
      .rst_ni (por_ni),
      .warm_ni(rst_ni),
      .warm_no(warm_n),
      .enter_o(warm_enter)
  );

  // ---------------------------------------------------------------------------
  // Design under proof
  // ---------------------------------------------------------------------------
  bgw_el_report_t        report;
  logic                  in_valid;
  bgw_el_report_t        in_report;
  logic                  item_valid;
  bgw_el_item_t          item;
  logic                  item_take;
  logic                  lost;
  logic                  saturate;
  bgw_el_port_counters_t counters;

  always_comb begin
    report               = '0;
    report.uncorrectable = err_uncorrectable_i;
    report.set           = SetW'(err_set_i);
    report.way           = WayW'(err_way_i);
    report.macro         = err_macro_i;
  end

  // The tracker takes only a valid entry
  assign item_take = take_i && item_valid;

  bgw_el_ingress #(
      .CounterW(CounterW)
  ) u_ingress (
      .clk_i       (clk_i),
      .por_ni      (por_ni),
      .warm_ni     (warm_n),
      .warm_enter_i(warm_enter),
      .enable_i    (enable_i),
      .err_valid_i (err_valid_i),
      .err_i       (report),
      .in_valid_o  (in_valid),
      .in_report_o (in_report),
      .item_valid_o(item_valid),
      .item_o      (item),
      .item_take_i (item_take),
      .lost_o      (lost),
      .saturate_o  (saturate),
      .counters_o  (counters)
  );

  // ---------------------------------------------------------------------------
  // Shadow counts
  // ---------------------------------------------------------------------------
  // A report is taken when the port is out of reset in the cycle of the report
  // and in the cycle after, which leaves out reports sampled at W0 to W1.
  logic offered_q;
  sum_t accepted_q;
  sum_t delivered_q;

  always_ff @(posedge clk_i or negedge por_ni) begin
    if (!por_ni) begin
      offered_q   <= 1'b0;
      accepted_q  <= '0;
      delivered_q <= '0;
    end else begin
      offered_q   <= err_valid_i && enable_i && warm_n;
      accepted_q  <= accepted_q + sum_t'(offered_q && warm_n);
      delivered_q <= delivered_q + (item_take ? sum_t'(item.repeat_count) : '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Counter sums
  // ---------------------------------------------------------------------------
  sum_t counted;
  sum_t resolved;
  sum_t taken;
  logic saturated;

  assign counted = sum_t'(counters.correctable.value) + sum_t'(counters.uncorrectable.value);
  assign taken = sum_t'(counters.merged.value) + sum_t'(counters.processed.value);
  assign resolved = taken + sum_t'(counters.lost.value);
  assign saturated = counters.correctable.saturated || counters.uncorrectable.saturated ||
                     counters.merged.saturated || counters.processed.saturated ||
                     counters.lost.saturated;

  // ---------------------------------------------------------------------------
  // Queue contents
  // ---------------------------------------------------------------------------
  localparam int unsigned OccW = $clog2(QueueDepth + 1);

  logic [OccW-1:0] occupancy;
  sum_t            queued;
  logic            repeats_ok;

  assign occupancy = u_ingress.occupancy_q;

  always_comb begin
    queued     = '0;
    repeats_ok = 1'b1;
    for (int i = 0; i < QueueDepth; i++) begin
      if (OccW'(i) < occupancy) begin
        queued = queued + sum_t'(u_ingress.queue_q[i].repeat_count);
        if (u_ingress.queue_q[i].repeat_count == '0) begin
          repeats_ok = 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  logic chk_counted;
  logic chk_taken;
  logic chk_drained;
  logic chk_unsaturated;
  logic chk_in_flight;
  logic chk_queue;
  logic chk_input;

  assign chk_counted = counted == accepted_q;
  assign chk_taken = taken == delivered_q;
  assign chk_drained = in_valid || item_valid || (resolved == accepted_q);
  assign chk_unsaturated = !saturated;
  assign chk_in_flight = resolved + queued == accepted_q;
  assign chk_queue       = (occupancy <= OccW'(QueueDepth)) && repeats_ok &&
                           (sum_t'(u_ingress.held_q) == queued);
  assign chk_input = in_valid == (offered_q && warm_n);

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // Saturation is left out by keeping the taken reports within the counter
  // width, which no counter sum can then exceed.
  always_comb begin
    if (init_q) begin
      assume (!por_ni);
    end else begin
      assume (por_ni);
    end
    assume (accepted_q <= sum_t'((1 << CounterW) - 1));
  end

  // ---------------------------------------------------------------------------
  // Proof obligations
  // ---------------------------------------------------------------------------
  Counted_A :
  assert property (@(posedge clk_i) init_q || chk_counted);
  Taken_A :
  assert property (@(posedge clk_i) init_q || chk_taken);
  Conserved_A :
  assert property (@(posedge clk_i) init_q || chk_drained);
  Unsaturated_A :
  assert property (@(posedge clk_i) init_q || chk_unsaturated);
  InFlight_A :
  assert property (@(posedge clk_i) init_q || chk_in_flight);
  Queue_A :
  assert property (@(posedge clk_i) init_q || chk_queue);
  Input_A :
  assert property (@(posedge clk_i) init_q || chk_input);

  // Reachability
  WarmLoss_C :
  cover property (@(posedge clk_i) !init_q && warm_enter && lost && (occupancy == OccW'(3)));
  Displace_C :
  cover property (@(posedge clk_i) !init_q && u_ingress.displace && (counters.lost.value > 2));
  Drained_C :
  cover property (@(posedge clk_i) !init_q && !in_valid && !item_valid &&
                  (counters.merged.value != '0) && (counters.lost.value != '0));

endmodule
