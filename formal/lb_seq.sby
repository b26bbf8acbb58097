[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 40
timeout 540
vcd_sim on

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS bgw_lb_pkg.sv bgw_lb_seq.sv bgw_lb_seq_check.sv --top bgw_lb_seq_check -G RefW=8 -G MaxPatterns=3
prep -top bgw_lb_seq_check

[files]
rtl/bgw_assert.svh
rtl/bgw_lb_pkg.sv
rtl/bgw_lb_seq.sv
formal/bgw_lb_seq_check.sv
