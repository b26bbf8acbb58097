# =============================================================================
# final.tcl
# Per-corner slacks and unrouted nets of the routed unit
# =============================================================================

set figures [open $::env(REPORTS_DIR)/bgw_figures.txt w]

# Worst slack at each corner, over every path group
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set worst ""
    foreach path [find_timing_paths -path_delay $delay -corner $corner -sort_by_slack] {
      set slack [get_property $path slack]
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
    }
    if {$worst eq ""} {
      puts $figures "slack $corner $check none"
    } else {
      puts $figures [format "slack %s %s %.1f" $corner $check $worst]
    }
  }
}

# Signal nets with more than one pin and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $figures "unrouted $unrouted"

# Cells and area, fillers and taps left out
set cells 0
set area 0.0
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_WELLTAP ENDCAP ENDCAP_PRE ENDCAP_POST}} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
puts $figures [format "cells %d" $cells]
puts $figures [format "area %.1f" $area]
close $figures
