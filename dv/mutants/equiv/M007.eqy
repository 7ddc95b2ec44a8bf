# M007: blm_crc_chk with and without the row's change, from reset

[gold]
read_slang -U SYNTHESIS --top blm_crc_chk_equiv gold/rtl/blm_pkg.sv gold/rtl/blm_clock_gate.sv gold/rtl/blm_crc64_matrix.sv gold/rtl/blm_crc_chk.sv dv/mutants/equiv/blm_crc_chk_equiv.sv
prep -top blm_crc_chk_equiv
flatten
formalff -declockgate
zinit -all
async2sync

[gate]
read_slang -U SYNTHESIS --top blm_crc_chk_equiv gate/rtl/blm_pkg.sv gate/rtl/blm_clock_gate.sv gate/rtl/blm_crc64_matrix.sv gate/rtl/blm_crc_chk.sv dv/mutants/equiv/blm_crc_chk_equiv.sv
prep -top blm_crc_chk_equiv
flatten
formalff -declockgate
zinit -all
async2sync

# Match every net by name but flit_symbols_q, the clock gate that loads it and the verdict valid
# chain that decides when it is read, so that each partition that reads it also sees that it was
# loaded. The output nets that carry the valid bit are sticky for the same reason. Names that the
# reader makes up ($) are never matched, as they differ between the two sides.
[match blm_crc_chk_equiv]
gold-nomatch /.*\$.*/
gate-nomatch /.*\$.*/
gold-nomatch u_unit.flit_symbols_q
gate-nomatch u_unit.flit_symbols_q
gold-nomatch u_unit.symbols_s2
gate-nomatch u_unit.symbols_s2
gold-nomatch u_unit.open_q
gate-nomatch u_unit.open_q
gold-nomatch u_unit.check_s1
gate-nomatch u_unit.check_s1
gold-nomatch u_unit.valid_s2
gate-nomatch u_unit.valid_s2
gold-nomatch u_unit.verdict_s2
gate-nomatch u_unit.verdict_s2
gold-nomatch u_unit.g_dir*.mine
gate-nomatch u_unit.g_dir*.mine
gold-nomatch u_unit.head_clk
gate-nomatch u_unit.head_clk
gold-nomatch u_unit.u_head_gate.*
gate-nomatch u_unit.u_head_gate.*

# Prove all bits of a net in one partition, to keep the number of solver runs small
[partition blm_crc_chk_equiv]
merge /(.*)/ \1
sticky crc_down_verdict
sticky u_unit.crc_down_verdict
sticky crc_align_verdict
sticky u_unit.crc_align_verdict

[strategy sby]
use sby
engine abc pdr
xprop off
