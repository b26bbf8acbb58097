# =============================================================================
# m26.eqy
# Equivalence of mutant M26 with the repair unit
# =============================================================================
# Run in a folder holding the RTL as gold/ and the mutant as gate/
# (make prove-m26). Every register starts at its reset value and the rest
# start free, so the proof covers every run from reset, with reset again at
# any time.

[gold]
read_slang -I gold -D SYNTHESIS gold/bgw_ram_sp.sv gold/bgw_pkg.sv gold/bgw_repair_pkg.sv gold/bgw_repair_chain.sv gold/bgw_fuse_load.sv gold/bgw_fuse_prog.sv gold/bgw_repair_window.sv gold/bgw_repair.sv --top bgw_repair
prep -top bgw_repair
sim -clock clk_i -resetn rst_ni -rstlen 3 -n 2 -w bgw_repair

[gate]
read_slang -I gate -D SYNTHESIS gate/bgw_ram_sp.sv gate/bgw_pkg.sv gate/bgw_repair_pkg.sv gate/bgw_repair_chain.sv gate/bgw_fuse_load.sv gate/bgw_fuse_prog.sv gate/bgw_repair_window.sv gate/bgw_repair.sv --top bgw_repair
prep -top bgw_repair
sim -clock clk_i -resetn rst_ni -rstlen 3 -n 2 -w bgw_repair

# The first bad entry and its flag differ in what they hold while the flag is
# clear, so they are proved inside the partitions that read them
[match *]
gold-nomatch u_load.bad_*
gold-nomatch load_bad*

[strategy sat]
use sat
depth 2

[strategy pdr]
use sby
engine abc pdr
xprop off
