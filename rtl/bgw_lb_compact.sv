// =============================================================================
// bgw_lb_compact.sv
// Chain mask, MISR and scan-out channel compactor
// =============================================================================

`include "bgw_assert.svh"

module bgw_lb_compact
  import bgw_lb_pkg::*;
(
    input logic scan_clk_i,
    input logic rst_ni,

    // Configuration
    input lb_mode_e                 mode_i,
    input logic     [NumChains-1:0] mask_i,

    // Sequencer
    input logic misr_clear_i,
    input logic misr_shift_i,

    // Chains and tester
    input  logic [  NumChains-1:0] chain_so_i,
    output logic [      MisrW-1:0] misr_o,
    output logic [NumChannels-1:0] tester_so_o
);

  // ---------------------------------------------------------------------------
  // Mask and space compactor
  // ---------------------------------------------------------------------------
  logic [NumChains-1:0] masked;
  logic [    MisrW-1:0] misr_in;

  assign masked = chain_so_i & ~mask_i;

  always_comb begin
    for (int bit_index = 0; bit_index < MisrW; bit_index++) begin
      misr_in[bit_index] = ^masked[bit_index*MisrFanIn+:MisrFanIn];
    end
  end

  // ---------------------------------------------------------------------------
  // MISR
  // ---------------------------------------------------------------------------
  logic [MisrW-1:0] misr_step;
  logic [MisrW-1:0] misr_d;
  logic [MisrW-1:0] misr_q;


  // Multiply by x, internal form, plus the input
  assign misr_step = {misr_q[MisrW-2:0], 1'b0} ^ (misr_q[MisrW-1] ? MisrPoly : '0) ^ misr_in;

  always_comb begin
    misr_d = misr_q;
    if (misr_clear_i) begin
      misr_d = '0;
    end else if (misr_shift_i) begin
      misr_d = misr_step;
    end
  end

  always_ff @(posedge scan_clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      misr_q <= '0;
    end else begin
      misr_q <= misr_d;
    end
  end

  assign misr_o = misr_q;

  // ---------------------------------------------------------------------------
  // Scan-out channels
  // ---------------------------------------------------------------------------
  logic [NumChannels-1:0] channel_xor;
  logic [NumChannels-1:0] channel_tail;

  always_comb begin
    for (int channel = 0; channel < NumChannels; channel++) begin
      channel_xor[channel]  = ^masked[channel*ChainsPerChannel+:ChainsPerChannel];
      channel_tail[channel] = chain_so_i[channel*ChainsPerChannel+ChainsPerChannel-1];
    end
  end

  always_comb begin
    unique case (mode_i)
      LbModeComp:   tester_so_o = channel_xor;
      LbModeBypass: tester_so_o = channel_tail;
      default:      tester_so_o = '0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic lbist_mode;

  assign lbist_mode = mode_i == LbModeLbist;

  `BGW_ASSERT(a_clear_shift_excl, !(misr_clear_i && misr_shift_i), scan_clk_i, rst_ni)
  `BGW_ASSERT(a_ctl_lbist_only, (misr_clear_i || misr_shift_i) |-> lbist_mode, scan_clk_i, rst_ni)
  `BGW_ASSERT(a_clear_empties, misr_clear_i |=> (misr_q == '0), scan_clk_i, rst_ni)
  `BGW_ASSERT(a_channels_quiet, !is_tester_mode(mode_i) |-> (tester_so_o == '0), scan_clk_i, rst_ni)

endmodule
