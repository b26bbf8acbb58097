// =============================================================================
// bgw_el_retire_req.sv
// Eviction-owed order and eviction request machine
// =============================================================================

`include "bgw_assert.svh"

module bgw_el_retire_req
  import bgw_el_pkg::*;
#(
    parameter int unsigned NumEntries = NumRetire
) (
    input logic clk_i,
    input logic por_ni,
    input logic warm_ni,

    input logic         [  TimeoutW-1:0] timeout_i,
    input bgw_el_line_t [NumEntries-1:0] lines_i,

    // Insert stage, valid in the cycle that ends at its result edge
    input logic                  push_i,
    input logic [RetireIdxW-1:0] push_index_i,
    input logic                  remove_i,
    input logic [RetireIdxW-1:0] remove_index_i,

    // Slice
    output logic                  retire_req_o,
    output logic [      SetW-1:0] retire_set_o,
    output logic [      WayW-1:0] retire_way_o,
    output logic [RetireIdxW-1:0] retire_tag_o,
    input  logic                  retire_ack_i,
    input  logic [RetireIdxW-1:0] retire_ack_tag_i,

    // Withdrawal and stale acknowledges
    output logic                   expire_o,
    output logic                   stale_ack_o,
    output logic [SmallCountW-1:0] stale_count_o,

    output logic [NumEntries-1:0] owed_o
);

  localparam int unsigned OrderCountW = RetireIdxW + 1;

  // ---------------------------------------------------------------------------
  // Owed entries, oldest first
  // ---------------------------------------------------------------------------
  // Slot 0 is the oldest owed entry, and the outstanding one while
  // retire_req_o is high. A remove takes its entry out of the middle, so the
  // order never holds an entry that is no longer owed.
  logic         [ RetireIdxW-1:0] order_q     [NumEntries];
  logic         [ RetireIdxW-1:0] order_d     [NumEntries];
  logic         [OrderCountW-1:0] count_q;
  logic         [OrderCountW-1:0] count_d;
  logic         [ NumEntries-1:0] owed_q;
  logic         [ NumEntries-1:0] owed_d;

  // Request
  logic                           req_q;
  logic                           req_d;
  bgw_el_line_t                   line_q;
  bgw_el_line_t                   line_d;
  logic         [ RetireIdxW-1:0] tag_q;
  logic         [ RetireIdxW-1:0] tag_d;
  logic         [   TimeoutW-1:0] elapsed_q;
  logic         [   TimeoutW-1:0] elapsed_d;

  // ---------------------------------------------------------------------------
  // End of the outstanding request
  // ---------------------------------------------------------------------------
  logic                           ack_taken;
  logic                           withdraw;
  logic                           expire;
  logic                           finish;
  logic                           remove_owed;

  assign ack_taken = req_q && retire_ack_i && (retire_ack_tag_i == tag_q);
  assign withdraw = req_q && remove_i && (remove_index_i == tag_q);
  assign expire = req_q && !ack_taken && !withdraw && (elapsed_q >= timeout_i);
  assign finish = ack_taken || withdraw || expire;

  // ---------------------------------------------------------------------------
  // Order update
  // ---------------------------------------------------------------------------
  logic [ NumEntries-1:0] remove_hit;
  logic [ NumEntries-1:0] behind_removed;
  logic [ RetireIdxW-1:0] squeezed       [NumEntries];
  logic [ RetireIdxW-1:0] shifted        [NumEntries];
  logic [OrderCountW-1:0] remaining;
  logic [OrderCountW-1:0] tail;

  // The slots in use hold exactly the owed entries, so a match there stands
  // for the owed bit and keeps the bit's mux off the path to the payload.
  always_comb begin
    for (int j = 0; j < NumEntries; j++) begin
      remove_hit[j] = remove_i && !withdraw && (OrderCountW'(j) < count_q) &&
          (order_q[j] == remove_index_i);
    end
    remove_owed = |remove_hit;

    // Prefix OR, so every slot at or after the removed one moves down
    behind_removed = remove_hit;
    for (int s = 1; s < NumEntries; s = s * 2) begin
      behind_removed = behind_removed | (behind_removed << s);
    end

    for (int j = 0; j < NumEntries; j++) begin
      if (behind_removed[j]) begin
        squeezed[j] = (j + 1 < NumEntries) ? order_q[(j+1)%NumEntries] : '0;
      end else begin
        squeezed[j] = order_q[j];
      end
    end

    for (int j = 0; j < NumEntries; j++) begin
      if (finish) begin
        shifted[j] = (j + 1 < NumEntries) ? squeezed[(j+1)%NumEntries] : '0;
      end else begin
        shifted[j] = squeezed[j];
      end
    end

    remaining = count_q - OrderCountW'(remove_owed);
    tail      = remaining - OrderCountW'(finish);
    for (int j = 0; j < NumEntries; j++) begin
      order_d[j] = (push_i && (tail == OrderCountW'(j))) ? push_index_i : shifted[j];
    end
    count_d = tail + OrderCountW'(push_i);
  end

  always_comb begin
    owed_d = owed_q;
    for (int i = 0; i < NumEntries; i++) begin
      if (finish && (tag_q == RetireIdxW'(i))) begin
        owed_d[i] = 1'b0;
      end
      if (remove_i && (remove_index_i == RetireIdxW'(i))) begin
        owed_d[i] = 1'b0;
      end
      if (push_i && (push_index_i == RetireIdxW'(i))) begin
        owed_d[i] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Request machine
  // ---------------------------------------------------------------------------
  // The request rises for the oldest entry still owed after this edge, so a
  // remove at the rising edge takes its entry out of the choice.
  logic                          rise;
  logic         [RetireIdxW-1:0] head;
  bgw_el_line_t                  head_line;

  assign rise = !req_q && (remaining != '0);
  assign head = squeezed[0];

  always_comb begin
    head_line = '0;
    for (int i = 0; i < NumEntries; i++) begin
      if (head == RetireIdxW'(i)) begin
        head_line = lines_i[i];
      end
    end
  end

  always_comb begin
    req_d     = req_q;
    tag_d     = tag_q;
    line_d    = line_q;
    elapsed_d = elapsed_q;
    if (rise) begin
      req_d     = 1'b1;
      tag_d     = head;
      line_d    = head_line;
      elapsed_d = TimeoutW'(1);
    end else if (req_q) begin
      req_d     = !finish;
      elapsed_d = elapsed_q + TimeoutW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge warm_ni) begin
    if (!warm_ni) begin
      order_q   <= '{default: '0};
      count_q   <= '0;
      owed_q    <= '0;
      req_q     <= 1'b0;
      tag_q     <= '0;
      line_q    <= '0;
      elapsed_q <= '0;
    end else begin
      order_q   <= order_d;
      count_q   <= count_d;
      owed_q    <= owed_d;
      req_q     <= req_d;
      tag_q     <= tag_d;
      line_q    <= line_d;
      elapsed_q <= elapsed_d;
    end
  end

  assign retire_req_o = req_q;
  assign retire_set_o = line_q.set;
  assign retire_way_o = line_q.way;
  assign retire_tag_o = tag_q;
  assign expire_o     = expire;
  assign owed_o       = owed_q;

  // ---------------------------------------------------------------------------
  // Stale acknowledges
  // ---------------------------------------------------------------------------
  // The port takes no acknowledge while the warm reset holds the request
  // machine, so warm_ni gates the count. It changes only at clock edges.
  logic [SmallCountW-1:0] stale_count_q;

  assign stale_ack_o = warm_ni && retire_ack_i && !ack_taken;

  always_ff @(posedge clk_i or negedge por_ni) begin
    if (!por_ni) begin
      stale_count_q <= '0;
    end else if (stale_ack_o && (stale_count_q != '1)) begin
      stale_count_q <= stale_count_q + SmallCountW'(1);
    end
  end

  assign stale_count_o = stale_count_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  function automatic int unsigned owed_total(input logic [NumEntries-1:0] owed);
    int unsigned total = 0;
    for (int i = 0; i < NumEntries; i++) begin
      total += int'(owed[i]);
    end
    return total;
  endfunction

  // Every slot below the count is owed and appears once
  function automatic logic order_sound(input logic [RetireIdxW-1:0] order[NumEntries],
                                       input logic [OrderCountW-1:0] count,
                                       input logic [NumEntries-1:0] owed);
    logic sound = 1'b1;
    for (int j = 0; j < NumEntries; j++) begin
      if (OrderCountW'(j) < count) begin
        if ((owed & (NumEntries'(1) << order[j])) == '0) begin
          sound = 1'b0;
        end
        for (int k = j + 1; k < NumEntries; k++) begin
          if (OrderCountW'(k) < count && order[k] == order[j]) begin
            sound = 1'b0;
          end
        end
      end
    end
    return sound;
  endfunction

  `BGW_ASSERT(a_count_owed, int'(count_q) == int'(owed_total(owed_q)), clk_i, warm_ni)
  `BGW_ASSERT(a_order_sound, order_sound(order_q, count_q, owed_q), clk_i, warm_ni)
  `BGW_ASSERT(a_outstanding_head, req_q |-> (count_q != '0) && (order_q[0] == tag_q), clk_i,
              warm_ni)
  `BGW_ASSERT(a_push_new, push_i |-> (owed_q & (NumEntries'(1) << push_index_i)) == '0, clk_i,
              warm_ni)
  `BGW_ASSERT(a_push_or_remove, !(push_i && remove_i), clk_i, warm_ni)
  `BGW_ASSERT(a_payload_stable, retire_req_o && $past(retire_req_o) |-> $stable
                                ({retire_set_o, retire_way_o, retire_tag_o}), clk_i, warm_ni)
  `BGW_ASSERT_KNOWN(a_req_known, retire_req_o, clk_i, warm_ni)
  `BGW_COVER(c_expire, expire, clk_i, warm_ni)
  `BGW_COVER(c_withdraw, withdraw, clk_i, warm_ni)
  `BGW_COVER(c_remove_queued, remove_owed && count_q > OrderCountW'(1), clk_i, warm_ni)
`endif

endmodule
