# Hold repair after the clock tree

# Repair hold again with a higher buffer limit. A unit laid out alone sees each of its input
# ports as a hold path into a gated clock tree, and the event merger takes nearly all of its
# inputs straight into such flops, so the default limit of a fifth of the instances stops
# the repair with endpoints still short of hold.
estimate_parasitics -placement
repair_timing -hold -hold_margin 0 -max_buffer_percent 50 -verbose
detailed_placement
check_placement -verbose
