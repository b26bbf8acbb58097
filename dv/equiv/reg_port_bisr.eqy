# =============================================================================
# reg_port_bisr.eqy
# Memory BISR register file against its earlier revision
# =============================================================================
# Run in a folder holding the RTL before the shared port as gold/ and the
# RTL that introduced it as gate/ (make prove-reg-port-bisr). Every
# register starts at its reset value and the rest start free, so the proof
# covers every run from reset, with reset again at any time.

[gold]
read_slang -I gold -D SYNTHESIS gold/bgw_pkg.sv gold/bgw_sched_track.sv gold/bgw_sched.sv gold/bgw_regs.sv --top bgw_regs
prep -top bgw_regs
sim -clock clk_i -resetn rst_ni -rstlen 3 -n 2 -w bgw_regs

[gate]
read_slang -I gate -D SYNTHESIS gate/bgw_pkg.sv gate/bgw_sched_track.sv gate/bgw_sched.sv gate/bgw_reg_port.sv gate/bgw_regs.sv --top bgw_regs
prep -top bgw_regs
sim -clock clk_i -resetn rst_ni -rstlen 3 -n 2 -w bgw_regs

# Nets that the port now forms from other signals are left unmatched, so
# that no partition takes them as free inputs on one side only
[match bgw_regs]
gold-nomatch acc_valid
gold-nomatch acc_fire
gold-nomatch win_start
gold-nomatch win_done
gold-nomatch tap_in_window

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
