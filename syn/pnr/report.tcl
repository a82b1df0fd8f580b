# reads a finished unit layout and fails on a missing file, a missing corner or an unmet figure; the cell count,
# area, clock insertion delays and hold buffers are printed for the results and never fail
set results $::env(RESULTS_DIR)
set reports $::env(REPORTS_DIR)
set failures 0

proc need {path} {
  if {![file exists $path]} {
    puts "error: $path is missing"
    exit 1
  }
  return $path
}

proc fail {text} {
  upvar #0 failures failures
  puts "FAIL $text"
  incr failures
}

# design and parasitics as the flow's final report used them
need $results/6_final.odb
need $results/6_final.sdc
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef [need $results/6_final.spef]

# size, clock tree and hold buffers
set block [ord::get_db_block]
set cells 0
set std_cells 0
set hold_buffers 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_WELLTAP CORE_SPACER ENDCAP}} {
    continue
  }
  incr cells
  if {[string match "hold*" [$inst getName]]} {
    incr hold_buffers
  }
}
puts "cells $cells (without fillers and tap cells)"
puts "hold buffers $hold_buffers"
report_design_area
foreach name [sta::scenes] {
  puts "clock latency at $name"
  report_clock_latency -clocks [get_clocks clk] -scenes $name -digits 1
}

# slack per corner
set corners [sta::scenes]
if {[llength $corners] < 2} {
  fail "expected the WC and BC corners, found [llength $corners]"
}
foreach name $corners {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -scenes $name -path_delay $delay -group_path_count 1 -sort_by_slack]
    if {[llength $paths] == 0} {
      fail "$name $check: no timed path"
      continue
    }
    set slack [get_property [lindex $paths 0] slack]
    foreach path $paths {
      set slack [expr {min($slack, [get_property $path slack])}]
    }
    puts [format "%-3s %-5s worst slack %10.2f ps" $name $check $slack]
    if {$slack < 0} {
      fail "$name $check slack is negative"
    }
  }
}

# router violations
set drc_file [need $reports/5_route_drc.rpt]
set drc_count 0
set handle [open $drc_file r]
while {[gets $handle line] >= 0} {
  if {[string match "violation type:*" [string trim $line]]} {
    incr drc_count
  }
}
close $handle
puts "router DRC violations $drc_count"
if {$drc_count > 0} {
  fail "router DRC violations remain"
}

# signal nets with two or more pins and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "unrouted nets $unrouted"
if {$unrouted > 0} {
  fail "unrouted nets remain"
}

if {$failures > 0} {
  exit 1
}
puts "layout figures met"
exit 0
