# Basinet-LMON constraints

# Clock (ASAP7 time unit is ps)
set clk_period [expr {1.0e6 / 425.0}]
create_clock -name clk -period $clk_period [get_ports clk]

# Port budgets
set io_max [expr {0.2 * $clk_period}]
set io_min [expr {0.05 * $clk_period}]
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]

set_input_delay -clock clk -max $io_max $data_inputs
set_input_delay -clock clk -min $io_min $data_inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $io_min [all_outputs]

# Reset
# rst_n is asynchronous and reaches only the reset synchronizer, which releases it on clk.
set_false_path -from [get_ports rst_n]

# The synchronized reset net has no buffers before placement, so recovery and removal checks are
# switched off here. The variable is not carried into the constraints that the layout flow writes
# after floorplan, so every later stage times the reset pins again.
set sta_recovery_removal_checks_enabled 0
