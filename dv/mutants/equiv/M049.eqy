# M049: blm_check_take with and without the row's change, from reset

[gold]
read_slang -U SYNTHESIS --top blm_check_take_equiv gold/rtl/blm_pkg.sv gold/rtl/blm_check_pkg.sv gold/rtl/blm_clock_gate.sv gold/rtl/blm_check_take.sv dv/mutants/equiv/blm_check_take_equiv.sv
prep -top blm_check_take_equiv
flatten
formalff -declockgate
zinit -all
async2sync

[gate]
read_slang -U SYNTHESIS --top blm_check_take_equiv gate/rtl/blm_pkg.sv gate/rtl/blm_check_pkg.sv gate/rtl/blm_clock_gate.sv gate/rtl/blm_check_take.sv dv/mutants/equiv/blm_check_take_equiv.sv
prep -top blm_check_take_equiv
flatten
formalff -declockgate
zinit -all
async2sync

# The rank of a header with exactly four headers below it is four either way, so every net
# matches by name but the ring's stored groups and the clock gates that load them, so that each
# partition that reads a group also sees when it was loaded. Names that the reader makes up ($)
# are never matched, as they differ between the two sides.
[match blm_check_take_equiv]
gold-nomatch /.*\$.*/
gate-nomatch /.*\$.*/
gold-nomatch u_unit.g_entry*.stored_q
gate-nomatch u_unit.g_entry*.stored_q
gold-nomatch u_unit.g_entry*.entry_clk
gate-nomatch u_unit.g_entry*.entry_clk
gold-nomatch u_unit.g_entry*.u_entry_gate.*
gate-nomatch u_unit.g_entry*.u_entry_gate.*

# Prove all bits of a net in one partition, to keep the number of solver runs small
[partition blm_check_take_equiv]
merge /(.*)/ \1

[strategy sby]
use sby
engine abc pdr
xprop off
