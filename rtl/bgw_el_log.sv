// =============================================================================
// bgw_el_log.sv
// Event log, time base and first-error registers
// =============================================================================

`include "bgw_assert.svh"

module bgw_el_log
  import bgw_el_pkg::*;
(
    input logic clk_i,
    input logic por_ni,

    // Events from the tracker and the retire unit
    input logic          track_event_valid_i,
    input bgw_el_event_t track_event_i,
    input logic          retire_event_valid_i,
    input bgw_el_event_t retire_event_i,

    // Input registers of the ports
    input logic           data_in_valid_i,
    input bgw_el_report_t data_in_report_i,
    input logic           tag_in_valid_i,
    input bgw_el_report_t tag_in_report_i,

    // First-error registers
    input  logic          [1:0] first_clear_i,
    output bgw_el_first_t       first_ue_o,
    output bgw_el_first_t       first_ce_o,

    // Log head and status
    input  logic                              pop_i,
    output logic                              head_valid_o,
    output bgw_el_log_entry_t                 head_o,
    output logic              [LogCountW-1:0] count_o,
    output logic              [    TimeW-1:0] time_o,
    output logic                              written_o,
    output logic                              dropped_o,
    output logic              [SmallCountW-1:0] lost_events_o
);

  localparam int unsigned StageCountW = $clog2(StageDepth + 1);
  localparam int unsigned DropW       = 2;

  // ---------------------------------------------------------------------------
  // Time base
  // ---------------------------------------------------------------------------
  logic [TimeW-1:0] time_q;

  always_ff @(posedge clk_i or negedge por_ni) begin
    if (!por_ni) begin
      time_q <= '0;
    end else begin
      time_q <= time_q + TimeW'(1);
    end
  end

  assign time_o = time_q;

  // ---------------------------------------------------------------------------
  // Staging queue
  // ---------------------------------------------------------------------------
  // Entry 0 is the oldest. It leaves at every edge, into the log or dropped,
  // and the events of the cycle take the places behind what remains, the
  // tracker's first.
  bgw_el_log_entry_t [ StageDepth-1:0] stage_q;
  bgw_el_log_entry_t [ StageDepth-1:0] stage_d;
  logic              [StageCountW-1:0] stage_count_q;
  logic              [StageCountW-1:0] stage_count_d;

  logic                                stage_leave;
  logic              [StageCountW-1:0] stage_base;
  logic                                track_accept;
  logic                                retire_accept;
  logic              [StageCountW-1:0] retire_place;
  bgw_el_log_entry_t                   track_entry;
  bgw_el_log_entry_t                   retire_entry;

  assign stage_leave   = stage_count_q != '0;
  assign stage_base    = stage_count_q - StageCountW'(stage_leave);
  assign track_accept  = track_event_valid_i && stage_base < StageCountW'(StageDepth);
  assign retire_place  = stage_base + StageCountW'(track_accept);
  assign retire_accept = retire_event_valid_i && retire_place < StageCountW'(StageDepth);

  assign track_entry  = '{event_info: track_event_i, stamp: time_q};
  assign retire_entry = '{event_info: retire_event_i, stamp: time_q};

  always_comb begin
    for (int i = 0; i < StageDepth; i++) begin
      if (track_accept && stage_base == StageCountW'(i)) begin
        stage_d[i] = track_entry;
      end else if (retire_accept && retire_place == StageCountW'(i)) begin
        stage_d[i] = retire_entry;
      end else if (stage_leave && i < StageDepth - 1) begin
        stage_d[i] = stage_q[(i+1)%StageDepth];
      end else begin
        stage_d[i] = stage_q[i];
      end
    end
  end

  assign stage_count_d = stage_base + StageCountW'(track_accept) + StageCountW'(retire_accept);

  always_ff @(posedge clk_i or negedge por_ni) begin
    if (!por_ni) begin
      stage_q       <= '0;
      stage_count_q <= '0;
    end else begin
      stage_q       <= stage_d;
      stage_count_q <= stage_count_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Log pointers
  // ---------------------------------------------------------------------------
  logic [  LogIdxW-1:0] write_ptr_q;
  logic [  LogIdxW-1:0] read_ptr_q;
  logic [LogCountW-1:0] count_q;
  logic                 log_full;
  logic                 log_write;
  logic                 log_drop;
  logic                 log_pop;

  assign log_full  = count_q == LogCountW'(LogDepth);
  assign log_write = stage_leave && !log_full;
  assign log_drop  = stage_leave && log_full;
  assign log_pop   = pop_i && count_q != '0;

  always_ff @(posedge clk_i or negedge por_ni) begin
    if (!por_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      write_ptr_q <= write_ptr_q + LogIdxW'(log_write);
      read_ptr_q  <= read_ptr_q + LogIdxW'(log_pop);
      count_q     <= count_q + LogCountW'(log_write) - LogCountW'(log_pop);
    end
  end

  assign count_o   = count_q;
  assign written_o = log_write;

  // ---------------------------------------------------------------------------
  // Event RAM
  // ---------------------------------------------------------------------------
  // The oldest event is read whenever the log holds one. The read never meets
  // a write of the same word, because that word is written only into an
  // empty log and a full log takes no write.
  logic              read_enable;
  bgw_el_log_entry_t read_data;

  assign read_enable = count_q != '0;

  bgw_ram_1r1w #(
      .Words(LogDepth),
      .Width(LogEntryW)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (log_write),
      .waddr_i(write_ptr_q),
      .wdata_i(stage_q[0]),
      .re_i   (read_enable),
      .raddr_i(read_ptr_q),
      .rdata_o(read_data)
  );

  // ---------------------------------------------------------------------------
  // Head registers
  // ---------------------------------------------------------------------------
  // The head is loaded straight from the read data, so it shows the log as it
  // was two edges before. A pop clears it at its edge and the next one, which
  // hides the popped event still in flight. Words never written are masked,
  // because the RAM has no reset.
  logic              read_valid_q;
  logic              popped_q;
  logic              head_valid_q;
  bgw_el_log_entry_t head_q;

  always_ff @(posedge clk_i or negedge por_ni) begin
    if (!por_ni) begin
      read_valid_q <= 1'b0;
      popped_q     <= 1'b0;
      head_valid_q <= 1'b0;
      head_q       <= '0;
    end else begin
      read_valid_q <= read_enable;
      popped_q     <= log_pop;
      if (log_pop || popped_q || !read_valid_q) begin
        head_valid_q <= 1'b0;
        head_q       <= '0;
      end else begin
        head_valid_q <= 1'b1;
        head_q       <= read_data;
      end
    end
  end

  assign head_valid_o = head_valid_q;
  assign head_o       = head_q;

  // ---------------------------------------------------------------------------
  // Dropped events
  // ---------------------------------------------------------------------------
  logic [      DropW-1:0] drops;
  logic [SmallCountW-1:0] lost_events_q;
  logic [  SmallCountW:0] lost_events_sum;

  assign drops = DropW'(log_drop)
               + DropW'(track_event_valid_i && !track_accept)
               + DropW'(retire_event_valid_i && !retire_accept);

  assign lost_events_sum = {1'b0, lost_events_q} + (SmallCountW + 1)'(drops);

  always_ff @(posedge clk_i or negedge por_ni) begin
    if (!por_ni) begin
      lost_events_q <= '0;
    end else if (lost_events_sum[SmallCountW]) begin
      lost_events_q <= '1;
    end else begin
      lost_events_q <= lost_events_sum[SmallCountW-1:0];
    end
  end

  assign dropped_o     = drops != '0;
  assign lost_events_o = lost_events_q;

  // ---------------------------------------------------------------------------
  // First-error registers
  // ---------------------------------------------------------------------------
  // A register cleared at an edge takes a report of that edge. The data port
  // wins when both ports find it empty, and the tag port's report then sets
  // the overflow bit.
  function automatic bgw_el_first_t first_next(
      input bgw_el_first_t first, input logic clear, input logic data_hit,
      input logic tag_hit, input bgw_el_report_t data_report,
      input bgw_el_report_t tag_report);
    bgw_el_first_t next;

    next = clear ? '0 : first;
    if (next.valid) begin
      next.overflow = next.overflow || data_hit || tag_hit;
    end else if (data_hit) begin
      next = '{valid: 1'b1, overflow: tag_hit, tag_port: 1'b0, report: data_report};
    end else if (tag_hit) begin
      next = '{valid: 1'b1, overflow: 1'b0, tag_port: 1'b1, report: tag_report};
    end
    return next;
  endfunction

  bgw_el_first_t first_ue_q;
  bgw_el_first_t first_ce_q;
  logic          data_ue;
  logic          data_ce;
  logic          tag_ue;
  logic          tag_ce;

  assign data_ue = data_in_valid_i && data_in_report_i.uncorrectable;
  assign data_ce = data_in_valid_i && !data_in_report_i.uncorrectable;
  assign tag_ue  = tag_in_valid_i && tag_in_report_i.uncorrectable;
  assign tag_ce  = tag_in_valid_i && !tag_in_report_i.uncorrectable;

  always_ff @(posedge clk_i or negedge por_ni) begin
    if (!por_ni) begin
      first_ue_q <= '0;
      first_ce_q <= '0;
    end else begin
      first_ue_q <= first_next(first_ue_q, first_clear_i[0], data_ue, tag_ue,
                               data_in_report_i, tag_in_report_i);
      first_ce_q <= first_next(first_ce_q, first_clear_i[1], data_ce, tag_ce,
                               data_in_report_i, tag_in_report_i);
    end
  end

  assign first_ue_o = first_ue_q;
  assign first_ce_o = first_ce_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `BGW_ASSERT_KNOWN(a_events_known, {track_event_valid_i, retire_event_valid_i}, clk_i, por_ni)
  `BGW_ASSERT_KNOWN(a_pop_known, pop_i, clk_i, por_ni)
  `BGW_ASSERT_KNOWN(a_head_known, {head_valid_o, head_o}, clk_i, por_ni)

  `BGW_ASSERT(a_count_range, count_q <= LogCountW'(LogDepth), clk_i, por_ni)
  `BGW_ASSERT(a_stage_range, stage_count_q <= StageCountW'(StageDepth), clk_i, por_ni)
  `BGW_ASSERT(a_pointers, write_ptr_q - read_ptr_q == LogIdxW'(count_q), clk_i, por_ni)

  // The head shows the log as it was two edges before, and nothing for two
  // cycles after a pop
  `BGW_ASSERT(a_head_valid,
              ##2 (head_valid_o == ($past(count_q, 2) != '0 && !$past(log_pop, 1)
                                    && !$past(log_pop, 2))), clk_i, por_ni)

  `BGW_COVER(c_stage_full, stage_count_q == StageCountW'(StageDepth), clk_i, por_ni)
  `BGW_COVER(c_log_drop, log_drop && pop_i, clk_i, por_ni)
  `BGW_COVER(c_write_pop, log_write && log_pop, clk_i, por_ni)

endmodule
