// =============================================================================
// bgw_lb_decomp.sv
// Pattern generator, decompressor and chain input selection
// =============================================================================

`include "bgw_assert.svh"

module bgw_lb_decomp
  import bgw_lb_pkg::*;
  import bgw_lb_pshift_pkg::*;
(
    input logic scan_clk_i,
    input logic rst_ni,

    // Configuration
    input lb_mode_e             mode_i,
    input logic     [LfsrW-1:0] seed_i,

    // Sequencer
    input logic lfsr_load_i,
    input logic lfsr_shift_i,

    // Tester
    input logic                   tester_se_i,
    input logic                   tester_update_i,
    input logic [NumChannels-1:0] tester_si_i,

    // Chains
    input  logic [NumChains-1:0] chain_so_i,
    output logic [NumChains-1:0] chain_si_o
);

  // ---------------------------------------------------------------------------
  // LFSR
  // ---------------------------------------------------------------------------
  logic             comp_mode;
  logic [LfsrW-1:0] inject;
  logic [LfsrW-1:0] lfsr_step;
  logic [LfsrW-1:0] lfsr_d;
  logic [LfsrW-1:0] lfsr_q;

  assign comp_mode = mode_i == LbModeComp;

  // Channel injection
  always_comb begin
    inject = '0;
    if (comp_mode) begin
      for (int channel = 0; channel < NumChannels; channel++) begin
        inject[InjectPos[channel]] = tester_si_i[channel];
      end
    end
  end

  // Multiply by x, internal form
  assign lfsr_step = {lfsr_q[LfsrW-2:0], 1'b0} ^ (lfsr_q[LfsrW-1] ? LfsrPoly : '0) ^ inject;

  // The sequencer's controls come only in LBIST mode, where nothing is injected
  always_comb begin
    lfsr_d = lfsr_q;
    if (lfsr_load_i) begin
      lfsr_d = seed_i;
    end else if (lfsr_shift_i) begin
      lfsr_d = lfsr_step;
    end else if (comp_mode && tester_se_i) begin
      lfsr_d = tester_update_i ? '0 : lfsr_step;
    end
  end

  always_ff @(posedge scan_clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lfsr_q <= '0;
    end else begin
      lfsr_q <= lfsr_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Phase shifter
  // ---------------------------------------------------------------------------
  logic [NumChains-1:0] shifter;

  always_comb begin
    for (int chain = 0; chain < NumChains; chain++) begin
      shifter[chain] = 1'b0;
      for (int tap = 0; tap < PshiftTaps; tap++) begin
        shifter[chain] ^= lfsr_q[PshiftTable[chain][tap]];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Chain inputs
  // ---------------------------------------------------------------------------
  // Bypass joins chains 32g to 32g+31 behind channel g
  logic [NumChains-1:0] bypass;

  always_comb begin
    for (int channel = 0; channel < NumChannels; channel++) begin
      for (int link = 0; link < ChainsPerChannel; link++) begin
        if (link == 0) begin
          bypass[channel*ChainsPerChannel] = tester_si_i[channel];
        end else begin
          bypass[channel*ChainsPerChannel+link] = chain_so_i[channel*ChainsPerChannel+link-1];
        end
      end
    end
  end

  always_comb begin
    unique case (mode_i)
      LbModeLbist, LbModeComp: chain_si_o = shifter;
      LbModeBypass:            chain_si_o = bypass;
      default:                 chain_si_o = '0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic lbist_mode;

  assign lbist_mode = mode_i == LbModeLbist;

  `BGW_ASSERT(a_load_shift_excl, !(lfsr_load_i && lfsr_shift_i), scan_clk_i, rst_ni)
  `BGW_ASSERT(a_ctl_lbist_only, (lfsr_load_i || lfsr_shift_i) |-> lbist_mode, scan_clk_i, rst_ni)
  // The step is checked on the value it loads. The scan clock stops through a
  // core reset, and Verilator applies disable iff only at clock edges.
  `BGW_ASSERT(a_step_keeps_state, (lbist_mode && lfsr_shift_i && (lfsr_q != '0)) |-> (lfsr_d != '0),
              scan_clk_i, rst_ni)
  `BGW_ASSERT(a_func_inputs_zero, (mode_i == LbModeFunc) |-> (chain_si_o == '0), scan_clk_i, rst_ni)
  `BGW_ASSERT_KNOWN(a_lfsr_known, lfsr_q, scan_clk_i, rst_ni)

endmodule
