# =============================================================================
# final.tcl
# Per-corner slacks and unrouted nets of the routed unit
# =============================================================================

set figures [open $::env(REPORTS_DIR)/bgw_figures.txt w]

# Earliest and latest register clock arrival of one clock at one corner
proc tree_span {clock corner} {
  with_output_to_variable text {
    report_clock_latency -clock $clock -corner $corner
  }
  set early ""
  set late ""
  foreach line [split $text "\n"] {
    if {[regexp {^\s*(-?[0-9.]+)\s+(-?[0-9.]+)\s+latency\s*$} $line -> low high]} {
      if {$early eq "" || $low < $early} {
        set early $low
      }
      if {$late eq "" || $high > $late} {
        set late $high
      }
    }
  }
  return [list $early $late]
}

# Worst slack over every path group, or none
proc worst_slack {corner delay} {
  set worst ""
  foreach path [find_timing_paths -path_delay $delay -corner $corner -sort_by_slack] {
    set slack [get_property $path slack]
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
    }
  }
  return $worst
}

proc put_slack {figures label corner check worst} {
  if {$worst eq ""} {
    puts $figures "$label $corner $check none"
  } else {
    puts $figures [format "%s %s %s %.1f" $label $corner $check $worst]
  }
}

# Worst slack at each corner as the flow times it, with one virtual clock
# latency over both corners
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    put_slack $figures joint_slack $corner $check [worst_slack $corner $delay]
  }
}

# Worst slack at each corner against that corner's own tree. A virtual clock
# with one latency over both corners times WC outputs against the earliest BC
# register and BC outputs against the latest WC one. Where the layout's hook
# has held the virtual clocks (BGW_CORNER_CLOCKS), each takes the earliest and
# latest register arrival of its real clock at the corner timed.
set corner_clocks [expr {[info exists ::env(BGW_CORNER_CLOCKS)] && $::env(BGW_CORNER_CLOCKS)}]
foreach corner $::env(CORNERS) {
  if {$corner_clocks} {
    foreach {virtual real} {core_virtual core_clk tck_virtual tck} {
      if {![llength [get_clocks -quiet $virtual]] || ![llength [get_clocks -quiet $real]]} {
        continue
      }
      lassign [tree_span $real $corner] early late
      if {$early eq ""} {
        continue
      }
      set_clock_latency -source -early $early [get_clocks $virtual]
      set_clock_latency -source -late $late [get_clocks $virtual]
      puts $figures [format "latency %s %s %.1f %.1f" $corner $virtual $early $late]
    }
  }
  foreach {check delay} {setup max hold min} {
    put_slack $figures slack $corner $check [worst_slack $corner $delay]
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
