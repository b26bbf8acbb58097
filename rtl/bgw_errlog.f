bgw_el_pkg.sv
bgw_sync.sv
bgw_rst_sync.sv
bgw_warm_sync.sv
bgw_ram_1r1w.sv
bgw_el_ingress.sv
bgw_el_track_match.sv
bgw_el_track.sv
bgw_el_retire_req.sv
bgw_el_retire.sv
bgw_el_log.sv
bgw_el_regs_read.sv
bgw_el_regs.sv
bgw_errlog_top.sv
