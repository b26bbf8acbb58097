// =============================================================================
// bgw_repair_pkg.sv
// Repair image word and fuse entry types
// =============================================================================

package bgw_repair_pkg;

  import bgw_pkg::*;

  // ---------------------------------------------------------------------------
  // Image geometry
  // ---------------------------------------------------------------------------
  localparam int unsigned ImageWords = NumMacros;
  localparam int unsigned SlotCntW = 3;
  localparam int unsigned BitCntW = 7;
  localparam int unsigned FuseOffsetW = 5;

  // Address limits of the two macro types
  localparam int unsigned FirstTagMacro = NumDataGroups * NumSlots;
  localparam int unsigned DataIos = DataBits;
  localparam int unsigned TagIos = TagBits;

  // ---------------------------------------------------------------------------
  // Repair register, bit 0 first on the chain
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic            en;
    logic [RowW-1:0] addr;
  } bgw_row_slot_t;

  typedef struct packed {
    logic           en;
    logic [IoW-1:0] addr;
  } bgw_io_slot_t;

  typedef struct packed {
    bgw_io_slot_t [SpareIos-1:0]   io;
    bgw_row_slot_t [SpareRows-1:0] row;
  } bgw_rep_reg_t;

  // ---------------------------------------------------------------------------
  // Image word of one macro
  // ---------------------------------------------------------------------------
  // Fused bits 0 to 3 belong to the row slots and 4 to 7 to the I/O slots
  typedef struct packed {
    bgw_result_e         outcome;
    logic [NumSlots-1:0] fused;
    bgw_rep_reg_t        slots;
  } bgw_image_t;

  localparam int unsigned ImageW = $bits(bgw_image_t);

  // ---------------------------------------------------------------------------
  // Fuse entry
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic              parity;
    logic [RowW-1:0]   addr;
    logic [MacroW-1:0] macro;
    bgw_fuse_kind_e    kind;
  } bgw_fuse_entry_t;

  localparam int unsigned FuseKindW = $bits(bgw_fuse_kind_e);

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // Enabled slots always form a prefix, so the count is the next free slot
  function automatic logic [SlotCntW-1:0] count_enables(input logic [SpareRows-1:0] enables);
    logic [SlotCntW-1:0] count;
    count = '0;
    for (int k = 0; k < SpareRows; k++) begin
      count = count + SlotCntW'(enables[k]);
    end
    return count;
  endfunction

  // Enables of the form 0...01...1
  function automatic logic slots_prefix(input logic [SpareRows-1:0] enables);
    return (enables & (enables + 1'b1)) == '0;
  endfunction

endpackage
