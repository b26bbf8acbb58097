// =============================================================================
// tb_lb_scan_unit.sv
// Decompressor and compactor on one scan clock
// =============================================================================

module tb_lb_scan_unit
  import bgw_lb_pkg::*;
(
    input logic scan_clk_i,
    input logic rst_ni,

    // Configuration
    input lb_mode_e                 mode_i,
    input logic     [    LfsrW-1:0] seed_i,
    input logic     [NumChains-1:0] mask_i,

    // Sequencer
    input logic lfsr_load_i,
    input logic lfsr_shift_i,
    input logic misr_clear_i,
    input logic misr_shift_i,

    // Tester
    input  logic                   tester_se_i,
    input  logic                   tester_update_i,
    input  logic [NumChannels-1:0] tester_si_i,
    output logic [NumChannels-1:0] tester_so_o,

    // Chains
    input  logic [NumChains-1:0] chain_so_i,
    output logic [NumChains-1:0] chain_si_o,
    output logic [    MisrW-1:0] misr_o
);

  bgw_lb_decomp u_decomp (
      .scan_clk_i     (scan_clk_i),
      .rst_ni         (rst_ni),
      .mode_i         (mode_i),
      .seed_i         (seed_i),
      .lfsr_load_i    (lfsr_load_i),
      .lfsr_shift_i   (lfsr_shift_i),
      .tester_se_i    (tester_se_i),
      .tester_update_i(tester_update_i),
      .tester_si_i    (tester_si_i),
      .chain_so_i     (chain_so_i),
      .chain_si_o     (chain_si_o)
  );

  bgw_lb_compact u_compact (
      .scan_clk_i  (scan_clk_i),
      .rst_ni      (rst_ni),
      .mode_i      (mode_i),
      .mask_i      (mask_i),
      .misr_clear_i(misr_clear_i),
      .misr_shift_i(misr_shift_i),
      .chain_so_i  (chain_so_i),
      .misr_o      (misr_o),
      .tester_so_o (tester_so_o)
  );

endmodule
