// Top-level testbench, after the design's own file lists
+incdir+dv/tb
+incdir+dv/tests
dv/tb/blm_ref_code_pkg.sv
dv/tb/blm_tb_if.sv
dv/tb/blm_tb_pkg.sv
dv/tests/blm_tests_pkg.sv
dv/tb/blm_tb_top.sv
