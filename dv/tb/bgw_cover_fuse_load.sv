// =============================================================================
// bgw_cover_fuse_load.sv
// Test plan cover points of fuse load
// =============================================================================

`include "bgw_assert.svh"

module bgw_cover_fuse_load
  import bgw_pkg::*;
(
  input logic           clk_i,
  input logic           rst_ni,
  input logic           decide_i,
  input logic           place_i,
  input logic           empty_i,
  input bgw_fuse_kind_e kind_i,
  input logic           parity_ok_i,
  input logic           macro_ok_i,
  input logic           addr_ok_i,
  input logic           slot_free_i
);

  logic judged;
  logic kind_ok;

  assign judged  = decide_i && !empty_i;
  assign kind_ok = kind_i == FuseKindRow || kind_i == FuseKindIo;

  // ---------------------------------------------------------------------------
  // Entry kinds read from the store
  // ---------------------------------------------------------------------------
  `BGW_COVER(c_load_empty, decide_i && empty_i, clk_i, rst_ni)
  `BGW_COVER(c_load_row, place_i && kind_i == FuseKindRow && slot_free_i, clk_i, rst_ni)
  `BGW_COVER(c_load_io, place_i && kind_i == FuseKindIo && slot_free_i, clk_i, rst_ni)
  `BGW_COVER(c_load_bad_kind_zero, judged && kind_i == FuseKindEmpty, clk_i, rst_ni)
  `BGW_COVER(c_load_bad_kind_invalid, judged && kind_i == FuseKindInvalid, clk_i, rst_ni)
  `BGW_COVER(c_load_bad_parity, judged && kind_ok && !parity_ok_i, clk_i, rst_ni)
  `BGW_COVER(c_load_bad_macro, judged && kind_ok && parity_ok_i && !macro_ok_i, clk_i, rst_ni)
  `BGW_COVER(c_load_bad_addr, judged && kind_ok && parity_ok_i && macro_ok_i && !addr_ok_i, clk_i,
             rst_ni)
  `BGW_COVER(c_load_no_free_slot, place_i && !slot_free_i, clk_i, rst_ni)

endmodule

bind bgw_fuse_load bgw_cover_fuse_load u_cover_fuse_load (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .decide_i    (state_q == StDecide),
  .place_i     (state_q == StPlace),
  .empty_i     (empty_q),
  .kind_i      (bgw_pkg::bgw_fuse_kind_e'(entry_q.kind)),
  .parity_ok_i (parity_ok),
  .macro_ok_i  (macro_ok),
  .addr_ok_i   (addr_ok),
  .slot_free_i ((entry_q.kind == FuseKindRow) ? (free_row != SlotCntW'(SpareRows)) :
                                                (free_io != SlotCntW'(SpareIos)))
);
