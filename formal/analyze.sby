[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 12
timeout 540
vcd_sim on

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS bgw_pkg.sv bgw_analyze_node.sv bgw_analyze.sv bgw_analyze_check.sv --top bgw_analyze_check
prep -top bgw_analyze_check

[files]
rtl/bgw_assert.svh
rtl/bgw_pkg.sv
rtl/bgw_analyze_node.sv
rtl/bgw_analyze.sv
formal/bgw_analyze_check.sv
