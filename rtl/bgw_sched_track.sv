// =============================================================================
// bgw_sched_track.sv
// Session boundaries on the test path and cycle count
// =============================================================================

`include "bgw_assert.svh"

module bgw_sched_track
  import bgw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Test path
    input bgw_test_req_t                test_req_i,
    input bgw_fail_t     [NumSlots-1:0] fail_i,

    // Session boundaries
    output logic first_op_o,
    output logic req_marker_o,

    // Length of the last complete session
    output logic [RegDataW-1:0] cycles_o
);

  localparam int unsigned StampW = RegDataW;
  localparam int unsigned Depth = 2;

  // ---------------------------------------------------------------------------
  // Free-running time base
  // ---------------------------------------------------------------------------
  logic [StampW-1:0] now_q;
  logic [StampW-1:0] now_next;

  assign now_next = now_q + StampW'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else begin
      now_q <= now_next;
    end
  end

  // ---------------------------------------------------------------------------
  // First operation of a session
  // ---------------------------------------------------------------------------
  logic              in_session_q;
  logic              marker_only;
  logic [StampW-1:0] stamp_q;
  logic [StampW-1:0] stamp_now;

  assign first_op_o   = test_req_i.valid && !in_session_q;
  assign req_marker_o = test_req_i.eos;
  assign marker_only  = test_req_i.eos && !test_req_i.valid && !in_session_q;

  // A session without operations is stamped one ahead of its marker's cycle,
  // so that its count comes out as the return latency alone.
  always_comb begin
    if (first_op_o) begin
      stamp_now = now_q;
    end else if (marker_only) begin
      stamp_now = now_next;
    end else begin
      stamp_now = stamp_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_session_q <= 1'b0;
      stamp_q      <= '0;
    end else begin
      if (test_req_i.eos) begin
        in_session_q <= 1'b0;
      end else if (test_req_i.valid) begin
        in_session_q <= 1'b1;
      end
      if (first_op_o) begin
        stamp_q <= now_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Start stamps of sessions whose marker is on the return path
  // ---------------------------------------------------------------------------
  // Two entries suffice because a session is far longer than the return
  // latency, and at most a normal and an abort marker are in flight together.
  logic [Depth-1:0][StampW-1:0] fifo_q;
  logic                         wr_ptr_q;
  logic                         rd_ptr_q;
  logic [      1:0]             count_q;
  logic                         push;
  logic                         pop;
  logic                         ret_marker;
  logic                         ret_abort;

  always_comb begin
    ret_marker = 1'b0;
    ret_abort  = 1'b0;
    for (int slot = 0; slot < NumSlots; slot++) begin
      ret_marker = ret_marker | fail_i[slot].eos;
      ret_abort  = ret_abort | (fail_i[slot].eos & fail_i[slot].abort);
    end
  end

  assign push = test_req_i.eos;
  assign pop  = ret_marker && (count_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_q   <= '0;
      wr_ptr_q <= 1'b0;
      rd_ptr_q <= 1'b0;
      count_q  <= '0;
    end else begin
      if (push) begin
        fifo_q[wr_ptr_q] <= stamp_now;
        wr_ptr_q         <= !wr_ptr_q;
      end
      if (pop) begin
        rd_ptr_q <= !rd_ptr_q;
      end
      count_q <= count_q + 2'(push) - 2'(pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Cycle count
  // ---------------------------------------------------------------------------
  // The subtraction runs one cycle after the marker, when the time base is
  // one ahead, so the count includes both end cycles.
  logic              end_valid_q;
  logic [StampW-1:0] end_stamp_q;
  logic [StampW-1:0] cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_valid_q <= 1'b0;
      end_stamp_q <= '0;
      cycles_q    <= '0;
    end else begin
      end_valid_q <= pop && !ret_abort;
      if (pop) begin
        end_stamp_q <= fifo_q[rd_ptr_q];
      end
      if (end_valid_q) begin
        cycles_q <= now_q - end_stamp_q;
      end
    end
  end

  assign cycles_o = cycles_q;

  logic unused_req;

  assign unused_req = ^{test_req_i.active, test_req_i.group, test_req_i.write, test_req_i.addr,
                        test_req_i.bg, test_req_i.inverse, test_req_i.abort};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `BGW_ASSERT(a_stamp_no_overflow, push && !pop |-> count_q < 2'(Depth), clk_i, rst_ni)
  `BGW_ASSERT(a_marker_has_stamp, ret_marker |-> count_q != '0, clk_i, rst_ni)
  `BGW_ASSERT(a_marker_only_stamp, marker_only |=> fifo_q[$past(wr_ptr_q)] == now_q, clk_i, rst_ni)
  `BGW_ASSERT(a_marker_slots_agree, ret_marker |-> (fail_i[0].eos && fail_i[NumSlots-1].eos),
              clk_i, rst_ni)
  `BGW_ASSERT_KNOWN(a_cycles_known, cycles_o, clk_i, rst_ni)

endmodule
