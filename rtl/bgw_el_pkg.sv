// =============================================================================
// bgw_el_pkg.sv
// Error logger types, widths and register map
// =============================================================================

package bgw_el_pkg;

  // ---------------------------------------------------------------------------
  // Slice organisation
  // ---------------------------------------------------------------------------
  localparam int unsigned SetW      = 11;
  localparam int unsigned WayW      = 4;
  localparam int unsigned NumWays   = 16;
  localparam int unsigned MacroW    = 8;
  localparam int unsigned WordW     = 11;
  localparam int unsigned BitW      = 8;
  localparam int unsigned LineW     = SetW + WayW;

  // ---------------------------------------------------------------------------
  // Sizes of the units
  // ---------------------------------------------------------------------------
  localparam int unsigned QueueDepth   = 8;
  localparam int unsigned RepeatW      = 4;
  localparam int unsigned RepeatMax    = 15;
  localparam int unsigned NumTrack     = 32;
  localparam int unsigned TrackIdxW    = 5;
  localparam int unsigned CountW       = 4;
  localparam int unsigned CountMax     = 15;
  localparam int unsigned NumRetire    = 64;
  localparam int unsigned RetireIdxW   = 6;
  localparam int unsigned CapW         = 4;
  localparam int unsigned LogDepth     = 64;
  localparam int unsigned LogIdxW      = 6;
  localparam int unsigned LogCountW    = 7;
  localparam int unsigned StageDepth   = 4;

  // ---------------------------------------------------------------------------
  // Counters and time
  // ---------------------------------------------------------------------------
  localparam int unsigned CounterW     = 48;
  localparam int unsigned TimeW        = 48;
  localparam int unsigned LeakW        = 48;
  localparam int unsigned TimeoutW     = 32;
  localparam int unsigned SmallCountW  = 32;

  // ---------------------------------------------------------------------------
  // Fixed latencies, in core cycles
  // ---------------------------------------------------------------------------
  // A report at a port in cycle 0 is registered at edge 1, queued at edge 2
  // and taken by the tracker at edge 3 when idle.
  localparam int unsigned LatUpdate    = 6;
  localparam int unsigned LatInsert    = 3;
  localparam int unsigned LatRequest   = 11;
  localparam int unsigned LatLookup    = 2;

  // ---------------------------------------------------------------------------
  // Report at a port
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic              uncorrectable;
    logic [SetW-1:0]   set;
    logic [WayW-1:0]   way;
    logic [MacroW-1:0] macro;
    logic [WordW-1:0]  word;
    logic [BitW-1:0]   bit_index;
  } bgw_el_report_t;

  localparam int unsigned ReportW = $bits(bgw_el_report_t);

  typedef struct packed {
    logic [SetW-1:0] set;
    logic [WayW-1:0] way;
  } bgw_el_line_t;

  // Queue entry offered to the tracker
  typedef struct packed {
    bgw_el_report_t       report;
    logic [RepeatW-1:0]   repeat_count;
  } bgw_el_item_t;

  // ---------------------------------------------------------------------------
  // Sources and reasons
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    SrcData   = 2'd0,
    SrcTag    = 2'd1,
    SrcInject = 2'd2
  } bgw_el_source_e;

  typedef enum logic [1:0] {
    ReasonThreshold     = 2'd0,
    ReasonUncorrectable = 2'd1,
    ReasonSoftware      = 2'd2
  } bgw_el_reason_e;

  typedef enum logic [1:0] {
    EvError   = 2'd0,
    EvRetire  = 2'd1,
    EvRefused = 2'd2,
    EvTimeout = 2'd3
  } bgw_el_event_e;

  // Refusal cause of an insert
  typedef enum logic [1:0] {
    CauseNone   = 2'd0,
    CauseFull   = 2'd1,
    CauseWayCap = 2'd2
  } bgw_el_cause_e;

  // ---------------------------------------------------------------------------
  // Tracker entries
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    TrackFree     = 2'd0,
    TrackCounting = 2'd1,
    TrackPending  = 2'd2,
    TrackParked   = 2'd3
  } bgw_el_track_state_e;

  typedef struct packed {
    bgw_el_track_state_e state;
    logic [SetW-1:0]     set;
    logic [WayW-1:0]     way;
    logic [CountW-1:0]   count;
  } bgw_el_track_entry_t;

  // ---------------------------------------------------------------------------
  // Retirement candidates and commands
  // ---------------------------------------------------------------------------
  typedef struct packed {
    bgw_el_line_t         line;
    bgw_el_reason_e       reason;
    logic [TrackIdxW-1:0] entry;
  } bgw_el_cand_t;

  typedef enum logic [1:0] {
    CandInserted  = 2'd0,
    CandDuplicate = 2'd1,
    CandRefused   = 2'd2
  } bgw_el_cand_result_e;

  typedef enum logic [1:0] {
    OpInsert      = 2'd0,
    OpInsertEvict = 2'd1,
    OpRemove      = 2'd2
  } bgw_el_op_e;

  typedef struct packed {
    bgw_el_op_e   op;
    bgw_el_line_t line;
  } bgw_el_cmd_t;

  // Outcome of a software command, as CMD_STATUS.RESULT shows it
  typedef enum logic [2:0] {
    CmdOk        = 3'd0,
    CmdPresent   = 3'd1,
    CmdFull      = 3'd2,
    CmdWayCap    = 3'd3,
    CmdNotFound  = 3'd4
  } bgw_el_cmd_result_e;

  // ---------------------------------------------------------------------------
  // Retired-line table entries
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic           valid;
    bgw_el_line_t   line;
    bgw_el_reason_e reason;
    logic           unacked;
  } bgw_el_table_entry_t;

  // ---------------------------------------------------------------------------
  // Log events
  // ---------------------------------------------------------------------------
  typedef struct packed {
    bgw_el_event_e        kind;
    logic                 tag_port;
    logic                 injected;
    logic                 untracked;
    logic                 replaced;
    bgw_el_reason_e       reason;
    bgw_el_cause_e        cause;
    logic [RetireIdxW-1:0] index;
    logic [RepeatW-1:0]   repeat_count;
    bgw_el_report_t       report;
  } bgw_el_event_t;

  typedef struct packed {
    bgw_el_event_t    event_info;
    logic [TimeW-1:0] stamp;
  } bgw_el_log_entry_t;

  localparam int unsigned EventW    = $bits(bgw_el_event_t);
  localparam int unsigned LogEntryW = $bits(bgw_el_log_entry_t);

  // ---------------------------------------------------------------------------
  // First-error registers
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic           valid;
    logic           overflow;
    logic           tag_port;
    bgw_el_report_t report;
  } bgw_el_first_t;

  // ---------------------------------------------------------------------------
  // Counters of one port
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                saturated;
    logic [CounterW-1:0] value;
  } bgw_el_counter_t;

  typedef struct packed {
    bgw_el_counter_t correctable;
    bgw_el_counter_t uncorrectable;
    bgw_el_counter_t merged;
    bgw_el_counter_t processed;
    bgw_el_counter_t lost;
  } bgw_el_port_counters_t;

  // ---------------------------------------------------------------------------
  // Interrupt causes, bit positions of IRQ_STATUS
  // ---------------------------------------------------------------------------
  typedef enum int unsigned {
    IrqEvent     = 0,
    IrqDataLost  = 1,
    IrqTagLost   = 2,
    IrqRefused   = 3,
    IrqTimeout   = 4,
    IrqLogDrop   = 5,
    IrqUncorr    = 6,
    IrqCmdDone   = 7,
    IrqStaleAck  = 8,
    IrqUntracked = 9,
    IrqSaturated = 10
  } bgw_el_irq_e;

  localparam int unsigned NumIrqs = 11;

  // ---------------------------------------------------------------------------
  // Register map, byte addresses
  // ---------------------------------------------------------------------------
  localparam int unsigned ElAddrW = 12;
  localparam int unsigned ElDataW = 32;

  localparam logic [ElAddrW-1:0] ElRegId          = 12'h000;
  localparam logic [ElAddrW-1:0] ElRegCtrl        = 12'h004;
  localparam logic [ElAddrW-1:0] ElRegThreshold   = 12'h008;
  localparam logic [ElAddrW-1:0] ElRegWayCap      = 12'h00C;
  localparam logic [ElAddrW-1:0] ElRegLeakLo      = 12'h010;
  localparam logic [ElAddrW-1:0] ElRegLeakHi      = 12'h014;
  localparam logic [ElAddrW-1:0] ElRegTimeout     = 12'h018;
  localparam logic [ElAddrW-1:0] ElRegStatus      = 12'h01C;
  localparam logic [ElAddrW-1:0] ElRegIrqStatus   = 12'h020;
  localparam logic [ElAddrW-1:0] ElRegIrqEnable   = 12'h024;
  localparam logic [ElAddrW-1:0] ElRegFatal       = 12'h028;
  localparam logic [ElAddrW-1:0] ElRegTimeLo      = 12'h030;
  localparam logic [ElAddrW-1:0] ElRegTimeHi      = 12'h034;

  // Counters: base + 8 * index, LO then HI; data port 0 to 4, tag port 5 to 9
  localparam logic [ElAddrW-1:0] ElRegCounterBase = 12'h100;

  localparam logic [ElAddrW-1:0] ElRegUntracked   = 12'h150;
  localparam logic [ElAddrW-1:0] ElRegStaleAcks   = 12'h154;
  localparam logic [ElAddrW-1:0] ElRegLostEvents  = 12'h158;

  localparam logic [ElAddrW-1:0] ElRegFirstUe0    = 12'h200;
  localparam logic [ElAddrW-1:0] ElRegFirstUe1    = 12'h204;
  localparam logic [ElAddrW-1:0] ElRegFirstCe0    = 12'h208;
  localparam logic [ElAddrW-1:0] ElRegFirstCe1    = 12'h20C;
  localparam logic [ElAddrW-1:0] ElRegFirstClear  = 12'h210;

  localparam logic [ElAddrW-1:0] ElRegLogStatus   = 12'h300;
  localparam logic [ElAddrW-1:0] ElRegLogHead0    = 12'h304;
  localparam logic [ElAddrW-1:0] ElRegLogHead1    = 12'h308;
  localparam logic [ElAddrW-1:0] ElRegLogHead2    = 12'h30C;
  localparam logic [ElAddrW-1:0] ElRegLogHead3    = 12'h310;
  localparam logic [ElAddrW-1:0] ElRegLogHead4    = 12'h314;
  localparam logic [ElAddrW-1:0] ElRegLogPop      = 12'h318;

  localparam logic [ElAddrW-1:0] ElRegInject0     = 12'h400;
  localparam logic [ElAddrW-1:0] ElRegInject1     = 12'h404;

  localparam logic [ElAddrW-1:0] ElRegCmd         = 12'h500;
  localparam logic [ElAddrW-1:0] ElRegCmdStatus   = 12'h504;

  localparam logic [ElAddrW-1:0] ElRegTableIndex  = 12'h600;
  localparam logic [ElAddrW-1:0] ElRegTableData   = 12'h604;
  localparam logic [ElAddrW-1:0] ElRegTrackIndex  = 12'h608;
  localparam logic [ElAddrW-1:0] ElRegTrackData   = 12'h60C;

  localparam logic [ElDataW-1:0] ElIdValue        = 32'h4247_4C01;

  // ---------------------------------------------------------------------------
  // Reset values of the configuration
  // ---------------------------------------------------------------------------
  localparam logic [CountW-1:0]   ThresholdReset = 4'd4;
  localparam logic [CapW-1:0]     WayCapReset    = 4'd2;
  localparam logic [LeakW-1:0]    LeakReset      = 48'd600_000_000;
  localparam logic [TimeoutW-1:0] TimeoutReset   = 32'd65_536;

  // ---------------------------------------------------------------------------
  // Register fields shared by several registers, low bit positions
  // ---------------------------------------------------------------------------
  // Line words: FIRST_*0, LOG_HEAD1, INJECT0, CMD, TABLE_DATA, TRACK_DATA
  localparam int unsigned ElFieldSetLo   = 16;
  localparam int unsigned ElFieldWayLo   = 12;
  localparam int unsigned ElFieldMacroLo = 0;

  // Bit and word: FIRST_*1, LOG_HEAD2, INJECT1
  localparam int unsigned ElFieldBitLo   = 16;
  localparam int unsigned ElFieldWordLo  = 0;

endpackage
