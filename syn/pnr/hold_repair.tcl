# hold repair limits, sourced before clock tree synthesis and global routing (PRE_CTS_TCL,
# PRE_GLOBAL_ROUTE_TCL in syn/pnr/config.mk)

# buffer limit
# The flow's timing repair inserts hold buffers up to 20% of the design's instances and stops with RSZ-0060
# beyond that. A unit whose config sets CLN_HOLD_BUFFER_PERCENT repairs hold up to that share instead.

# output margin
# Routing shortens a unit's tree after the last hold repair, so the unit's registers launch its outputs
# earlier than that repair saw, while the neighbour's capture on the virtual clock stays put. A unit whose
# config sets CLN_OUTPUT_HOLD_MARGIN repairs the paths into the neighbour with that much hold uncertainty,
# which is taken off again before the stage writes its constraints.
if {[llength [info procs cln_flow_repair_timing_helper]] == 0} {
  rename repair_timing_helper cln_flow_repair_timing_helper
  proc repair_timing_helper {args} {
    if {[info exists ::env(CLN_HOLD_BUFFER_PERCENT)] && $::env(CLN_HOLD_BUFFER_PERCENT) ne ""} {
      lappend args -max_buffer_percent $::env(CLN_HOLD_BUFFER_PERCENT)
    }
    set margin 0
    if {[info exists ::env(CLN_OUTPUT_HOLD_MARGIN)] && $::env(CLN_OUTPUT_HOLD_MARGIN) ne ""} {
      set margin $::env(CLN_OUTPUT_HOLD_MARGIN)
    }
    if {$margin > 0} {
      set_clock_uncertainty -hold $margin [get_clocks clk_neighbour]
    }
    cln_flow_repair_timing_helper {*}$args
    if {$margin > 0} {
      set_clock_uncertainty -hold 0 [get_clocks clk_neighbour]
    }
  }
}
