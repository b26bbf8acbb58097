# =============================================================================
# lbist_M19.eqy
# Equivalence of logic test mutant M19 with bgw_lb_occ
# =============================================================================
# Run in a folder holding the RTL as gold/ and the mutant as gate/
# (make prove-lbist-M19). The mutant changes only a default that later
# assignments of the same block overwrite, so the two netlists are proved
# equal output by output with no assumption on the starting state.

[gold]
read_slang -I gold -D SYNTHESIS gold/bgw_lb_pkg.sv gold/bgw_sync.sv gold/bgw_rst_sync.sv gold/bgw_clk_gate.sv gold/bgw_clk_mux.sv gold/bgw_lb_occ.sv --top bgw_lb_occ
prep -top bgw_lb_occ

[gate]
read_slang -I gate -D SYNTHESIS gate/bgw_lb_pkg.sv gate/bgw_sync.sv gate/bgw_rst_sync.sv gate/bgw_clk_gate.sv gate/bgw_clk_mux.sv gate/bgw_lb_occ.sv --top bgw_lb_occ
prep -top bgw_lb_occ

[strategy sat]
use sat
depth 2
