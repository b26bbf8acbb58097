// =============================================================================
// bgw_repair_chain.sv
// Two-pass repair chain shift with return check
// =============================================================================

`include "bgw_assert.svh"

module bgw_repair_chain
  import bgw_pkg::*;
  import bgw_repair_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Control
    input  logic              start_i,
    input  logic [GroupW-1:0] group_i,
    output logic              done_o,
    output logic              err_o,

    // Image read port
    output logic                      ram_req_o,
    output logic         [MacroW-1:0] ram_addr_o,
    input  logic                      ram_gnt_i,
    input  logic                      ram_rvalid_i,
    input  bgw_rep_reg_t              ram_rdata_i,

    // Repair chains
    output logic                 rep_sdi_o,
    output logic [NumGroups-1:0] rep_shift_o,
    output logic [NumGroups-1:0] rep_update_o,
    input  logic [NumGroups-1:0] rep_sdo_i
);

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    StIdle,
    StFetch,
    StWait,
    StShift,
    StDrain,
    StFinish
  } state_e;

  localparam int unsigned DrainW = 2;
  localparam int unsigned DrainLast = 3;
  localparam int unsigned RegLastBit = RepRegW - 1;

  state_e state_d, state_q;
  logic [GroupW-1:0] group_d, group_q;
  logic pass_d, pass_q;
  logic [SlotW-1:0] slot_d, slot_q;
  logic [BitCntW-1:0] bit_d, bit_q;
  logic [RepRegW-1:0] sreg_d, sreg_q;
  logic [DrainW-1:0] drain_d, drain_q;
  logic sdi_d, sdi_q;
  logic [NumGroups-1:0] shift_d, shift_q;
  logic check_pass_d, check_pass_q;
  logic [NumGroups-1:0] update_d, update_q;
  logic done_d, done_q;
  logic err_d, err_q;

  // Return check pipeline, the return is registered before the group select
  logic [NumGroups-1:0] sdo_in_q;
  logic                 check_in_q;
  logic                 expect_in_q;
  logic                 check_q;
  logic                 expect_q;
  logic                 sdo_q;
  logic mismatch_d, mismatch_q;

  logic [  NumGroups-1:0] group_onehot;
  logic [(1<<GroupW)-1:0] sdo_padded;

  // Padded to a power of two so that no group number reads past the end
  assign sdo_padded   = (1 << GroupW)'(sdo_in_q);

  assign group_onehot = NumGroups'(1) << group_q;

  always_comb begin
    state_d      = state_q;
    group_d      = group_q;
    pass_d       = pass_q;
    slot_d       = slot_q;
    bit_d        = bit_q;
    sreg_d       = sreg_q;
    drain_d      = drain_q;
    sdi_d        = sdi_q;
    shift_d      = '0;
    check_pass_d = check_pass_q;
    update_d     = '0;
    done_d       = 1'b0;
    err_d        = err_q;
    mismatch_d   = mismatch_q;
    ram_req_o    = 1'b0;

    if (check_q && (sdo_q != expect_q)) begin
      mismatch_d = 1'b1;
    end

    unique case (state_q)
      StIdle: begin
        if (start_i) begin
          group_d    = group_i;
          pass_d     = 1'b0;
          slot_d     = '0;
          mismatch_d = 1'b0;
          err_d      = 1'b0;
          state_d    = StFetch;
        end
      end

      StFetch: begin
        ram_req_o = 1'b1;
        if (ram_gnt_i) begin
          state_d = StWait;
        end
      end

      StWait: begin
        if (ram_rvalid_i) begin
          sreg_d  = ram_rdata_i;
          bit_d   = '0;
          state_d = StShift;
        end
      end

      // Slot 0 bit 0 leaves first, so it ends up at the far end of the chain
      StShift: begin
        sdi_d        = sreg_q[0];
        sreg_d       = sreg_q >> 1;
        shift_d      = group_onehot;
        check_pass_d = pass_q;
        bit_d        = bit_q + 1'b1;
        if (bit_q == BitCntW'(RegLastBit)) begin
          if (slot_q == SlotW'(NumSlots - 1)) begin
            slot_d = '0;
            if (pass_q) begin
              drain_d = '0;
              state_d = StDrain;
            end else begin
              pass_d  = 1'b1;
              state_d = StFetch;
            end
          end else begin
            slot_d  = slot_q + 1'b1;
            state_d = StFetch;
          end
        end
      end

      // Wait for the last returned bit to be compared
      StDrain: begin
        drain_d = drain_q + 1'b1;
        if (drain_q == DrainW'(DrainLast)) begin
          state_d = StFinish;
        end
      end

      StFinish: begin
        err_d  = mismatch_q;
        done_d = 1'b1;
        if (!mismatch_q) begin
          update_d = group_onehot;
        end
        state_d = StIdle;
      end

      default: state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= StIdle;
      group_q      <= '0;
      pass_q       <= 1'b0;
      slot_q       <= '0;
      bit_q        <= '0;
      sreg_q       <= '0;
      drain_q      <= '0;
      sdi_q        <= 1'b0;
      shift_q      <= '0;
      check_pass_q <= 1'b0;
      update_q     <= '0;
      done_q       <= 1'b0;
      err_q        <= 1'b0;
      sdo_in_q     <= '0;
      check_in_q   <= 1'b0;
      expect_in_q  <= 1'b0;
      check_q      <= 1'b0;
      expect_q     <= 1'b0;
      sdo_q        <= 1'b0;
      mismatch_q   <= 1'b0;
    end else begin
      state_q      <= state_d;
      group_q      <= group_d;
      pass_q       <= pass_d;
      slot_q       <= slot_d;
      bit_q        <= bit_d;
      sreg_q       <= sreg_d;
      drain_q      <= drain_d;
      sdi_q        <= sdi_d;
      shift_q      <= shift_d;
      check_pass_q <= check_pass_d;
      update_q     <= update_d;
      done_q       <= done_d;
      err_q        <= err_d;
      sdo_in_q     <= rep_sdo_i;
      check_in_q   <= (shift_q != '0) && check_pass_q;
      expect_in_q  <= sdi_q;
      check_q      <= check_in_q;
      expect_q     <= expect_in_q;
      sdo_q        <= sdo_padded[group_q];
      mismatch_q   <= mismatch_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign ram_addr_o   = {group_q, slot_q};
  assign rep_sdi_o    = sdi_q;
  assign rep_shift_o  = shift_q;
  assign rep_update_o = update_q;
  assign done_o       = done_q;
  assign err_o        = err_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `BGW_ASSERT(a_shift_onehot, $onehot0(rep_shift_o), clk_i, rst_ni)
  `BGW_ASSERT(a_update_onehot, $onehot0(rep_update_o), clk_i, rst_ni)
  `BGW_ASSERT(a_no_shift_update, !((rep_shift_o & rep_update_o) != '0), clk_i, rst_ni)
  `BGW_ASSERT(a_update_without_error, (rep_update_o != '0) |-> (done_o && !err_o), clk_i, rst_ni)
  `BGW_ASSERT(a_start_idle, start_i |-> (state_q == StIdle), clk_i, rst_ni)
  `BGW_ASSERT(a_group_range, start_i |-> (group_i < GroupW'(NumGroups)), clk_i, rst_ni)
  `BGW_ASSERT_KNOWN(a_shift_known, rep_shift_o, clk_i, rst_ni)
  `BGW_ASSERT_KNOWN(a_update_known, rep_update_o, clk_i, rst_ni)

endmodule
