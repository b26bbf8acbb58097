[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 40
timeout 540

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
prove: read_slang -D FORMAL -D SYNTHESIS bgw_pkg.sv bgw_march.sv bgw_march_order_check.sv --top bgw_march_order_check
cover: read_slang -D FORMAL -D SYNTHESIS bgw_pkg.sv bgw_march.sv bgw_march_order_check.sv --top bgw_march_order_check -G DataDepth=8 -G TagDepth=16
prep -top bgw_march_order_check

[files]
rtl/bgw_assert.svh
rtl/bgw_pkg.sv
rtl/bgw_march.sv
formal/bgw_march_order_check.sv
