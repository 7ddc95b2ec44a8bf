// Gate-level test: the package, the shell and the output check, between the netlist and the testbench
rtl/blm_pkg.sv
dv/gls/blm_gls_shell.sv
dv/gls/blm_gls_known.sv
