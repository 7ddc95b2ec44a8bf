// Basinet-LMON synthesizable sources in compile order
rtl/blm_pkg.sv
rtl/blm_sync.sv
rtl/blm_clock_gate.sv
rtl/blm_ram_sp.sv
