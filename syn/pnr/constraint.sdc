current_design $::env(DESIGN_NAME)

set clk_name clk
set clk_period 2080

create_clock -name $clk_name -period $clk_period [get_ports clk]

# neighbour registers
# A unit's ports face registers of the engine or the top on the same clock tree. Their clock arrives with an
# insertion delay close to the unit's own, so the ports are timed against a virtual clock whose source
# latency stands for that shared delay. The value is the shortest insertion delay that clock tree synthesis
# gives the unit's own registers at the BC corner, so a neighbour is never assumed to launch later than the
# earliest register of the unit. Each unit has its own tree, so each unit has its own value, measured on the
# unit's layout at the size it is laid out at (syn/pnr/config.mk) by the CTS stage of `make pnr-unit`.
set neighbour_latencies {
  cln_engine 455
  cln_unpack 217
  cln_band 81
  cln_array 151
  cln_term 115
  cln_ckpt 167
  cln_tb 160
  cln_map_table 107
  cln_map_ctx 59
  cln_map_lookup 75
  cln_map_sort 67
  cln_map_pick 79
  cln_map_seed_fetch 67
  cln_map_seed_hash 60
  cln_map_seed_window 91
  cln_map_chain_ctrl 76
  cln_map_chain_score 68
}

# hold guard band
# Routing makes a unit's tree shorter than the CTS estimate above, so a neighbour on the routed tree can launch
# earlier than the virtual clock says. Each unit's input minimum delay is therefore lowered by the gap between
# its CTS value and the shortest BC insertion delay of its last routed tree, so hold repair buffers the inputs
# for the tree that routing gives. The whole engine has no routed tree and keeps no guard band. The
# checkpoint store takes the gap of its release 1.0 tree (58 ps) and the unpacker that of its last tree (217
# against 130.0 ps); their hold repair needs more buffers on their wide inputs than the flow's default limit
# (syn/pnr/config.mk). The array keeps the 58 ps of its release 1.0 tree, wider than the 47 ps of its last
# one. On the parts of the map stage routing made the tree longer than at clock tree synthesis (sort and
# lookup by 14 and 26 ps), which delays their own capture against the neighbours, so each part takes 30 ps.
# The contexts and the lookup take none, because 30 ps (and 10 ps on the contexts) needs more hold buffers on
# their many inputs than the repair may insert (RSZ-0060).
set hold_guard_bands {
  cln_engine 0
  cln_unpack 87
  cln_band 19
  cln_array 58
  cln_term 29
  cln_ckpt 58
  cln_tb 44
  cln_map_table 30
  cln_map_ctx 0
  cln_map_lookup 0
  cln_map_sort 30
  cln_map_pick 30
  cln_map_seed_fetch 30
  cln_map_seed_hash 30
  cln_map_seed_window 30
  cln_map_chain_ctrl 30
  cln_map_chain_score 30
}
set neighbour_name clk_neighbour
set neighbour_latency [dict get $neighbour_latencies $::env(DESIGN_NAME)]
set hold_guard_band [dict get $hold_guard_bands $::env(DESIGN_NAME)]
create_clock -name $neighbour_name -period $clk_period
set_clock_latency -source $neighbour_latency [get_clocks $neighbour_name]

# before the tree is built the unit's registers see the same delay, so both ends start alike, and the
# value changes no path before clock tree synthesis
set_clock_latency $neighbour_latency [get_clocks $clk_name]

# io budgets
# a neighbour leaves 30% of the period to the unit on each side
set io_max_delay [expr {0.30 * $clk_period}]
# fastest clock-to-output of an ASAP7 flip-flop at the BC corner, with no logic behind it
set in_min_delay 15
# hold time of an ASAP7 flip-flop at the BC corner, capturing the output with no logic in front of it
set out_min_delay -10

set data_inputs [all_inputs -no_clocks]

set_input_delay -max $io_max_delay -clock $neighbour_name $data_inputs
set_input_delay -min [expr {$in_min_delay - $hold_guard_band}] -clock $neighbour_name $data_inputs
set_output_delay -max $io_max_delay -clock $neighbour_name [all_outputs]
set_output_delay -min $out_min_delay -clock $neighbour_name [all_outputs]
