// RAM wrapper unit test
dv/unit/blm_ram_sp/blm_ram_sp_shape_tb.sv
dv/unit/blm_ram_sp/blm_ram_sp_tb.sv
