// =============================================================================
// bgw_fuse_prog.sv
// Fuse entry compression, programming and read-back
// =============================================================================

`include "bgw_assert.svh"

module bgw_fuse_prog
  import bgw_pkg::*;
  import bgw_repair_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Control
    input  logic                         start_i,
    input  logic     [FuseEntryIdxW-1:0] first_entry_i,
    output logic                         done_o,
    output logic                         err_o,
    output bgw_err_e                     code_o,
    output logic     [FuseEntryIdxW-1:0] next_entry_o,

    // Image port
    output logic                    ram_req_o,
    output logic                    ram_we_o,
    output logic       [MacroW-1:0] ram_addr_o,
    output bgw_image_t              ram_wdata_o,
    input  logic                    ram_gnt_i,
    input  logic                    ram_rvalid_i,
    input  bgw_image_t              ram_rdata_i,

    // Fuse ports
    output logic                 fuse_rd_req_o,
    output logic [FuseAddrW-1:0] fuse_rd_addr_o,
    input  logic                 fuse_rd_ack_i,
    input  logic [FuseWordW-1:0] fuse_rd_data_i,
    output logic                 fuse_pg_req_o,
    output logic [FuseAddrW-1:0] fuse_pg_addr_o,
    output logic [FuseWordW-1:0] fuse_pg_data_o,
    input  logic                 fuse_pg_ack_i
);

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    StIdle,
    StMacroRead,
    StMacroWait,
    StSlot,
    StNext,
    StBuild,
    StParity,
    StAlign,
    StPgIssue,
    StPgWait,
    StRdIssue,
    StRdWait,
    StJudge,
    StImageWrite,
    StBlown,
    StFinish
  } state_e;

  // Body is every entry bit but the kind, Blow makes the entry kind 3
  typedef enum logic [1:0] {
    PhBody,
    PhKind,
    PhBlow
  } phase_e;

  localparam int unsigned PosW = FuseAddrW + FuseOffsetW;
  localparam int unsigned SpanW = 2 * FuseWordW;
  localparam int unsigned LastMacro = NumMacros - 1;
  localparam int unsigned LastSlot = NumSlots - 1;
  localparam int unsigned StraddleFrom = FuseWordW - FuseEntryW;

  state_e state_d, state_q;
  phase_e phase_d, phase_q;
  logic [MacroW-1:0] macro_d, macro_q;
  logic [SlotW-1:0] slot_d, slot_q;
  bgw_image_t image_d, image_q;
  logic [FuseEntryIdxW-1:0] index_d, index_q;
  logic [FuseEntryIdxW-1:0] first_d, first_q;
  logic retry_d, retry_q;
  bgw_fuse_entry_t entry_d, entry_q;
  logic [FuseAddrW-1:0] word_d, word_q;
  logic [FuseOffsetW-1:0] offset_d, offset_q;
  logic straddle_d, straddle_q;
  logic [SpanW-1:0] data_d, data_q;
  logic [SpanW-1:0] mask_d, mask_q;
  logic [SpanW-1:0] kind_mask_d, kind_mask_q;
  logic hi_d, hi_q;
  logic mismatch_d, mismatch_q;
  logic rd_req_d, rd_req_q;
  logic pg_req_d, pg_req_q;
  logic [FuseAddrW-1:0] fuse_addr_d, fuse_addr_q;
  logic [FuseWordW-1:0] pg_data_d, pg_data_q;
  logic done_d, done_q;
  logic err_d, err_q;
  bgw_err_e code_d, code_q;

  // ---------------------------------------------------------------------------
  // Entry of the current slot
  // ---------------------------------------------------------------------------
  logic             row_slot;
  logic [SlotW-2:0] slot_index;
  logic             slot_enabled;
  logic [ RowW-1:0] slot_addr;
  logic [ PosW-1:0] position;

  assign row_slot   = slot_q < SlotW'(SpareRows);
  assign slot_index = slot_q[SlotW-2:0];

  always_comb begin
    if (row_slot) begin
      slot_enabled = image_q.slots.row[slot_index].en;
      slot_addr    = image_q.slots.row[slot_index].addr;
    end else begin
      slot_enabled = image_q.slots.io[slot_index].en;
      slot_addr    = RowW'(image_q.slots.io[slot_index].addr);
    end
  end

  // Bit position 20j as 16j + 4j
  assign position = (PosW'(index_q) << 4) + (PosW'(index_q) << 2);

  // ---------------------------------------------------------------------------
  // Word halves of the current request
  // ---------------------------------------------------------------------------
  logic [FuseWordW-1:0] data_half;
  logic [FuseWordW-1:0] mask_half;
  logic [FuseWordW-1:0] kind_half;
  logic [FuseWordW-1:0] expect_half;

  assign data_half   = hi_q ? data_q[SpanW-1:FuseWordW] : data_q[FuseWordW-1:0];
  assign mask_half   = hi_q ? mask_q[SpanW-1:FuseWordW] : mask_q[FuseWordW-1:0];
  assign kind_half   = hi_q ? kind_mask_q[SpanW-1:FuseWordW] : kind_mask_q[FuseWordW-1:0];
  assign expect_half = (phase_q == PhBody) ? (data_half & ~kind_half) : data_half;

  always_comb begin
    state_d     = state_q;
    phase_d     = phase_q;
    macro_d     = macro_q;
    slot_d      = slot_q;
    image_d     = image_q;
    index_d     = index_q;
    first_d     = first_q;
    retry_d     = retry_q;
    entry_d     = entry_q;
    word_d      = word_q;
    offset_d    = offset_q;
    straddle_d  = straddle_q;
    data_d      = data_q;
    mask_d      = mask_q;
    kind_mask_d = kind_mask_q;
    hi_d        = hi_q;
    mismatch_d  = mismatch_q;
    rd_req_d    = rd_req_q;
    pg_req_d    = pg_req_q;
    fuse_addr_d = fuse_addr_q;
    pg_data_d   = pg_data_q;
    done_d      = 1'b0;
    err_d       = err_q;
    code_d      = code_q;
    ram_req_o   = 1'b0;
    ram_we_o    = 1'b0;

    unique case (state_q)
      StIdle: begin
        if (start_i) begin
          macro_d = '0;
          slot_d  = '0;
          index_d = first_entry_i;
          first_d = first_entry_i;
          retry_d = 1'b0;
          err_d   = 1'b0;
          code_d  = ErrNone;
          state_d = StMacroRead;
        end
      end

      // Image walk, macro by macro and slot by slot
      StMacroRead: begin
        ram_req_o = 1'b1;
        if (ram_gnt_i) begin
          state_d = StMacroWait;
        end
      end

      StMacroWait: begin
        if (ram_rvalid_i) begin
          image_d = ram_rdata_i;
          slot_d  = '0;
          state_d = StSlot;
        end
      end

      StSlot: begin
        if (slot_enabled && !image_q.fused[slot_q]) begin
          state_d = StBuild;
        end else begin
          state_d = StNext;
        end
      end

      StNext: begin
        if (slot_q == SlotW'(LastSlot)) begin
          if (macro_q == MacroW'(LastMacro)) begin
            state_d = StFinish;
          end else begin
            macro_d = macro_q + 1'b1;
            state_d = StMacroRead;
          end
        end else begin
          slot_d  = slot_q + 1'b1;
          state_d = StSlot;
        end
      end

      // Entry build, parity and alignment in separate steps
      StBuild: begin
        if (index_q >= FuseEntryIdxW'(FuseEntries)) begin
          err_d   = 1'b1;
          code_d  = ErrFuseFull;
          state_d = StFinish;
        end else begin
          entry_d.kind   = row_slot ? FuseKindRow : FuseKindIo;
          entry_d.macro  = macro_q;
          entry_d.addr   = slot_addr;
          entry_d.parity = 1'b0;
          word_d         = position[PosW-1:FuseOffsetW];
          offset_d       = position[FuseOffsetW-1:0];
          state_d        = StParity;
        end
      end

      StParity: begin
        entry_d.parity = ~^entry_q[FuseEntryW-2:0];
        state_d        = StAlign;
      end

      StAlign: begin
        data_d      = SpanW'(entry_q) << offset_q;
        mask_d      = SpanW'({FuseEntryW{1'b1}}) << offset_q;
        kind_mask_d = SpanW'({FuseKindW{1'b1}}) << offset_q;
        straddle_d  = offset_q > FuseOffsetW'(StraddleFrom);
        phase_d     = PhBody;
        hi_d        = 1'b0;
        mismatch_d  = 1'b0;
        state_d     = StPgIssue;
      end

      // One program request per word, kind bits alone in their own request
      StPgIssue: begin
        pg_req_d    = 1'b1;
        fuse_addr_d = word_q + FuseAddrW'(hi_q);
        unique case (phase_q)
          PhBody:  pg_data_d = data_half & ~kind_half;
          PhKind:  pg_data_d = data_half & kind_half;
          default: pg_data_d = mask_half;
        endcase
        state_d = StPgWait;
      end

      StPgWait: begin
        if (fuse_pg_ack_i) begin
          pg_req_d = 1'b0;
          if ((phase_q != PhKind) && straddle_q && !hi_q) begin
            hi_d    = 1'b1;
            state_d = StPgIssue;
          end else begin
            hi_d    = 1'b0;
            state_d = StRdIssue;
          end
        end
      end

      StRdIssue: begin
        rd_req_d    = 1'b1;
        fuse_addr_d = word_q + FuseAddrW'(hi_q);
        state_d     = StRdWait;
      end

      StRdWait: begin
        if (fuse_rd_ack_i) begin
          rd_req_d = 1'b0;
          if (((fuse_rd_data_i ^ expect_half) & mask_half) != '0) begin
            mismatch_d = 1'b1;
          end
          if (straddle_q && !hi_q) begin
            hi_d    = 1'b1;
            state_d = StRdIssue;
          end else begin
            state_d = StJudge;
          end
        end
      end

      // A blown entry is read back too, so every program is followed by a read
      StJudge: begin
        hi_d = 1'b0;
        if (phase_q == PhBlow) begin
          state_d = StBlown;
        end else if (mismatch_q) begin
          phase_d = PhBlow;
          state_d = StPgIssue;
        end else if (phase_q == PhBody) begin
          phase_d = PhKind;
          state_d = StPgIssue;
        end else begin
          image_d.fused[slot_q] = 1'b1;
          retry_d               = 1'b0;
          index_d               = index_q + 1'b1;
          state_d               = StImageWrite;
        end
      end

      StImageWrite: begin
        ram_req_o = 1'b1;
        ram_we_o  = 1'b1;
        if (ram_gnt_i) begin
          state_d = StNext;
        end
      end

      // The slot gets one more entry, a second failure ends programming
      StBlown: begin
        index_d = index_q + 1'b1;
        if (retry_q) begin
          err_d   = 1'b1;
          code_d  = ErrFuseVerify;
          state_d = StFinish;
        end else begin
          retry_d = 1'b1;
          state_d = StBuild;
        end
      end

      StFinish: begin
        done_d  = 1'b1;
        state_d = StIdle;
      end

      default: state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= StIdle;
      phase_q     <= PhBody;
      macro_q     <= '0;
      slot_q      <= '0;
      image_q     <= '0;
      index_q     <= '0;
      first_q     <= '0;
      retry_q     <= 1'b0;
      entry_q     <= '0;
      word_q      <= '0;
      offset_q    <= '0;
      straddle_q  <= 1'b0;
      data_q      <= '0;
      mask_q      <= '0;
      kind_mask_q <= '0;
      hi_q        <= 1'b0;
      mismatch_q  <= 1'b0;
      rd_req_q    <= 1'b0;
      pg_req_q    <= 1'b0;
      fuse_addr_q <= '0;
      pg_data_q   <= '0;
      done_q      <= 1'b0;
      err_q       <= 1'b0;
      code_q      <= ErrNone;
    end else begin
      state_q     <= state_d;
      phase_q     <= phase_d;
      macro_q     <= macro_d;
      slot_q      <= slot_d;
      image_q     <= image_d;
      index_q     <= index_d;
      first_q     <= first_d;
      retry_q     <= retry_d;
      entry_q     <= entry_d;
      word_q      <= word_d;
      offset_q    <= offset_d;
      straddle_q  <= straddle_d;
      data_q      <= data_d;
      mask_q      <= mask_d;
      kind_mask_q <= kind_mask_d;
      hi_q        <= hi_d;
      mismatch_q  <= mismatch_d;
      rd_req_q    <= rd_req_d;
      pg_req_q    <= pg_req_d;
      fuse_addr_q <= fuse_addr_d;
      pg_data_q   <= pg_data_d;
      done_q      <= done_d;
      err_q       <= err_d;
      code_q      <= code_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign ram_addr_o     = macro_q;
  assign ram_wdata_o    = image_q;
  assign fuse_rd_req_o  = rd_req_q;
  assign fuse_rd_addr_o = fuse_addr_q;
  assign fuse_pg_req_o  = pg_req_q;
  assign fuse_pg_addr_o = fuse_addr_q;
  assign fuse_pg_data_o = pg_data_q;
  assign done_o         = done_q;
  assign err_o          = err_q;
  assign code_o         = code_q;
  assign next_entry_o   = index_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // Fuse handshakes
  `BGW_ASSERT(a_rd_held, (fuse_rd_req_o && !fuse_rd_ack_i) |=> (fuse_rd_req_o && $stable
                         (fuse_rd_addr_o)), clk_i, rst_ni)
  `BGW_ASSERT(a_pg_held, (fuse_pg_req_o && !fuse_pg_ack_i) |=> (fuse_pg_req_o && $stable
                         (fuse_pg_addr_o) && $stable(fuse_pg_data_o)), clk_i, rst_ni)
  `BGW_ASSERT(a_rd_gap, (fuse_rd_req_o && fuse_rd_ack_i) |=> !fuse_rd_req_o, clk_i, rst_ni)
  `BGW_ASSERT(a_pg_gap, (fuse_pg_req_o && fuse_pg_ack_i) |=> !fuse_pg_req_o, clk_i, rst_ni)
  `BGW_ASSERT(a_one_request, !(fuse_rd_req_o && fuse_pg_req_o), clk_i, rst_ni)

  // Entry format rules
  `BGW_ASSERT(a_pg_inside_entry, fuse_pg_req_o |-> ((fuse_pg_data_o & ~mask_half) == '0), clk_i,
              rst_ni)
  `BGW_ASSERT(a_kind_alone,
              (fuse_pg_req_o && (phase_q == PhKind)) |-> ((fuse_pg_data_o & ~kind_half) == '0),
              clk_i, rst_ni)
  `BGW_ASSERT(a_body_without_kind,
              (fuse_pg_req_o && (phase_q == PhBody)) |-> ((fuse_pg_data_o & kind_half) == '0),
              clk_i, rst_ni)
  `BGW_ASSERT(a_kind_body_verified, (fuse_pg_req_o && (phase_q == PhKind)) |-> !mismatch_q, clk_i,
              rst_ni)
  `BGW_ASSERT(a_append_only, (state_q != StIdle) |-> (index_q >= first_q), clk_i, rst_ni)
  `BGW_ASSERT(a_entry_in_store, fuse_pg_req_o |-> (index_q < FuseEntryIdxW'(FuseEntries)), clk_i,
              rst_ni)
  `BGW_ASSERT(a_start_idle, start_i |-> (state_q == StIdle), clk_i, rst_ni)
  `BGW_ASSERT_KNOWN(a_pg_req_known, fuse_pg_req_o, clk_i, rst_ni)
  `BGW_ASSERT_KNOWN(a_rd_req_known, fuse_rd_req_o, clk_i, rst_ni)

endmodule
