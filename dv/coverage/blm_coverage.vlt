// Coverage build settings

`verilator_config

// Count the RTL only, which also keeps the testbench classes fast
coverage_off -file "*dv/*"
