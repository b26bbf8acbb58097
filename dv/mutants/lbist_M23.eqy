# =============================================================================
# lbist_M23.eqy
# Equivalence of logic test mutant M23 with bgw_lb_seq
# =============================================================================
# Run in a folder holding the RTL as gold/ and the mutant as gate/
# (make prove-lbist-M23). The mutant changes only a default that later
# assignments of the same block overwrite, so the two netlists are proved
# equal output by output with no assumption on the starting state.

[gold]
read_slang -I gold -D SYNTHESIS gold/bgw_lb_pkg.sv gold/bgw_lb_seq.sv --top bgw_lb_seq
prep -top bgw_lb_seq

[gate]
read_slang -I gate -D SYNTHESIS gate/bgw_lb_pkg.sv gate/bgw_lb_seq.sv --top bgw_lb_seq
prep -top bgw_lb_seq

[strategy sat]
use sat
depth 2
