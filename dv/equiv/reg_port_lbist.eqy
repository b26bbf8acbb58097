# =============================================================================
# reg_port_lbist.eqy
# Logic test register file against its earlier revision
# =============================================================================
# Run in a folder holding the RTL before the shared port as gold/ and the
# RTL that introduced it as gate/ (make prove-reg-port-lbist). Every
# register starts at its reset value and the rest start free, so the proof
# covers every run from reset, with reset again at any time.

[gold]
read_slang -I gold -D SYNTHESIS gold/bgw_pkg.sv gold/bgw_lb_pkg.sv gold/bgw_lb_regs.sv --top bgw_lb_regs
prep -top bgw_lb_regs
sim -clock clk_i -resetn rst_ni -rstlen 3 -n 2 -w bgw_lb_regs

[gate]
read_slang -I gate -D SYNTHESIS gate/bgw_pkg.sv gate/bgw_lb_pkg.sv gate/bgw_reg_port.sv gate/bgw_lb_regs.sv --top bgw_lb_regs
prep -top bgw_lb_regs
sim -clock clk_i -resetn rst_ni -rstlen 3 -n 2 -w bgw_lb_regs

# Induction gives up after two minutes on a partition as wide as a mask or
# program register, which then goes to pdr
[strategy sat]
use sat
depth 2
timeout 120

[strategy pdr]
use sby
engine abc pdr
xprop off
