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

# Match every net by name but the output flops and the beat they drive, because the flipped
# reset value of out_dir_q shows only on the dir field of a beat whose valid is low. Names
# that the reader makes up ($) are never matched, as they differ between the two sides.
[match blm_fec_dec_equiv]
gold-nomatch /.*\$.*/
gate-nomatch /.*\$.*/
gold-nomatch u_unit.out_dir_q
gate-nomatch u_unit.out_dir_q
gold-nomatch u_unit.out_valid_q
gate-nomatch u_unit.out_valid_q
gold-nomatch u_unit.fec_crc_beat
gate-nomatch u_unit.fec_crc_beat
gold-nomatch unit_beat
gate-nomatch unit_beat

# Prove all bits of a net in one partition, to keep the number of solver runs small
[partition blm_fec_dec_equiv]
merge /(.*)/ \1
[strategy sby]
use sby
engine abc pdr
xprop off
