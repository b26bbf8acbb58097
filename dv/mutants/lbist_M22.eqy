# =============================================================================
# lbist_M22.eqy
# Equivalence of logic test mutant M22 with bgw_lb_regs
# =============================================================================
# Run in a folder holding the RTL as gold/ and the mutant as gate/
# (make prove-lbist-M22). The mutant changes only a default that later
# assignments of the same block overwrite, so the two netlists are proved
# equal output by output with no assumption on the starting state.

[gold]
read_slang -I gold -D SYNTHESIS gold/bgw_pkg.sv gold/bgw_lb_pkg.sv gold/bgw_rst_sync.sv gold/bgw_reg_port.sv gold/bgw_lb_regs.sv --top bgw_lb_regs
prep -top bgw_lb_regs

[gate]
read_slang -I gate -D SYNTHESIS gate/bgw_pkg.sv gate/bgw_lb_pkg.sv gate/bgw_rst_sync.sv gate/bgw_reg_port.sv gate/bgw_lb_regs.sv --top bgw_lb_regs
prep -top bgw_lb_regs

# The induction of the 256-bit mask register stalls the SAT solver, so sat
# gives up after a minute and PDR proves what it leaves.
[strategy sat]
use sat
depth 2
timeout 60

[strategy pdr]
use sby
engine abc pdr
