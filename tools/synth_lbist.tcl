# =============================================================================
# tools/synth_lbist.tcl
# Logic test synthesis with timing by clock and data path
# =============================================================================
# Arguments: those of tools/synth.tcl

source tools/synth.tcl

set clocks {core_clk scan_core test_clk scan_test tck}

foreach clock $clocks {
  set report [open $stem.rpt a]
  puts $report "clock $clock"
  close $report
  report_checks -to [get_clocks $clock] -path_delay max -format end -group_path_count 5 >> $stem.rpt
}

# Chain input and output paths at the core clock
report_checks -from [get_clocks scan_core] -to [get_ports {chain_si_o*}] -path_delay max >> $stem.rpt
report_checks -from [get_ports {chain_so_i*}] -to [all_registers -clock scan_core -data_pins] \
  -path_delay max >> $stem.rpt

# Gate enables
report_checks -to [get_pins {u_occ.u_gate_core.u_cell/ENA u_occ.u_gate_tester.u_cell/ENA}] \
  -path_delay max >> $stem.rpt
