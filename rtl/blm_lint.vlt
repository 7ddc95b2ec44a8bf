// Lint waivers for the open linter

`verilator_config

// The package serves every unit, so a build of one unit leaves most constants unused
lint_off -rule UNUSEDPARAM -file "*rtl/blm_pkg.sv"

// The checker's package serves its own units only, so a build without them leaves it unused
lint_off -rule UNUSEDPARAM -file "*rtl/blm_check_pkg.sv"

// The bound checker samples rst_n on clk, which nothing is built from
lint_off -rule SYNCASYNCNET -file "*rtl/blm_sync.sv"

// The checker's units pass packed records and times whole, and each reads only the fields it needs
lint_off -rule UNUSEDSIGNAL -file "*rtl/blm_check_*.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/blm_proto_check.sv"
