// =============================================================================
// bgw_el_regs_read.sv
// Error logger read views of the other units
// =============================================================================

`include "bgw_assert.svh"

module bgw_el_regs_read
  import bgw_el_pkg::*;
(
    input logic clk_i,
    input logic warm_ni,

    // Access from the register file
    input  logic               read_i,
    input  logic [ElAddrW-3:0] addr_i,
    output logic               hit_o,
    output logic [ElDataW-1:0] data_o,

    // Counters and time base
    input bgw_el_port_counters_t                   data_counters_i,
    input bgw_el_port_counters_t                   tag_counters_i,
    input logic                  [      TimeW-1:0] time_i,
    input logic                  [SmallCountW-1:0] untracked_count_i,
    input logic                  [SmallCountW-1:0] stale_count_i,
    input logic                  [SmallCountW-1:0] lost_events_i,

    // First-error registers and log head
    input bgw_el_first_t                     first_ue_i,
    input bgw_el_first_t                     first_ce_i,
    input logic                              log_head_valid_i,
    input bgw_el_log_entry_t                 log_head_i,
    input logic              [LogCountW-1:0] log_count_i,

    // Table and tracker windows
    input bgw_el_table_entry_t table_entry_i,
    input logic                table_owed_i,
    input logic                table_outstanding_i,
    input bgw_el_track_entry_t track_entry_i
);

  // ---------------------------------------------------------------------------
  // Field positions
  // ---------------------------------------------------------------------------
  localparam int unsigned NumCounters = 10;
  localparam int unsigned ValueIdW = 4;
  localparam int unsigned NumValueIds = 2 ** ValueIdW;
  localparam logic [ValueIdW-1:0] TimeId = ValueIdW'(NumCounters);
  localparam int unsigned HalfW = ElDataW;
  localparam int unsigned HighW = TimeW - HalfW;
  localparam int unsigned CounterStrideW = 3;
  localparam int unsigned CounterBlockW = ValueIdW + CounterStrideW;

  localparam int unsigned HighSaturated = 31;

  localparam int unsigned FirstValid = 31;
  localparam int unsigned FirstOverflow = 30;
  localparam int unsigned FirstTagPort = 29;

  localparam int unsigned LogHeadValid = 31;

  localparam int unsigned HeadValid = 31;
  localparam int unsigned HeadUncorr = 20;
  localparam int unsigned HeadRepeatLo = 16;
  localparam int unsigned HeadIndexLo = 10;
  localparam int unsigned HeadCauseLo = 8;
  localparam int unsigned HeadReasonLo = 6;
  localparam int unsigned HeadReplaced = 5;
  localparam int unsigned HeadUntracked = 4;
  localparam int unsigned HeadInjected = 3;
  localparam int unsigned HeadTagPort = 2;
  localparam int unsigned HeadKindLo = 0;

  localparam int unsigned TableValid = 31;
  localparam int unsigned TableOwed = 30;
  localparam int unsigned TableOutstanding = 29;
  localparam int unsigned TableUnacked = 28;
  localparam int unsigned TableReasonLo = 8;

  localparam int unsigned TrackStateLo = 28;
  localparam int unsigned TrackCountLo = 0;

  // The counter decode takes the block from the upper address bits
  if (ElRegCounterBase[CounterBlockW-1:0] != '0) begin : g_base_check
    $error("counter base not aligned to its block");
  end

  // ---------------------------------------------------------------------------
  // Word builders
  // ---------------------------------------------------------------------------
  function automatic logic [ElDataW-1:0] line_word(
      input logic [SetW-1:0] set, input logic [WayW-1:0] way, input logic [MacroW-1:0] macro);
    logic [ElDataW-1:0] word;
    word = '0;
    word[ElFieldSetLo+:SetW] = set;
    word[ElFieldWayLo+:WayW] = way;
    word[ElFieldMacroLo+:MacroW] = macro;
    return word;
  endfunction

  function automatic logic [ElDataW-1:0] place_word(input logic [BitW-1:0] bit_index,
                                                    input logic [WordW-1:0] word_index);
    logic [ElDataW-1:0] word;
    word = '0;
    word[ElFieldBitLo+:BitW] = bit_index;
    word[ElFieldWordLo+:WordW] = word_index;
    return word;
  endfunction

  function automatic logic [ElDataW-1:0] first_word0(
      input logic valid, input logic overflow, input logic tag_port, input logic [SetW-1:0] set,
      input logic [WayW-1:0] way, input logic [MacroW-1:0] macro);
    logic [ElDataW-1:0] word;
    word = line_word(set, way, macro);
    word[FirstValid] = valid;
    word[FirstOverflow] = overflow;
    word[FirstTagPort] = tag_port;
    return word;
  endfunction

  function automatic logic [ElDataW-1:0] high_word(input logic saturated,
                                                   input logic [HighW-1:0] high);
    logic [ElDataW-1:0] word;
    word = '0;
    word[HighW-1:0] = high;
    word[HighSaturated] = saturated;
    return word;
  endfunction

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  logic                sel_counter;
  logic                sel_time_lo;
  logic                sel_time_hi;
  logic                sel_untracked;
  logic                sel_stale_acks;
  logic                sel_lost_events;
  logic                sel_first_ue0;
  logic                sel_first_ue1;
  logic                sel_first_ce0;
  logic                sel_first_ce1;
  logic                sel_log_status;
  logic                sel_log_head0;
  logic                sel_log_head1;
  logic                sel_log_head2;
  logic                sel_log_head3;
  logic                sel_log_head4;
  logic                sel_table_data;
  logic                sel_track_data;
  logic [ValueIdW-1:0] counter_id;
  logic                high_half;

  assign counter_id = addr_i[CounterStrideW-2+:ValueIdW];
  assign high_half = addr_i[0];

  assign sel_counter     = addr_i[ElAddrW-3:CounterBlockW-2] == ElRegCounterBase[ElAddrW-1:CounterBlockW]
                        && counter_id < ValueIdW'(NumCounters);
  assign sel_time_lo = addr_i == ElRegTimeLo[ElAddrW-1:2];
  assign sel_time_hi = addr_i == ElRegTimeHi[ElAddrW-1:2];
  assign sel_untracked = addr_i == ElRegUntracked[ElAddrW-1:2];
  assign sel_stale_acks = addr_i == ElRegStaleAcks[ElAddrW-1:2];
  assign sel_lost_events = addr_i == ElRegLostEvents[ElAddrW-1:2];
  assign sel_first_ue0 = addr_i == ElRegFirstUe0[ElAddrW-1:2];
  assign sel_first_ue1 = addr_i == ElRegFirstUe1[ElAddrW-1:2];
  assign sel_first_ce0 = addr_i == ElRegFirstCe0[ElAddrW-1:2];
  assign sel_first_ce1 = addr_i == ElRegFirstCe1[ElAddrW-1:2];
  assign sel_log_status = addr_i == ElRegLogStatus[ElAddrW-1:2];
  assign sel_log_head0 = addr_i == ElRegLogHead0[ElAddrW-1:2];
  assign sel_log_head1 = addr_i == ElRegLogHead1[ElAddrW-1:2];
  assign sel_log_head2 = addr_i == ElRegLogHead2[ElAddrW-1:2];
  assign sel_log_head3 = addr_i == ElRegLogHead3[ElAddrW-1:2];
  assign sel_log_head4 = addr_i == ElRegLogHead4[ElAddrW-1:2];
  assign sel_table_data = addr_i == ElRegTableData[ElAddrW-1:2];
  assign sel_track_data = addr_i == ElRegTrackData[ElAddrW-1:2];

  assign hit_o = sel_counter || sel_time_lo || sel_time_hi || sel_untracked || sel_stale_acks
              || sel_lost_events || sel_first_ue0 || sel_first_ue1 || sel_first_ce0
              || sel_first_ce1 || sel_log_status || sel_log_head0 || sel_log_head1
              || sel_log_head2 || sel_log_head3 || sel_log_head4 || sel_table_data
              || sel_track_data;

  // ---------------------------------------------------------------------------
  // 48-bit values
  // ---------------------------------------------------------------------------
  // Counters 0 to 9 and the time base, by value id
  bgw_el_counter_t                counters  [NumCounters];
  logic            [ ElDataW-1:0] low_words [NumValueIds];
  logic            [ ElDataW-1:0] high_words[NumValueIds];
  logic            [ValueIdW-1:0] value_id;
  logic            [ ElDataW-1:0] low_now;
  logic            [ ElDataW-1:0] high_now;
  logic                           low_read;

  assign counters[0] = data_counters_i.correctable;
  assign counters[1] = data_counters_i.uncorrectable;
  assign counters[2] = data_counters_i.merged;
  assign counters[3] = data_counters_i.processed;
  assign counters[4] = data_counters_i.lost;
  assign counters[5] = tag_counters_i.correctable;
  assign counters[6] = tag_counters_i.uncorrectable;
  assign counters[7] = tag_counters_i.merged;
  assign counters[8] = tag_counters_i.processed;
  assign counters[9] = tag_counters_i.lost;

  always_comb begin
    for (int i = 0; i < NumValueIds; i++) begin
      low_words[i]  = '0;
      high_words[i] = '0;
    end
    for (int i = 0; i < NumCounters; i++) begin
      low_words[i]  = counters[i].value[HalfW-1:0];
      high_words[i] = high_word(counters[i].saturated, counters[i].value[HalfW+:HighW]);
    end
    low_words[TimeId]  = time_i[HalfW-1:0];
    high_words[TimeId] = high_word(1'b0, time_i[HalfW+:HighW]);
  end

  assign value_id = (sel_time_lo || sel_time_hi) ? TimeId : counter_id;
  assign low_now  = low_words[value_id];
  assign high_now = high_words[value_id];
  assign low_read = read_i && ((sel_counter && !high_half) || sel_time_lo);

  // Snapshot of the high word at each low-word read
  logic                snap_valid_q;
  logic [ValueIdW-1:0] snap_id_q;
  logic [   HighW-1:0] snap_high_q;
  logic                snap_saturated_q;
  logic                snap_match;
  logic [ ElDataW-1:0] high_read;

  always_ff @(posedge clk_i or negedge warm_ni) begin
    if (!warm_ni) begin
      snap_valid_q     <= 1'b0;
      snap_id_q        <= '0;
      snap_high_q      <= '0;
      snap_saturated_q <= 1'b0;
    end else if (low_read) begin
      snap_valid_q     <= 1'b1;
      snap_id_q        <= value_id;
      snap_high_q      <= high_now[HighW-1:0];
      snap_saturated_q <= high_now[HighSaturated];
    end
  end

  assign snap_match = snap_valid_q && snap_id_q == value_id;

  always_comb begin
    high_read = high_now;
    if (snap_match) begin
      high_read                = '0;
      high_read[HighW-1:0]     = snap_high_q;
      high_read[HighSaturated] = snap_saturated_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Log head
  // ---------------------------------------------------------------------------
  // Every head word reads as zero while no event is shown
  bgw_el_event_t               head_event;
  logic          [ElDataW-1:0] head_word0;
  logic          [ElDataW-1:0] head_word1;
  logic          [ElDataW-1:0] head_word2;
  logic          [ElDataW-1:0] head_word3;
  logic          [ElDataW-1:0] head_word4;
  logic          [ElDataW-1:0] log_status_word;

  assign head_event = log_head_i.event_info;

  always_comb begin
    head_word0 = '0;
    head_word0[HeadValid] = 1'b1;
    head_word0[HeadUncorr] = head_event.report.uncorrectable;
    head_word0[HeadRepeatLo+:RepeatW] = head_event.repeat_count;
    head_word0[HeadIndexLo+:RetireIdxW] = head_event.index;
    head_word0[HeadCauseLo+:2] = head_event.cause;
    head_word0[HeadReasonLo+:2] = head_event.reason;
    head_word0[HeadReplaced] = head_event.replaced;
    head_word0[HeadUntracked] = head_event.untracked;
    head_word0[HeadInjected] = head_event.injected;
    head_word0[HeadTagPort] = head_event.tag_port;
    head_word0[HeadKindLo+:2] = head_event.kind;
    head_word1 = line_word(head_event.report.set, head_event.report.way, head_event.report.macro);
    head_word2 = place_word(head_event.report.bit_index, head_event.report.word);
    head_word3 = log_head_i.stamp[HalfW-1:0];
    head_word4 = '0;
    head_word4[HighW-1:0] = log_head_i.stamp[HalfW+:HighW];
    if (!log_head_valid_i) begin
      head_word0 = '0;
      head_word1 = '0;
      head_word2 = '0;
      head_word3 = '0;
      head_word4 = '0;
    end
  end

  always_comb begin
    log_status_word                = '0;
    log_status_word[LogHeadValid]  = log_head_valid_i;
    log_status_word[LogCountW-1:0] = log_count_i;
  end

  // ---------------------------------------------------------------------------
  // Windows
  // ---------------------------------------------------------------------------
  logic [ElDataW-1:0] table_word;
  logic [ElDataW-1:0] track_word;

  always_comb begin
    table_word                     = '0;
    table_word[TableValid]         = table_entry_i.valid;
    table_word[TableOwed]          = table_owed_i;
    table_word[TableOutstanding]   = table_outstanding_i;
    table_word[TableUnacked]       = table_entry_i.unacked;
    table_word[ElFieldSetLo+:SetW] = table_entry_i.line.set;
    table_word[ElFieldWayLo+:WayW] = table_entry_i.line.way;
    table_word[TableReasonLo+:2]   = table_entry_i.reason;
  end

  always_comb begin
    track_word                       = '0;
    track_word[TrackStateLo+:2]      = track_entry_i.state;
    track_word[ElFieldSetLo+:SetW]   = track_entry_i.set;
    track_word[ElFieldWayLo+:WayW]   = track_entry_i.way;
    track_word[TrackCountLo+:CountW] = track_entry_i.count;
  end

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  always_comb begin
    data_o = '0;
    unique case (1'b1)
      sel_counter && !high_half: data_o = low_now;
      sel_counter && high_half: data_o = high_read;
      sel_time_lo: data_o = low_now;
      sel_time_hi: data_o = high_read;
      sel_untracked: data_o = untracked_count_i;
      sel_stale_acks: data_o = stale_count_i;
      sel_lost_events: data_o = lost_events_i;
      sel_first_ue0:
      data_o = first_word0(
        first_ue_i.valid,
        first_ue_i.overflow,
        first_ue_i.tag_port,
        first_ue_i.report.set,
        first_ue_i.report.way,
        first_ue_i.report.macro
      );
      sel_first_ue1: data_o = place_word(first_ue_i.report.bit_index, first_ue_i.report.word);
      sel_first_ce0:
      data_o = first_word0(
        first_ce_i.valid,
        first_ce_i.overflow,
        first_ce_i.tag_port,
        first_ce_i.report.set,
        first_ce_i.report.way,
        first_ce_i.report.macro
      );
      sel_first_ce1: data_o = place_word(first_ce_i.report.bit_index, first_ce_i.report.word);
      sel_log_status: data_o = log_status_word;
      sel_log_head0: data_o = head_word0;
      sel_log_head1: data_o = head_word1;
      sel_log_head2: data_o = head_word2;
      sel_log_head3: data_o = head_word3;
      sel_log_head4: data_o = head_word4;
      sel_table_data: data_o = table_word;
      sel_track_data: data_o = track_word;
      default: data_o = '0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Unused inputs
  // ---------------------------------------------------------------------------
  logic unused_inputs;

  assign unused_inputs = first_ue_i.report.uncorrectable ^ first_ce_i.report.uncorrectable;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `BGW_ASSERT(a_snap_id_range, snap_valid_q |-> snap_id_q <= TimeId, clk_i, warm_ni)
  `BGW_ASSERT(a_snap_taken, low_read |=> snap_valid_q && snap_id_q == $past(value_id), clk_i,
              warm_ni)
  `BGW_ASSERT(a_head_empty, !log_head_valid_i && sel_log_head0 |-> data_o == '0, clk_i, warm_ni)

  `BGW_COVER(c_high_from_snapshot,
             read_i && high_half && sel_counter && snap_match && high_now != high_read, clk_i,
             warm_ni)
  `BGW_COVER(c_time_from_snapshot, read_i && sel_time_hi && snap_match && high_now != high_read,
             clk_i, warm_ni)

endmodule
