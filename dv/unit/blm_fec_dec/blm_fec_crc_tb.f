// FEC decoder and CRC checker chain test
dv/tb/blm_ref_code_pkg.sv
dv/unit/blm_fec_dec/blm_fec_dec_if.sv
dv/unit/blm_fec_dec/blm_fec_crc_if.sv
dv/unit/blm_fec_dec/blm_fec_dec_tb_pkg.sv
dv/unit/blm_fec_dec/blm_fec_crc_tb_pkg.sv
dv/unit/blm_fec_dec/blm_fec_crc_tb.sv
