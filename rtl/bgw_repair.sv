// =============================================================================
// bgw_repair.sv
// Repair image, repair chains, fuse load and programming
// =============================================================================

`include "bgw_assert.svh"

module bgw_repair
  import bgw_pkg::*;
  import bgw_repair_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Commands from the scheduler
    input  logic                         cmd_valid_i,
    output logic                         cmd_ready_o,
    input  bgw_rep_cmd_e                 cmd_i,
    input  logic            [GroupW-1:0] cmd_group_i,
    input  logic                         cmd_apply_i,
    output logic                         done_o,
    output bgw_rep_status_t              status_o,
    output logic                         image_valid_o,

    // Free spares towards collection
    output logic        [NumSlots-1:0] spares_valid_o,
    output bgw_spares_t [NumSlots-1:0] spares_o,
    input  logic        [NumSlots-1:0] spares_ready_i,

    // Analysis results
    input  logic        [NumSlots-1:0] result_valid_i,
    input  bgw_result_t [NumSlots-1:0] result_i,
    output logic        [NumSlots-1:0] result_ready_o,

    // Register window
    input  logic                win_req_i,
    input  logic [  MacroW-1:0] win_macro_i,
    input  logic [WinWordW-1:0] win_word_i,
    output logic                win_ack_o,
    output logic [RegDataW-1:0] win_rdata_o,

    // Repair chains
    output logic                 rep_sdi_o,
    output logic [NumGroups-1:0] rep_shift_o,
    output logic [NumGroups-1:0] rep_update_o,
    input  logic [NumGroups-1:0] rep_sdo_i,

    // Fuse array
    output logic                 fuse_rd_req_o,
    output logic [FuseAddrW-1:0] fuse_rd_addr_o,
    input  logic                 fuse_rd_ack_i,
    input  logic [FuseWordW-1:0] fuse_rd_data_i,
    output logic                 fuse_pg_req_o,
    output logic [FuseAddrW-1:0] fuse_pg_addr_o,
    output logic [FuseWordW-1:0] fuse_pg_data_o,
    input  logic                 fuse_pg_ack_i
);

  localparam int unsigned LastGroup = NumGroups - 1;
  localparam int unsigned LastSlot = NumSlots - 1;

  // ---------------------------------------------------------------------------
  // Image RAM and its arbitration
  // ---------------------------------------------------------------------------
  // The window wins every cycle it asks, and a command agent simply waits for
  // its grant, so a window read never waits behind the image clear.
  logic                    ram_req;
  logic                    ram_we;
  logic       [MacroW-1:0] ram_addr;
  bgw_image_t              ram_wdata;
  bgw_image_t              ram_rdata;

  logic                    agent_req;
  logic                    agent_we;
  logic       [MacroW-1:0] agent_addr;
  bgw_image_t              agent_wdata;
  logic                    agent_gnt;
  logic                    agent_rvalid_q;

  logic                    win_issue;

  assign agent_gnt = agent_req && !win_issue;
  assign ram_req   = win_issue || agent_req;
  assign ram_we    = !win_issue && agent_we;
  assign ram_addr  = win_issue ? win_macro_i : agent_addr;
  assign ram_wdata = agent_wdata;

  bgw_ram_sp #(
      .Words(ImageWords),
      .Width(ImageW)
  ) u_image (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      agent_rvalid_q <= 1'b0;
    end else begin
      agent_rvalid_q <= agent_gnt && !agent_we;
    end
  end

  // ---------------------------------------------------------------------------
  // Register window
  // ---------------------------------------------------------------------------
  logic image_valid_q;

  bgw_repair_window u_window (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .win_req_i    (win_req_i),
      .win_word_i   (win_word_i),
      .win_ack_o    (win_ack_o),
      .win_rdata_o  (win_rdata_o),
      .image_valid_i(image_valid_q),
      .issue_o      (win_issue),
      .ram_rdata_i  (ram_rdata)
  );

  // ---------------------------------------------------------------------------
  // Command agents
  // ---------------------------------------------------------------------------
  logic                           chain_start_q;
  logic       [       GroupW-1:0] chain_group_q;
  logic                           chain_done;
  logic                           chain_err;
  logic                           chain_req;
  logic       [       MacroW-1:0] chain_addr;

  logic                           load_start_q;
  logic                           load_done;
  logic                           load_bad;
  logic       [FuseEntryIdxW-1:0] load_bad_entry;
  logic       [FuseEntryIdxW-1:0] load_next_entry;
  logic                           load_req;
  logic                           load_we;
  logic       [       MacroW-1:0] load_addr;
  bgw_image_t                     load_wdata;
  logic                           load_rd_req;
  logic       [    FuseAddrW-1:0] load_rd_addr;

  logic                           prog_start_q;
  logic                           prog_done;
  logic                           prog_err;
  bgw_err_e                       prog_code;
  logic       [FuseEntryIdxW-1:0] prog_next_entry;
  logic                           prog_req;
  logic                           prog_we;
  logic       [       MacroW-1:0] prog_addr;
  bgw_image_t                     prog_wdata;
  logic                           prog_rd_req;
  logic       [    FuseAddrW-1:0] prog_rd_addr;

  logic                           own_req;
  logic                           own_we;
  logic       [       MacroW-1:0] own_addr;

  logic       [FuseEntryIdxW-1:0] next_entry_q;

  bgw_repair_chain u_chain (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (chain_start_q),
      .group_i     (chain_group_q),
      .done_o      (chain_done),
      .err_o       (chain_err),
      .ram_req_o   (chain_req),
      .ram_addr_o  (chain_addr),
      .ram_gnt_i   (agent_gnt),
      .ram_rvalid_i(agent_rvalid_q),
      .ram_rdata_i (ram_rdata.slots),
      .rep_sdi_o   (rep_sdi_o),
      .rep_shift_o (rep_shift_o),
      .rep_update_o(rep_update_o),
      .rep_sdo_i   (rep_sdo_i)
  );

  bgw_fuse_load u_load (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (load_start_q),
      .done_o        (load_done),
      .bad_o         (load_bad),
      .bad_entry_o   (load_bad_entry),
      .next_entry_o  (load_next_entry),
      .ram_req_o     (load_req),
      .ram_we_o      (load_we),
      .ram_addr_o    (load_addr),
      .ram_wdata_o   (load_wdata),
      .ram_gnt_i     (agent_gnt),
      .ram_rvalid_i  (agent_rvalid_q),
      .ram_rdata_i   (ram_rdata),
      .fuse_rd_req_o (load_rd_req),
      .fuse_rd_addr_o(load_rd_addr),
      .fuse_rd_ack_i (fuse_rd_ack_i),
      .fuse_rd_data_i(fuse_rd_data_i)
  );

  bgw_fuse_prog u_prog (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (prog_start_q),
      .first_entry_i (next_entry_q),
      .done_o        (prog_done),
      .err_o         (prog_err),
      .code_o        (prog_code),
      .next_entry_o  (prog_next_entry),
      .ram_req_o     (prog_req),
      .ram_we_o      (prog_we),
      .ram_addr_o    (prog_addr),
      .ram_wdata_o   (prog_wdata),
      .ram_gnt_i     (agent_gnt),
      .ram_rvalid_i  (agent_rvalid_q),
      .ram_rdata_i   (ram_rdata),
      .fuse_rd_req_o (prog_rd_req),
      .fuse_rd_addr_o(prog_rd_addr),
      .fuse_rd_ack_i (fuse_rd_ack_i),
      .fuse_rd_data_i(fuse_rd_data_i),
      .fuse_pg_req_o (fuse_pg_req_o),
      .fuse_pg_addr_o(fuse_pg_addr_o),
      .fuse_pg_data_o(fuse_pg_data_o),
      .fuse_pg_ack_i (fuse_pg_ack_i)
  );

  // Only the agent of the running command asks for the image or the fuses
  assign fuse_rd_req_o  = load_rd_req || prog_rd_req;
  assign fuse_rd_addr_o = prog_rd_req ? prog_rd_addr : load_rd_addr;

  bgw_image_t image_q;

  always_comb begin
    agent_req   = chain_req || load_req || prog_req || own_req;
    agent_we    = 1'b0;
    agent_addr  = own_addr;
    agent_wdata = image_q;
    if (chain_req) begin
      agent_addr = chain_addr;
    end
    if (load_req) begin
      agent_we    = load_we;
      agent_addr  = load_addr;
      agent_wdata = load_wdata;
    end
    if (prog_req) begin
      agent_we    = prog_we;
      agent_addr  = prog_addr;
      agent_wdata = prog_wdata;
    end
    if (own_req) begin
      agent_we = own_we;
    end
  end

  // ---------------------------------------------------------------------------
  // Command sequencer
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    StIdle,
    StLoad,
    StChain,
    StSpareRead,
    StSpareWait,
    StSpareWrite,
    StResultWait,
    StSlotRead,
    StSlotWait,
    StSlotMerge,
    StSlotWrite,
    StProgram,
    StFinish
  } state_e;

  state_e                            state_q;
  bgw_rep_cmd_e                      cmd_q;
  logic            [     GroupW-1:0] group_q;
  logic                              apply_q;
  logic            [      SlotW-1:0] slot_q;
  logic            [  NumGroups-1:0] in_step_q;
  logic                              done_q;
  bgw_rep_status_t                   status_q;
  logic                              added_q;
  bgw_spares_t     [   NumSlots-1:0] spares_q;
  logic            [   NumSlots-1:0] spares_valid_q;
  logic            [   NumSlots-1:0] result_ready_q;
  logic            [(1<<GroupW)-1:0] in_step_padded;

  assign in_step_padded = (1 << GroupW)'(in_step_q);

  assign own_req = (state_q == StSpareRead) || (state_q == StSlotRead) || (state_q == StSlotWrite);
  assign own_we = state_q == StSlotWrite;
  assign own_addr = {group_q, slot_q};

  // ---------------------------------------------------------------------------
  // Result merge of one macro
  // ---------------------------------------------------------------------------
  bgw_result_t                result;
  bgw_image_t                 merged;
  logic                       merge_added;
  logic                       merge_overflow;
  logic                       merge_irreparable;
  logic                       merge_fault;
  logic        [SlotCntW-1:0] free_row;
  logic        [SlotCntW-1:0] free_io;

  assign result = result_i[slot_q];

  // The search-finished flag has no place in the image
  logic unused_finished;

  assign unused_finished = result.finished;
  logic [SpareRows-1:0] row_en;
  logic [ SpareIos-1:0] io_en;
  logic [SpareRows-1:0] read_row_en;
  logic [ SpareIos-1:0] read_io_en;

  for (genvar k = 0; k < SpareRows; k++) begin : g_row_en
    assign row_en[k]      = image_q.slots.row[k].en;
    assign read_row_en[k] = ram_rdata.slots.row[k].en;
  end

  for (genvar k = 0; k < SpareIos; k++) begin : g_io_en
    assign io_en[k]      = image_q.slots.io[k].en;
    assign read_io_en[k] = ram_rdata.slots.io[k].en;
  end

  assign free_row = count_enables(row_en);
  assign free_io = count_enables(io_en);

  assign merge_irreparable = result.status inside {ResIrrParent, ResIrrChild, ResIrrMust,
                                                   ResIrrSearch};
  assign merge_fault = merge_irreparable || (result.status == ResRepaired);

  // The k-th new line of a kind goes to the k-th free slot of that kind
  always_comb begin
    logic [SlotCntW-1:0] dest;

    dest           = '0;
    merged         = image_q;
    merge_added    = 1'b0;
    merge_overflow = 1'b0;
    if (cmd_q == RepCmdAbort) begin
      merged.outcome = ResAborted;
    end else begin
      merged.outcome = result.status;
      if (apply_q && (result.status == ResRepaired)) begin
        dest = free_row;
        for (int k = 0; k < SpareRows; k++) begin
          if (result.row_en[k]) begin
            merge_added = 1'b1;
            if (dest < SlotCntW'(SpareRows)) begin
              merged.slots.row[dest[1:0]].en   = 1'b1;
              merged.slots.row[dest[1:0]].addr = result.rows[k];
              merged.fused[SlotW'(dest[1:0])]  = 1'b0;
            end else begin
              merge_overflow = 1'b1;
            end
            dest = dest + 1'b1;
          end
        end
        dest = free_io;
        for (int k = 0; k < SpareIos; k++) begin
          if (result.io_en[k]) begin
            merge_added = 1'b1;
            if (dest < SlotCntW'(SpareIos)) begin
              merged.slots.io[dest[1:0]].en                     = 1'b1;
              merged.slots.io[dest[1:0]].addr                   = result.ios[k];
              merged.fused[SlotW'(SpareRows)+SlotW'(dest[1:0])] = 1'b0;
            end else begin
              merge_overflow = 1'b1;
            end
            dest = dest + 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencer registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= StIdle;
      cmd_q          <= RepCmdLoad;
      group_q        <= '0;
      apply_q        <= 1'b0;
      slot_q         <= '0;
      in_step_q      <= '0;
      image_valid_q  <= 1'b0;
      next_entry_q   <= '0;
      done_q         <= 1'b0;
      status_q       <= '0;
      added_q        <= 1'b0;
      image_q        <= '0;
      chain_start_q  <= 1'b0;
      chain_group_q  <= '0;
      load_start_q   <= 1'b0;
      prog_start_q   <= 1'b0;
      spares_q       <= '0;
      spares_valid_q <= '0;
      result_ready_q <= '0;
    end else begin
      done_q         <= 1'b0;
      chain_start_q  <= 1'b0;
      load_start_q   <= 1'b0;
      prog_start_q   <= 1'b0;
      spares_valid_q <= '0;
      result_ready_q <= '0;

      unique case (state_q)
        // Command accept
        StIdle: begin
          if (cmd_valid_i) begin
            cmd_q    <= cmd_i;
            group_q  <= cmd_group_i;
            apply_q  <= cmd_apply_i;
            slot_q   <= '0;
            status_q <= '0;
            added_q  <= 1'b0;
            unique case (cmd_i)
              RepCmdLoad: begin
                image_valid_q <= 1'b0;
                in_step_q     <= '0;
                load_start_q  <= 1'b1;
                state_q       <= StLoad;
              end
              RepCmdPrepare: begin
                if (in_step_padded[cmd_group_i]) begin
                  state_q <= StSpareRead;
                end else begin
                  chain_group_q <= cmd_group_i;
                  chain_start_q <= 1'b1;
                  state_q       <= StChain;
                end
              end
              RepCmdMerge: begin
                state_q <= StResultWait;
              end
              RepCmdProgram: begin
                if (image_valid_q) begin
                  prog_start_q <= 1'b1;
                  state_q      <= StProgram;
                end else begin
                  status_q.err  <= 1'b1;
                  status_q.code <= ErrImageValid;
                  state_q       <= StFinish;
                end
              end
              RepCmdAbort: begin
                state_q <= StSlotRead;
              end
              default: begin
                status_q.err  <= 1'b1;
                status_q.code <= ErrBadCommand;
                state_q       <= StFinish;
              end
            endcase
          end
        end

        // Fuse load, then every chain from group 0 up
        StLoad: begin
          if (load_done) begin
            image_valid_q <= 1'b1;
            next_entry_q  <= load_next_entry;
            if (load_bad) begin
              status_q.err   <= 1'b1;
              status_q.code  <= ErrFuseEntry;
              status_q.entry <= load_bad_entry;
            end
            chain_group_q <= '0;
            chain_start_q <= 1'b1;
            state_q       <= StChain;
          end
        end

        // A failed chain stays out of step and ends the command
        StChain: begin
          if (chain_done) begin
            if (chain_err) begin
              status_q.err  <= 1'b1;
              status_q.code <= ErrChain;
              state_q       <= StFinish;
            end else begin
              in_step_q[chain_group_q] <= 1'b1;
              if (cmd_q == RepCmdLoad) begin
                if (chain_group_q == GroupW'(LastGroup)) begin
                  state_q <= StFinish;
                end else begin
                  chain_group_q <= chain_group_q + 1'b1;
                  chain_start_q <= 1'b1;
                end
              end else if (cmd_q == RepCmdPrepare) begin
                state_q <= StSpareRead;
              end else begin
                state_q <= StFinish;
              end
            end
          end
        end

        // Free spares of each slot
        StSpareRead: begin
          if (agent_gnt) begin
            state_q <= StSpareWait;
          end
        end

        StSpareWait: begin
          if (agent_rvalid_q) begin
            spares_q[slot_q].macro <= {group_q, slot_q};
            spares_q[slot_q].ar    <= SpareCntW'(SpareRows) - count_enables(read_row_en);
            spares_q[slot_q].ac    <= SpareCntW'(SpareIos) - count_enables(read_io_en);
            slot_q                 <= slot_q + 1'b1;
            if (slot_q == SlotW'(LastSlot)) begin
              state_q <= StSpareWrite;
            end else begin
              state_q <= StSpareRead;
            end
          end
        end

        // All eight slots at once, in the cycle after every bank offered to
        // take them
        StSpareWrite: begin
          if (&spares_ready_i) begin
            spares_valid_q <= '1;
            state_q        <= StFinish;
          end
        end

        // Merge waits for the whole group, Abort goes straight to the slots
        StResultWait: begin
          if (&result_valid_i) begin
            state_q <= StSlotRead;
          end
        end

        StSlotRead: begin
          if (agent_gnt) begin
            state_q <= StSlotWait;
          end
        end

        StSlotWait: begin
          if (agent_rvalid_q) begin
            image_q <= ram_rdata;
            state_q <= StSlotMerge;
          end
        end

        StSlotMerge: begin
          image_q <= merged;
          if (cmd_q == RepCmdMerge) begin
            added_q              <= added_q || merge_added;
            status_q.new_spares  <= status_q.new_spares || merge_added;
            status_q.irreparable <= status_q.irreparable || merge_irreparable;
            status_q.any_fault   <= status_q.any_fault || merge_fault;
          end
          state_q <= StSlotWrite;
        end

        StSlotWrite: begin
          if (agent_gnt) begin
            result_ready_q[slot_q] <= cmd_q == RepCmdMerge;
            slot_q                 <= slot_q + 1'b1;
            if (slot_q != SlotW'(LastSlot)) begin
              state_q <= StSlotRead;
            end else if (added_q) begin
              in_step_q[group_q] <= 1'b0;
              chain_group_q      <= group_q;
              chain_start_q      <= 1'b1;
              state_q            <= StChain;
            end else begin
              state_q <= StFinish;
            end
          end
        end

        StProgram: begin
          if (prog_done) begin
            next_entry_q  <= prog_next_entry;
            status_q.err  <= prog_err;
            status_q.code <= prog_code;
            state_q       <= StFinish;
          end
        end

        StFinish: begin
          done_q  <= 1'b1;
          state_q <= StIdle;
        end

        default: state_q <= StIdle;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign cmd_ready_o    = state_q == StIdle;
  assign done_o         = done_q;
  assign status_o       = status_q;
  assign image_valid_o  = image_valid_q;
  assign spares_valid_o = spares_valid_q;
  assign spares_o       = spares_q;
  assign result_ready_o = result_ready_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // Command protocol
  `BGW_ASSUME(m_cmd_held, (cmd_valid_i && !cmd_ready_o) |=> (cmd_valid_i && $stable(cmd_i)
                          && $stable(cmd_group_i) && $stable(cmd_apply_i)), clk_i, rst_ni)
  `BGW_ASSUME(m_cmd_group, cmd_valid_i |-> (cmd_group_i <= GroupW'(LastGroup)), clk_i, rst_ni)
  `BGW_ASSERT(a_one_command, (cmd_valid_i && cmd_ready_o) |=> !cmd_ready_o, clk_i, rst_ni)
  `BGW_ASSERT(a_done_after_command, done_o |-> $past(state_q == StFinish), clk_i, rst_ni)
  `BGW_ASSERT(a_one_agent, $onehot0({chain_req, load_req, prog_req, own_req}), clk_i, rst_ni)

  // Window address held with its request
  `BGW_ASSUME(m_win_held, (win_req_i && !win_ack_o) |=> $stable(win_macro_i), clk_i, rst_ni)
  `BGW_ASSUME(m_win_macro, win_req_i |-> (win_macro_i <= MacroW'(NumMacros - 1)), clk_i, rst_ni)

  // Fuse port shared by load and programming
  `BGW_ASSUME(m_rd_ack_with_req, fuse_rd_ack_i |-> fuse_rd_req_o, clk_i, rst_ni)
  `BGW_ASSUME(m_pg_ack_with_req, fuse_pg_ack_i |-> fuse_pg_req_o, clk_i, rst_ni)
  `BGW_ASSERT(a_rd_held, (fuse_rd_req_o && !fuse_rd_ack_i) |=> (fuse_rd_req_o && $stable
                         (fuse_rd_addr_o)), clk_i, rst_ni)
  `BGW_ASSERT(a_pg_held, (fuse_pg_req_o && !fuse_pg_ack_i) |=> (fuse_pg_req_o && $stable
                         (fuse_pg_addr_o) && $stable(fuse_pg_data_o)), clk_i, rst_ni)
  `BGW_ASSERT(a_one_fuse_request, !(fuse_rd_req_o && fuse_pg_req_o), clk_i, rst_ni)
  `BGW_ASSERT(a_one_fuse_reader, !(load_rd_req && prog_rd_req), clk_i, rst_ni)

  // Results and spares
  `BGW_ASSERT(a_ready_with_valid, ((result_ready_o & ~result_valid_i) == '0), clk_i, rst_ni)
  `BGW_ASSERT(
      a_result_macro,
      (state_q == StSlotMerge && cmd_q == RepCmdMerge) |-> (result.macro == {group_q, slot_q}),
      clk_i, rst_ni)
  `BGW_ASSERT(a_spares_fit, (state_q == StSlotMerge) |-> !merge_overflow, clk_i, rst_ni)
  `BGW_ASSERT(a_spares_offered, (|spares_valid_o) |-> ((&spares_valid_o) && $past(&spares_ready_i)
                                && (state_q == StFinish)), clk_i, rst_ni)
  `BGW_ASSERT(a_prepare_spares_written, (done_o && (cmd_q == RepCmdPrepare) && !status_o.err) |->
              $past(&spares_valid_o), clk_i, rst_ni)
  `BGW_ASSERT(a_row_prefix, (state_q == StSlotWrite) |-> slots_prefix(row_en), clk_i, rst_ni)
  `BGW_ASSERT(a_io_prefix, (state_q == StSlotWrite) |-> slots_prefix(io_en), clk_i, rst_ni)
  `BGW_ASSERT(a_image_valid_idle_program, prog_start_q |-> image_valid_q, clk_i, rst_ni)
  `BGW_ASSERT_KNOWN(a_done_known, done_o, clk_i, rst_ni)
  `BGW_ASSERT_KNOWN(a_ready_known, cmd_ready_o, clk_i, rst_ni)

endmodule
