[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 10
timeout 540
vcd_sim on

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS bgw_pkg.sv bgw_collect_pkg.sv bgw_collect_match.sv bgw_collect_decide.sv bgw_collect.sv bgw_collect_check.sv --top bgw_collect_check
prep -top bgw_collect_check

[files]
rtl/bgw_assert.svh
rtl/bgw_pkg.sv
rtl/bgw_collect_pkg.sv
rtl/bgw_collect_match.sv
rtl/bgw_collect_decide.sv
rtl/bgw_collect.sv
formal/bgw_collect_check.sv
