// Sources of the outstanding-read table alone
rtl/blm_pkg.sv
rtl/blm_check_pkg.sv
rtl/blm_clock_gate.sv
rtl/blm_ram_sp.sv
rtl/blm_check_ticks.sv
rtl/blm_check_tags.sv
