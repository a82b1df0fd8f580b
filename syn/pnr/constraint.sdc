current_design cln_engine

set clk_name clk
set clk_period 2080

create_clock -name $clk_name -period $clk_period [get_ports clk]

# neighbour registers
# The engine's ports face registers of the top on the same clock tree. Their clock arrives with an
# insertion delay close to the engine's own, so the ports are timed against a virtual clock whose source
# latency stands for that shared delay. The value is the shortest insertion delay that clock tree synthesis
# gave the engine's registers at the BC corner (455 ps, against 455 to 660 ps at BC and 628 to 917 ps at
# WC), so a neighbour is never assumed to launch later than the earliest register here.
set neighbour_name clk_neighbour
set neighbour_latency 455
create_clock -name $neighbour_name -period $clk_period
set_clock_latency -source $neighbour_latency [get_clocks $neighbour_name]

# before the tree is built the engine's registers see the same delay, so both ends start alike
set_clock_latency $neighbour_latency [get_clocks $clk_name]

# io budgets
# a neighbour leaves 30% of the period to the engine on each side
set io_max_delay [expr {0.30 * $clk_period}]
# fastest clock-to-output of an ASAP7 flip-flop at the BC corner, with no logic behind it
set in_min_delay 15
# hold time of an ASAP7 flip-flop at the BC corner, capturing the output with no logic in front of it
set out_min_delay -10

set data_inputs [all_inputs -no_clocks]

set_input_delay -max $io_max_delay -clock $neighbour_name $data_inputs
set_input_delay -min $in_min_delay -clock $neighbour_name $data_inputs
set_output_delay -max $io_max_delay -clock $neighbour_name [all_outputs]
set_output_delay -min $out_min_delay -clock $neighbour_name [all_outputs]
