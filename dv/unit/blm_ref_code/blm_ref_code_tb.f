// Flit code reference model test
dv/tb/blm_ref_code_pkg.sv
dv/unit/blm_ref_code/blm_ref_code_tb.sv
