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
read_slang -D FORMAL -D SYNTHESIS -D SLOT_PROOF bgw_pkg.sv bgw_collect_pkg.sv bgw_collect_match.sv bgw_collect_decide.sv bgw_collect.sv bgw_analyze_node.sv bgw_analyze.sv bgw_collect_check.sv bgw_analyze_check.sv bgw_signature_check.sv --top bgw_signature_check
prep -top bgw_signature_check

[files]
rtl/bgw_assert.svh
rtl/bgw_pkg.sv
rtl/bgw_collect_pkg.sv
rtl/bgw_collect_match.sv
rtl/bgw_collect_decide.sv
rtl/bgw_collect.sv
rtl/bgw_analyze_node.sv
rtl/bgw_analyze.sv
formal/bgw_collect_check.sv
formal/bgw_analyze_check.sv
formal/bgw_signature_check.sv
