# =============================================================================
# tools/synth_errlog.tcl
# Error logger synthesis with its units kept apart
# =============================================================================
# Arguments: top sdc file-list output-stem include-dir

lassign $argv top sdc file_list stem include_dir

set units {u_data_ingress u_tag_ingress u_track u_retire u_log u_regs}
set kept  {bgw_el_ingress bgw_el_track bgw_el_retire bgw_el_log bgw_el_regs}

# -----------------------------------------------------------------------------
# Read and synthesize
# -----------------------------------------------------------------------------
foreach lib $::env(SYNTH_LIBS) {
  read_liberty $lib
}

set sources {}
set list_dir [file dirname $file_list]
foreach line [split [read [open $file_list]] "\n"] {
  set line [string trim $line]
  if {$line ne ""} {
    lappend sources [file join $list_dir $line]
  }
}

set_design_rules -same_polarity
set_thread_count 3
read_rtl -top $top -include $include_dir -define BGW_RAM_MACRO=1 {*}$sources
set_keep_hierarchy {*}$kept
link_design $top
read_sdc $sdc
synthesize

# -----------------------------------------------------------------------------
# Figures of each unit
# -----------------------------------------------------------------------------
set report [open $stem.rpt w]
puts $report "design $top, units kept apart"
puts $report [format "%-16s %7s %9s %9s" unit cells registers area]

foreach unit $units {
  set cells [get_cells $unit/*]
  set registers 0
  set area 0.0
  foreach cell $cells {
    set master [get_property $cell ref_name]
    if {[string match DFF* $master]} {
      incr registers
    }
    set area [expr {$area + [get_property [get_lib_cells */$master] area]}]
  }
  puts $report [format "%-16s %7d %9d %9.1f" $unit [llength $cells] $registers $area]
}
close $report

# These slacks have ideal clocks and no repair, so they read far worse than
# the layout estimate of FLOW-040
foreach unit $units {
  report_checks -to [get_cells $unit/*] -path_delay max -group_path_count 1 -format end >> $stem.rpt
}

# Worst path into each unit
foreach unit $units {
  set report [open $stem.rpt a]
  puts $report "\nunit $unit"
  close $report
  report_checks -to [get_cells $unit/*] -path_delay max -group_path_count 1 >> $stem.rpt
}

report_estimate -path_count 4 >> $stem.rpt
report_cell_usage >> $stem.rpt
