# M049: blm_check_take with and without the row's change, from reset

[gold]
read_slang --top blm_check_take_equiv gold/rtl/blm_pkg.sv gold/rtl/blm_check_pkg.sv gold/rtl/blm_check_take.sv dv/mutants/equiv/blm_check_take_equiv.sv
prep -top blm_check_take_equiv
flatten
zinit -all
async2sync

[gate]
read_slang --top blm_check_take_equiv gate/rtl/blm_pkg.sv gate/rtl/blm_check_pkg.sv gate/rtl/blm_check_take.sv dv/mutants/equiv/blm_check_take_equiv.sv
prep -top blm_check_take_equiv
flatten
zinit -all
async2sync

# The rank of a header with exactly four headers below it is four either way, so every net
# matches by name. Names that the reader makes up ($) are never matched, as they differ between
# the two sides.
[match blm_check_take_equiv]
gold-nomatch /.*\$.*/
gate-nomatch /.*\$.*/

# Prove all bits of a net in one partition, to keep the number of solver runs small
[partition blm_check_take_equiv]
merge /(.*)/ \1

[strategy sby]
use sby
engine abc pdr
xprop off
