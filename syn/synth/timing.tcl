source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# ideal clock and no wire parasitics before placement, data pins only (the reset recovery group is left out)
set report $::env(REPORTS_DIR)/1_3_timing.rpt
set units_report $::env(REPORTS_DIR)/1_3_timing_units.rpt

# unit of a pin, from the instance names along its path
proc cln_unit { pin } {
  set units {}
  foreach part [split [get_full_name $pin] "./"] {
    if { [regexp {^(u_[A-Za-z0-9_]+)} $part match unit] } {
      lappend units $unit
    }
  }
  if { [llength $units] == 0 } {
    return "top"
  }
  return [join $units "/"]
}

# totals, counted without a list of every instance
set instances [sta::network_leaf_instance_count]
set macros [llength [get_cells -hierarchical -quiet -filter "ref_name =~ fake*" *]]

# registers of every array cell of engine 0
proc cln_cell_regs { names } {
  set patterns {}
  foreach name $names {
    lappend patterns "g_engine?0?.u_engine.u_array/*/$name*"
  }
  return [get_cells -hierarchical -quiet $patterns]
}

# combinational cells between the start and end register
proc cln_depth { path } {
  set start [get_full_name [get_cells -of_objects [get_property $path startpoint]]]
  set depth 0
  foreach point [get_property $path points] {
    set pin [get_property $point pin]
    if { [get_property $pin direction] == "output"
         && [get_full_name [get_cells -of_objects $pin]] != $start } {
      incr depth
    }
  }
  return $depth
}

# Cell recurrence loop, from the state of a cell to the selection registers of the same cell or a neighbour.
# A -from search keeps arrivals of its own over the whole fanout, so it is run before any other search and on
# engine 0 alone (the engines share one netlist), to stay within 11 GB.
set loop_from [cln_cell_regs {pe_h_q pe_hv_q pe_i_q pe_iv_q pe_d_q pe_dv_q pe_i2_q pe_i2v_q pe_d2_q pe_d2v_q
  pe_diag_q pe_diag_v_q pe_diag_small_q pe_src_h_q pe_src_low_q pe_src_near_q}]
set loop_to [cln_cell_regs {pe_h_q pe_hv_q pe_i_q pe_iv_q pe_d_q pe_dv_q pe_i2_q pe_i2v_q pe_d2_q pe_d2v_q
  pe_ptr_q}]
if { [llength $loop_from] == 0 || [llength $loop_to] == 0 } {
  error "no cell loop registers"
}
set loop_path [find_timing_paths -path_delay max -scenes WC -path_group clk -from $loop_from -to $loop_to \
  -group_path_count 1]
if { [llength $loop_path] == 0 } {
  error "no cell loop path"
}
set loop_path [lindex $loop_path 0]
set loop_summary "cell loop worst slack WC [format %.1f [get_property $loop_path slack]] ps,\
  [cln_depth $loop_path] cells deep, [llength $loop_from] start and [llength $loop_to] end registers"
sta::redirect_string_begin
report_checks -path_delay max -scenes WC -path_group clk -from $loop_from -to $loop_to -group_path_count 1 \
  -fields {fanout capacitance slew}
set loop_report [sta::redirect_string_end]

# reset release paths, reported on their own
set reset_flops [get_cells -quiet u_reset_sync*]
if { [llength $reset_flops] == 0 } {
  error "no reset synchronizer flops"
}
set reset_path [find_timing_paths -path_delay max -scenes WC -path_group clk -from $reset_flops \
  -group_path_count 1]

sta::redirect_file_begin $report
puts "instances $instances"
puts "macros $macros"
report_design_area
puts "reset release worst slack WC [format %.1f [get_property [lindex $reset_path 0] slack]] ps"
report_checks -path_delay max -scenes WC -path_group clk -from $reset_flops -group_path_count 1 \
  -fields {fanout capacitance slew}

# the synchronized reset is one unbuffered net until placement builds its tree, so it would hide every
# other path here
set_false_path -from $reset_flops
set worst_path [find_timing_paths -path_delay max -scenes WC -path_group clk -group_path_count 1]
puts "worst slack WC without reset release [format %.1f [get_property [lindex $worst_path 0] slack]] ps"
report_checks -path_delay max -scenes WC -path_group clk -group_path_count 20 -endpoint_path_count 1 \
  -fields {fanout capacitance slew}
puts $loop_summary
puts -nonewline $loop_report
sta::redirect_file_end

# every endpoint by start and end unit
set paths [find_timing_paths -path_delay max -scenes WC -path_group clk -group_path_count 1000000 \
  -endpoint_path_count 1]
array set count {}
array set unit_worst {}
foreach path $paths {
  set key "[cln_unit [get_property $path startpoint]] -> [cln_unit [get_property $path endpoint]]"
  set slack [get_property $path slack]
  if { ![info exists count($key)] } {
    set count($key) 0
  }
  incr count($key)
  if { ![info exists unit_worst($key)] || $slack < [lindex $unit_worst($key) 0] } {
    set unit_worst($key) [list $slack [get_full_name [get_property $path startpoint]] \
      [get_full_name [get_property $path endpoint]]]
  }
}
set rows {}
foreach key [array names count] {
  lappend rows [concat $unit_worst($key) [list $count($key) $key]]
}
set out [open $units_report w]
set failing 0
foreach path $paths {
  if { [get_property $path slack] < 0.0 } {
    incr failing
  }
}
puts $out "worst [llength $paths] endpoints without reset release, $failing failing"
puts $out "worst slack, endpoints, start unit -> end unit, start and end point of the worst path"
foreach row [lsort -real -index 0 $rows] {
  puts $out [format "%10.1f %8d  %s  %s  %s" [lindex $row 0] [lindex $row 3] [lindex $row 4] [lindex $row 1] \
    [lindex $row 2]]
}
close $out
puts "timing report $report"
puts "unit report $units_report"
