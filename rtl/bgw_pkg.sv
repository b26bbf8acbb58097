// =============================================================================
// bgw_pkg.sv
// Shared widths, types and slice configuration
// =============================================================================

package bgw_pkg;

  // ---------------------------------------------------------------------------
  // Slice configuration
  // ---------------------------------------------------------------------------
  localparam int unsigned NumSlots      = 8;
  localparam int unsigned NumGroups     = 17;
  localparam int unsigned NumDataGroups = 16;
  localparam int unsigned TagGroup      = 16;
  localparam int unsigned NumMacros     = NumSlots * NumGroups;

  localparam int unsigned SlotW  = 3;
  localparam int unsigned GroupW = 5;
  localparam int unsigned MacroW = 8;

  // ---------------------------------------------------------------------------
  // Macro geometry
  // ---------------------------------------------------------------------------
  localparam int unsigned MuxW      = 2;
  localparam int unsigned AddrW     = 11;
  localparam int unsigned RowW      = 9;
  localparam int unsigned IoW       = 8;

  localparam int unsigned DataWords = 1024;
  localparam int unsigned DataRows  = 256;
  localparam int unsigned DataBits  = 144;
  localparam int unsigned TagWords  = 2048;
  localparam int unsigned TagRows   = 512;
  localparam int unsigned TagBits   = 72;

  localparam int unsigned SpareRows = 4;
  localparam int unsigned SpareIos  = 4;
  localparam int unsigned SpareCntW = 3;

  // ---------------------------------------------------------------------------
  // Collection storage at the slice configuration
  // ---------------------------------------------------------------------------
  localparam int unsigned NumParents = SpareRows + SpareIos;
  localparam int unsigned NumChildren = SpareRows * (SpareIos - 1) + SpareIos * (SpareRows - 1);
  localparam int unsigned ParentIdxW = 3;

  // ---------------------------------------------------------------------------
  // March program
  // ---------------------------------------------------------------------------
  localparam int unsigned NumElems = 16;
  localparam int unsigned ElemIdxW = 4;
  localparam int unsigned MaxOps   = 8;
  localparam int unsigned OpIdxW   = 3;
  localparam int unsigned NumBgs   = 4;

  // ---------------------------------------------------------------------------
  // Fail report
  // ---------------------------------------------------------------------------
  localparam int unsigned ReportIos    = 4;
  localparam int unsigned FailCountW   = 3;
  localparam int unsigned FailCountSat = 5;

  // ---------------------------------------------------------------------------
  // Repair register and chains
  // ---------------------------------------------------------------------------
  localparam int unsigned RowSlotW     = 1 + RowW;
  localparam int unsigned IoSlotW      = 1 + IoW;
  localparam int unsigned RepRegW      = SpareRows * RowSlotW + SpareIos * IoSlotW;
  localparam int unsigned ChainW       = NumSlots * RepRegW;
  localparam int unsigned IoSlotBase   = SpareRows * RowSlotW;

  // ---------------------------------------------------------------------------
  // Fuse store
  // ---------------------------------------------------------------------------
  localparam int unsigned FuseWords    = 128;
  localparam int unsigned FuseWordW    = 32;
  localparam int unsigned FuseAddrW    = 7;
  localparam int unsigned FuseEntryW   = 20;
  localparam int unsigned FuseEntries  = (FuseWords * FuseWordW) / FuseEntryW;
  localparam int unsigned FuseEntryIdxW = 8;

  // ---------------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------------
  localparam int unsigned RegAddrW   = 14;
  localparam int unsigned RegDataW   = 32;
  localparam int unsigned WinWordW   = 3;
  localparam int unsigned TapStatusW = 8;

  // ---------------------------------------------------------------------------
  // Enums
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    BgSolid     = 2'd0,
    BgChecker   = 2'd1,
    BgRowStripe = 2'd2,
    BgColStripe = 2'd3
  } bgw_bg_e;

  typedef enum logic [1:0] {
    OrderRowFast    = 2'd0,
    OrderColFast    = 2'd1,
    OrderComplement = 2'd2,
    OrderReserved   = 2'd3
  } bgw_order_e;

  typedef enum logic {
    DirUp   = 1'b0,
    DirDown = 1'b1
  } bgw_dir_e;

  typedef enum logic [1:0] {
    FuseKindEmpty   = 2'd0,
    FuseKindRow     = 2'd1,
    FuseKindIo      = 2'd2,
    FuseKindInvalid = 2'd3
  } bgw_fuse_kind_e;

  // Per-macro outcome of one session, as kept in the repair image
  typedef enum logic [2:0] {
    ResNotRun    = 3'd0,
    ResNoFault   = 3'd1,
    ResRepaired  = 3'd2,
    ResIrrParent = 3'd3,
    ResIrrChild  = 3'd4,
    ResIrrMust   = 3'd5,
    ResIrrSearch = 3'd6,
    ResAborted   = 3'd7
  } bgw_result_e;

  // Repair unit commands from the scheduler
  typedef enum logic [2:0] {
    RepCmdLoad    = 3'd0,
    RepCmdPrepare = 3'd1,
    RepCmdMerge   = 3'd2,
    RepCmdProgram = 3'd3,
    RepCmdAbort   = 3'd4
  } bgw_rep_cmd_e;

  // Error codes reported in the ERROR register
  typedef enum logic [3:0] {
    ErrNone        = 4'd0,
    ErrBusy        = 4'd1,
    ErrImageValid  = 4'd2,
    ErrFuseEntry   = 4'd3,
    ErrFuseFull    = 4'd4,
    ErrFuseVerify  = 4'd5,
    ErrChain       = 4'd6,
    ErrBadCommand  = 4'd7
  } bgw_err_e;

  // ---------------------------------------------------------------------------
  // March element descriptor
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic inverse;
    logic write;
  } bgw_op_t;

  typedef struct packed {
    bgw_op_t [MaxOps-1:0] ops;
    logic [OpIdxW-1:0]    last_op;
    bgw_order_e           order;
    bgw_dir_e             dir;
  } bgw_elem_t;

  // ---------------------------------------------------------------------------
  // Test request, broadcast to every collar
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic              active;
    logic [GroupW-1:0] group;
    logic              valid;
    logic              write;
    logic [AddrW-1:0]  addr;
    bgw_bg_e           bg;
    logic              inverse;
    logic              eos;
    logic              abort;
  } bgw_test_req_t;

  // ---------------------------------------------------------------------------
  // Fail report of one slot
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                           valid;
    logic [RowW-1:0]                row;
    logic [FailCountW-1:0]          count;
    logic [ReportIos-1:0][IoW-1:0]  io;
    logic                           eos;
    logic                           abort;
  } bgw_fail_t;

  // ---------------------------------------------------------------------------
  // Collection bank
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [MacroW-1:0]    macro;
    logic [SpareCntW-1:0] ar;
    logic [SpareCntW-1:0] ac;
  } bgw_spares_t;

  // A line-only parent holds a must-repair line with no fault point of its own
  typedef struct packed {
    logic            valid;
    logic            line_only;
    logic            row_must;
    logic            io_must;
    logic [RowW-1:0] row;
    logic [IoW-1:0]  io;
  } bgw_parent_t;

  // other is the I/O for a row child and the row for an I/O child
  typedef struct packed {
    logic                  valid;
    logic                  on_row;
    logic [ParentIdxW-1:0] parent;
    logic [RowW-1:0]       other;
  } bgw_child_t;

  typedef struct packed {
    bgw_spares_t spares;
    logic        any_fault;
    logic        parent_overflow;
    logic        child_overflow;
    logic        must_overflow;
  } bgw_bank_hdr_t;

  // ---------------------------------------------------------------------------
  // Analysis result of one macro
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [MacroW-1:0]              macro;
    bgw_result_e                    status;
    logic                           finished;
    logic [SpareRows-1:0]           row_en;
    logic [SpareRows-1:0][RowW-1:0] rows;
    logic [SpareIos-1:0]            io_en;
    logic [SpareIos-1:0][IoW-1:0]   ios;
  } bgw_result_t;

  // ---------------------------------------------------------------------------
  // Register access from the APB slave and the TAP
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                valid;
    logic                write;
    logic [RegAddrW-1:0] addr;
    logic [RegDataW-1:0] wdata;
  } bgw_reg_req_t;

  typedef struct packed {
    logic                ready;
    logic                err;
    logic [RegDataW-1:0] rdata;
  } bgw_reg_rsp_t;

  // ---------------------------------------------------------------------------
  // Repair unit status towards the scheduler
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                     err;
    bgw_err_e                 code;
    logic [FuseEntryIdxW-1:0] entry;
    logic                     new_spares;
    logic                     irreparable;
    logic                     any_fault;
  } bgw_rep_status_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic is_tag_group(input logic [GroupW-1:0] group);
    return group == GroupW'(TagGroup);
  endfunction

  // Background bit of one word before the polarity is applied. The arms assign
  // and the function returns once, because line coverage counts no arm that
  // returns from inside the case.
  function automatic logic bg_bit(input bgw_bg_e bg, input logic [RowW-1:0] row,
                                  input logic [MuxW-1:0] mux);
    logic value;
    unique case (bg)
      BgSolid:     value = 1'b0;
      BgChecker:   value = row[0] ^ mux[0];
      BgRowStripe: value = row[0];
      default:     value = mux[0];
    endcase
    return value;
  endfunction

endpackage
