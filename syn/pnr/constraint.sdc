current_design cln_engine

set clk_name clk
set clk_period 2080

create_clock -name $clk_name -period $clk_period [get_ports clk]

# io budgets
set io_max_delay [expr {0.30 * $clk_period}]
set io_min_delay [expr {0.05 * $clk_period}]
# a neighbouring unit may capture an output in a flop with no logic in front of it
set out_min_delay 0

set data_inputs [all_inputs -no_clocks]

set_input_delay -max $io_max_delay -clock $clk_name $data_inputs
set_input_delay -min $io_min_delay -clock $clk_name $data_inputs
set_output_delay -max $io_max_delay -clock $clk_name [all_outputs]
set_output_delay -min $out_min_delay -clock $clk_name [all_outputs]

# boundary hold is left to the top
# The engine's neighbours are registers on the same balanced clock tree, so an input cannot change before
# the tree's insertion delay. The block run has no such clock and would pad every input for it.
set_false_path -hold -from $data_inputs
set_false_path -hold -to [all_outputs]
