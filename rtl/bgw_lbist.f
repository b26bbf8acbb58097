bgw_pkg.sv
bgw_lb_pkg.sv
bgw_lb_pshift_pkg.sv
bgw_sync.sv
bgw_rst_sync.sv
bgw_rst_sync_edge.sv
bgw_clk_gate.sv
bgw_clk_mux.sv
bgw_reg_port.sv
bgw_lb_regs.sv
bgw_lb_seq.sv
bgw_lb_occ.sv
bgw_lb_decomp.sv
bgw_lb_compact.sv
bgw_tap_core.sv
bgw_tap.sv
bgw_lbist_top.sv
