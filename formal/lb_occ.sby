[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40
timeout 540
vcd_sim on

[engines]
prove: abc --keep-going pdr
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS bgw_lb_pkg.sv bgw_sync.sv bgw_rst_sync.sv bgw_clk_gate.sv bgw_clk_mux.sv bgw_lb_occ.sv bgw_lb_occ_check.sv --top bgw_lb_occ_check
prep -top bgw_lb_occ_check

[files]
rtl/bgw_assert.svh
rtl/bgw_lb_pkg.sv
rtl/bgw_sync.sv
rtl/bgw_rst_sync.sv
rtl/bgw_clk_gate.sv
rtl/bgw_clk_mux.sv
rtl/bgw_lb_occ.sv
formal/bgw_lb_occ_check.sv
