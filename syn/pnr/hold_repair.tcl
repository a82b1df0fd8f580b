# hold repair buffer limit, sourced before clock tree synthesis and global routing (PRE_CTS_TCL,
# PRE_GLOBAL_ROUTE_TCL in syn/pnr/config.mk)
# The flow's timing repair inserts hold buffers up to 20% of the design's instances and stops with RSZ-0060
# beyond that. A unit whose config sets CLN_HOLD_BUFFER_PERCENT repairs hold up to that share instead.
if {[info exists ::env(CLN_HOLD_BUFFER_PERCENT)] && $::env(CLN_HOLD_BUFFER_PERCENT) ne ""} {
  if {[llength [info procs cln_flow_repair_timing_helper]] == 0} {
    rename repair_timing_helper cln_flow_repair_timing_helper
    proc repair_timing_helper {args} {
      cln_flow_repair_timing_helper {*}$args -max_buffer_percent $::env(CLN_HOLD_BUFFER_PERCENT)
    }
  }
  puts "hold repair buffer limit: $::env(CLN_HOLD_BUFFER_PERCENT)% of the instances"
}
