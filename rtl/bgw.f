bgw_pkg.sv
bgw_sync.sv
bgw_rst_sync.sv
bgw_ram_sp.sv
bgw_march.sv
bgw_collect.sv
bgw_analyze_node.sv
bgw_analyze.sv
bgw_repair.sv
bgw_regs.sv
bgw_tap.sv
bgw_top.sv
