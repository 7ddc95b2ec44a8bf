# Basinet-LMON unit constraints

# Clock (ASAP7 time unit is ps)
set clk_period [expr {1.0e6 / 425.0}]
create_clock -name clk -period $clk_period [get_ports clk]

# Port budgets of a unit between its neighbours
set input_max [expr {0.2 * $clk_period}]
set input_min [expr {0.05 * $clk_period}]
set output_max [expr {0.2 * $clk_period}]
set output_min [expr {0.05 * $clk_period}]
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]

set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# Reset
# A unit's rst_n comes from the top level's reset synchronizer, so its release is budgeted like a
# data input and checked for recovery and removal once the layout has buffered the net.
set_input_delay -clock clk -max $input_max [get_ports rst_n]
set_input_delay -clock clk -min $input_min [get_ports rst_n]

# The reset net has no buffers before placement, so recovery and removal checks are off in
# synthesis and until the layout's clock tree step turns them on.
set sta_recovery_removal_checks_enabled 0
