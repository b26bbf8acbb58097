bgw_pkg.sv
bgw_sync.sv
bgw_rst_sync.sv
bgw_rst_sync_edge.sv
bgw_ram_sp.sv
bgw_march.sv
bgw_collect_pkg.sv
bgw_collect_match.sv
bgw_collect_decide.sv
bgw_collect.sv
bgw_analyze_node.sv
bgw_analyze.sv
bgw_repair_pkg.sv
bgw_repair_chain.sv
bgw_fuse_load.sv
bgw_fuse_prog.sv
bgw_repair_window.sv
bgw_repair.sv
bgw_sched_track.sv
bgw_sched.sv
bgw_reg_port.sv
bgw_regs.sv
bgw_tap_core.sv
bgw_tap.sv
bgw_top.sv
