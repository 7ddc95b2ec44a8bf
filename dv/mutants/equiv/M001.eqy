# M001: blm_fec_dec with and without the row's change, from reset

[gold]
read_slang -U SYNTHESIS --top blm_fec_dec_equiv gold/rtl/blm_pkg.sv gold/rtl/blm_clock_gate.sv gold/rtl/blm_gf_const_mul.sv gold/rtl/blm_gf_log_rom.sv gold/rtl/blm_fec_syndrome.sv gold/rtl/blm_fec_dec.sv dv/mutants/equiv/blm_fec_dec_equiv.sv
prep -top blm_fec_dec_equiv
flatten
formalff -declockgate
zinit -all
async2sync

[gate]
read_slang -U SYNTHESIS --top blm_fec_dec_equiv gate/rtl/blm_pkg.sv gate/rtl/blm_clock_gate.sv gate/rtl/blm_gf_const_mul.sv gate/rtl/blm_gf_log_rom.sv gate/rtl/blm_fec_syndrome.sv gate/rtl/blm_fec_dec.sv dv/mutants/equiv/blm_fec_dec_equiv.sv
prep -top blm_fec_dec_equiv
flatten
formalff -declockgate
zinit -all
async2sync

[match *]
nodefault

[match blm_fec_dec_equiv]
gold-match clk
gold-match rst_n
gold-match flush
gold-match align_fec_ready
gold-match align_fec_data
gold-match align_fec_ts
gold-match fec_align_pop
gold-match fec_crc_beat
gold-match fec_crc_info

[strategy sby]
use sby
engine abc pdr
xprop off
