# Basinet-LMON constraints

# Clock (ASAP7 time unit is ps)
set clk_period [expr {1.0e6 / 425.0}]
create_clock -name clk -period $clk_period [get_ports clk]

# Port budgets
# The block's pins take 0.2T on either side and outputs keep their old value for 0.05T after the
# edge, the same budgets that the units behind these pins are laid out with.
set io_max [expr {0.2 * $clk_period}]
set io_min [expr {0.05 * $clk_period}]
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]

set_input_delay -clock clk -max $io_max $data_inputs
set_input_delay -clock clk -min $io_min $data_inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min [expr {-$io_min}] [all_outputs]

# Reset
# rst_n is asynchronous and reaches only the reset synchronizer, which releases it on clk.
set_false_path -from [get_ports rst_n]

# Time recovery of the synchronized reset at every asynchronously reset flop. Synthesis times no
# hold, so removal is not timed here. The reset net has no buffers before layout, so the recovery
# figures rest on the estimate of its buffer tree.
set sta_recovery_removal_checks_enabled 1
