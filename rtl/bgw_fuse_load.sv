// =============================================================================
// bgw_fuse_load.sv
// Image clear and fuse entry decompression
// =============================================================================

`include "bgw_assert.svh"

module bgw_fuse_load
  import bgw_pkg::*;
  import bgw_repair_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Control
    input  logic                     start_i,
    output logic                     done_o,
    output logic                     bad_o,
    output logic [FuseEntryIdxW-1:0] bad_entry_o,
    output logic [FuseEntryIdxW-1:0] next_entry_o,

    // Image port
    output logic                    ram_req_o,
    output logic                    ram_we_o,
    output logic       [MacroW-1:0] ram_addr_o,
    output bgw_image_t              ram_wdata_o,
    input  logic                    ram_gnt_i,
    input  logic                    ram_rvalid_i,
    input  bgw_image_t              ram_rdata_i,

    // Fuse read port
    output logic                 fuse_rd_req_o,
    output logic [FuseAddrW-1:0] fuse_rd_addr_o,
    input  logic                 fuse_rd_ack_i,
    input  logic [FuseWordW-1:0] fuse_rd_data_i
);

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    StIdle,
    StClear,
    StReadIssue,
    StReadWait,
    StExtract,
    StCheck,
    StDecide,
    StImageRead,
    StImageWait,
    StPlace,
    StImageWrite,
    StAdvance,
    StFinish
  } state_e;

  localparam int unsigned OffsetSumW = FuseOffsetW + 1;
  localparam int unsigned LastMacro = NumMacros - 1;
  localparam int unsigned LastEntry = FuseEntries - 1;

  state_e state_d, state_q;
  logic [MacroW-1:0] clear_d, clear_q;
  logic [FuseAddrW-1:0] word_d, word_q;
  logic read_hi_d, read_hi_q;
  logic [FuseOffsetW-1:0] offset_d, offset_q;
  logic [FuseEntryIdxW-1:0] index_d, index_q;
  logic [FuseWordW-1:0] lo_d, lo_q;
  logic [FuseWordW-1:0] hi_d, hi_q;
  bgw_fuse_entry_t entry_d, entry_q;
  logic empty_d, empty_q;
  logic format_ok_d, format_ok_q;
  bgw_image_t image_d, image_q;
  logic bad_d, bad_q;
  logic [FuseEntryIdxW-1:0] bad_entry_d, bad_entry_q;
  logic [FuseEntryIdxW-1:0] next_entry_d, next_entry_q;
  logic rd_req_d, rd_req_q;
  logic [FuseAddrW-1:0] rd_addr_d, rd_addr_q;
  logic done_d, done_q;

  // ---------------------------------------------------------------------------
  // Entry format check
  // ---------------------------------------------------------------------------
  logic kind_ok;
  logic parity_ok;
  logic macro_ok;
  logic addr_ok;
  logic tag_macro;

  assign kind_ok   = (entry_q.kind == FuseKindRow) || (entry_q.kind == FuseKindIo);
  assign parity_ok = ^entry_q;
  assign macro_ok  = entry_q.macro <= MacroW'(LastMacro);
  assign tag_macro = entry_q.macro >= MacroW'(FirstTagMacro);

  always_comb begin
    if (entry_q.kind == FuseKindRow) begin
      addr_ok = tag_macro || (entry_q.addr < RowW'(DataRows));
    end else begin
      addr_ok = entry_q.addr < (tag_macro ? RowW'(TagIos) : RowW'(DataIos));
    end
  end

  // ---------------------------------------------------------------------------
  // Slot placement
  // ---------------------------------------------------------------------------
  logic [ SlotCntW-1:0] free_row;
  logic [ SlotCntW-1:0] free_io;

  logic [SpareRows-1:0] row_en;
  logic [ SpareIos-1:0] io_en;

  for (genvar k = 0; k < SpareRows; k++) begin : g_row_en
    assign row_en[k] = image_q.slots.row[k].en;
  end

  for (genvar k = 0; k < SpareIos; k++) begin : g_io_en
    assign io_en[k] = image_q.slots.io[k].en;
  end

  assign free_row = count_enables(row_en);
  assign free_io  = count_enables(io_en);

  logic [OffsetSumW-1:0] offset_sum;
  logic [FuseEntryW-1:0] window;

  assign window = FuseEntryW'({hi_q, lo_q} >> offset_q);

  assign offset_sum = OffsetSumW'(offset_q) + OffsetSumW'(FuseEntryW);

  always_comb begin
    state_d      = state_q;
    clear_d      = clear_q;
    word_d       = word_q;
    read_hi_d    = read_hi_q;
    offset_d     = offset_q;
    index_d      = index_q;
    lo_d         = lo_q;
    hi_d         = hi_q;
    entry_d      = entry_q;
    empty_d      = empty_q;
    format_ok_d  = format_ok_q;
    image_d      = image_q;
    bad_d        = bad_q;
    bad_entry_d  = bad_entry_q;
    next_entry_d = next_entry_q;
    rd_req_d     = rd_req_q;
    rd_addr_d    = rd_addr_q;
    done_d       = 1'b0;
    ram_req_o    = 1'b0;
    ram_we_o     = 1'b0;
    ram_addr_o   = entry_q.macro;
    ram_wdata_o  = image_q;

    unique case (state_q)
      StIdle: begin
        if (start_i) begin
          clear_d      = '0;
          bad_d        = 1'b0;
          bad_entry_d  = '0;
          next_entry_d = '0;
          state_d      = StClear;
        end
      end

      StClear: begin
        ram_req_o   = 1'b1;
        ram_we_o    = 1'b1;
        ram_addr_o  = clear_q;
        ram_wdata_o = '0;
        if (ram_gnt_i) begin
          clear_d = clear_q + 1'b1;
          if (clear_q == MacroW'(LastMacro)) begin
            word_d    = '0;
            read_hi_d = 1'b0;
            offset_d  = '0;
            index_d   = '0;
            state_d   = StReadIssue;
          end
        end
      end

      StReadIssue: begin
        rd_req_d  = 1'b1;
        rd_addr_d = word_q + FuseAddrW'(read_hi_q);
        state_d   = StReadWait;
      end

      StReadWait: begin
        if (fuse_rd_ack_i) begin
          rd_req_d = 1'b0;
          if (read_hi_q) begin
            hi_d    = fuse_rd_data_i;
            state_d = StExtract;
          end else begin
            lo_d      = fuse_rd_data_i;
            read_hi_d = 1'b1;
            state_d   = StReadIssue;
          end
        end
      end

      StExtract: begin
        entry_d = bgw_fuse_entry_t'(window);
        state_d = StCheck;
      end

      StCheck: begin
        empty_d     = entry_q == '0;
        format_ok_d = kind_ok && parity_ok && macro_ok && addr_ok;
        state_d     = StDecide;
      end

      // An all-zero entry is skipped, and the list goes on past it
      StDecide: begin
        if (!empty_q) begin
          next_entry_d = index_q + 1'b1;
        end
        if (empty_q) begin
          state_d = StAdvance;
        end else if (!format_ok_q) begin
          if (!bad_q) begin
            bad_d       = 1'b1;
            bad_entry_d = index_q;
          end
          state_d = StAdvance;
        end else begin
          state_d = StImageRead;
        end
      end

      StImageRead: begin
        ram_req_o = 1'b1;
        if (ram_gnt_i) begin
          state_d = StImageWait;
        end
      end

      StImageWait: begin
        if (ram_rvalid_i) begin
          image_d = ram_rdata_i;
          state_d = StPlace;
        end
      end

      StPlace: begin
        state_d = StImageWrite;
        if (entry_q.kind == FuseKindRow) begin
          if (free_row == SlotCntW'(SpareRows)) begin
            state_d = StAdvance;
          end else begin
            image_d.slots.row[free_row[1:0]].en   = 1'b1;
            image_d.slots.row[free_row[1:0]].addr = entry_q.addr;
            image_d.fused[SlotW'(free_row[1:0])]  = 1'b1;
          end
        end else begin
          if (free_io == SlotCntW'(SpareIos)) begin
            state_d = StAdvance;
          end else begin
            image_d.slots.io[free_io[1:0]].en                     = 1'b1;
            image_d.slots.io[free_io[1:0]].addr                   = entry_q.addr[IoW-1:0];
            image_d.fused[SlotW'(SpareRows)+SlotW'(free_io[1:0])] = 1'b1;
          end
        end
        if ((state_d == StAdvance) && !bad_q) begin
          bad_d       = 1'b1;
          bad_entry_d = index_q;
        end
      end

      StImageWrite: begin
        ram_req_o = 1'b1;
        ram_we_o  = 1'b1;
        if (ram_gnt_i) begin
          state_d = StAdvance;
        end
      end

      // Walk to the next entry, fetching the next word when the window moves
      StAdvance: begin
        if (index_q == FuseEntryIdxW'(LastEntry)) begin
          state_d = StFinish;
        end else begin
          index_d = index_q + 1'b1;
          if (offset_sum >= OffsetSumW'(FuseWordW)) begin
            offset_d  = FuseOffsetW'(offset_sum - OffsetSumW'(FuseWordW));
            word_d    = word_q + 1'b1;
            lo_d      = hi_q;
            read_hi_d = 1'b1;
            state_d   = StReadIssue;
          end else begin
            offset_d = FuseOffsetW'(offset_sum);
            state_d  = StExtract;
          end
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
      state_q      <= StIdle;
      clear_q      <= '0;
      word_q       <= '0;
      read_hi_q    <= 1'b0;
      offset_q     <= '0;
      index_q      <= '0;
      lo_q         <= '0;
      hi_q         <= '0;
      entry_q      <= '0;
      empty_q      <= 1'b0;
      format_ok_q  <= 1'b0;
      image_q      <= '0;
      bad_q        <= 1'b0;
      bad_entry_q  <= '0;
      next_entry_q <= '0;
      rd_req_q     <= 1'b0;
      rd_addr_q    <= '0;
      done_q       <= 1'b0;
    end else begin
      state_q      <= state_d;
      clear_q      <= clear_d;
      word_q       <= word_d;
      read_hi_q    <= read_hi_d;
      offset_q     <= offset_d;
      index_q      <= index_d;
      lo_q         <= lo_d;
      hi_q         <= hi_d;
      entry_q      <= entry_d;
      empty_q      <= empty_d;
      format_ok_q  <= format_ok_d;
      image_q      <= image_d;
      bad_q        <= bad_d;
      bad_entry_q  <= bad_entry_d;
      next_entry_q <= next_entry_d;
      rd_req_q     <= rd_req_d;
      rd_addr_q    <= rd_addr_d;
      done_q       <= done_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign fuse_rd_req_o  = rd_req_q;
  assign fuse_rd_addr_o = rd_addr_q;
  assign done_o         = done_q;
  assign bad_o          = bad_q;
  assign bad_entry_o    = bad_entry_q;
  assign next_entry_o   = next_entry_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `BGW_ASSERT(a_rd_held, (fuse_rd_req_o && !fuse_rd_ack_i) |=> (fuse_rd_req_o && $stable
                         (fuse_rd_addr_o)), clk_i, rst_ni)
  `BGW_ASSERT(a_rd_gap, (fuse_rd_req_o && fuse_rd_ack_i) |=> !fuse_rd_req_o, clk_i, rst_ni)
  `BGW_ASSERT(a_start_idle, start_i |-> (state_q == StIdle), clk_i, rst_ni)
  `BGW_ASSERT(a_place_known_macro, (state_q == StImageRead) |-> macro_ok, clk_i, rst_ni)
  `BGW_ASSERT(a_clear_range, (state_q == StClear) |-> (clear_q <= MacroW'(LastMacro)), clk_i,
              rst_ni)
  `BGW_ASSERT(a_entry_range, index_q <= FuseEntryIdxW'(LastEntry), clk_i, rst_ni)
  `BGW_ASSERT_KNOWN(a_rd_req_known, fuse_rd_req_o, clk_i, rst_ni)

endmodule
