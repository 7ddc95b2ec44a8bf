# M007: blm_crc_chk with and without the row's change, from reset

[gold]
read_slang --top blm_crc_chk_equiv gold/rtl/blm_pkg.sv gold/rtl/blm_crc64_matrix.sv gold/rtl/blm_crc_chk.sv dv/mutants/equiv/blm_crc_chk_equiv.sv
prep -top blm_crc_chk_equiv
flatten
zinit -all
async2sync

[gate]
read_slang --top blm_crc_chk_equiv gate/rtl/blm_pkg.sv gate/rtl/blm_crc64_matrix.sv gate/rtl/blm_crc_chk.sv dv/mutants/equiv/blm_crc_chk_equiv.sv
prep -top blm_crc_chk_equiv
flatten
zinit -all
async2sync

[match *]
nodefault

[match blm_crc_chk_equiv]
gold-match clk
gold-match rst_n
gold-match flush
gold-match fec_crc_beat
gold-match fec_crc_info
gold-match crc_down_beat
gold-match crc_down_verdict
gold-match crc_align_verdict
gold-match crc_regs_stat
gold-match crc_event

[strategy sby]
use sby
engine abc pdr
xprop off
