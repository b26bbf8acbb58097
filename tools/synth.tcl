# =============================================================================
# tools/synth.tcl
# Synthesis of one top with its timing report
# =============================================================================
# Arguments: top sdc file-list output-stem include-dir [NAME=VALUE parameters]

lassign $argv top sdc file_list stem include_dir
set params [lrange $argv 5 end]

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

set rtl_args [list -top $top -include $include_dir -define BGW_RAM_MACRO=1]
foreach param $params {
  lappend rtl_args -parameter $param
}
if {[info exists ::env(SYNTH_BLACKBOX)]} {
  foreach module $::env(SYNTH_BLACKBOX) {
    lappend rtl_args -blackbox $module
  }
}
set_design_rules -same_polarity
set_thread_count 3
read_rtl {*}$rtl_args {*}$sources
link_design $top
read_sdc $sdc
if {[info exists ::env(SYNTH_STAGES)]} {
  synthesize -stages $::env(SYNTH_STAGES)
} else {
  synthesize
}

set report [open $stem.rpt w]
puts $report "design $top"
close $report
report_results >> $stem.rpt
report_wns >> $stem.rpt
report_tns >> $stem.rpt
report_checks -path_delay max -group_path_count 10 -format end >> $stem.rpt
report_checks -path_delay min -group_path_count 3 -format end >> $stem.rpt
report_checks -path_delay max -group_path_count 1 >> $stem.rpt
report_estimate -path_count 4 >> $stem.rpt
report_cell_usage >> $stem.rpt
write_verilog $stem.v
