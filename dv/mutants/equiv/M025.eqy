# M025: blm_check_report with and without the row's change, from reset

[gold]
read_slang -U SYNTHESIS --top blm_check_report_equiv gold/rtl/blm_pkg.sv gold/rtl/blm_check_pkg.sv gold/rtl/blm_check_report.sv dv/mutants/equiv/blm_check_report_equiv.sv
prep -top blm_check_report_equiv
flatten
zinit -all
async2sync

[gate]
read_slang -U SYNTHESIS --top blm_check_report_equiv gate/rtl/blm_pkg.sv gate/rtl/blm_check_pkg.sv gate/rtl/blm_check_report.sv dv/mutants/equiv/blm_check_report_equiv.sv
prep -top blm_check_report_equiv
flatten
zinit -all
async2sync

# Leave the summary sequence and the pending bits that guard every read of it unmatched, so that
# one partition sees both. Names that the reader makes up ($) differ between the sides.
[match blm_check_report_equiv]
gold-nomatch /.*\$.*/
gate-nomatch /.*\$.*/
gold-nomatch u_unit.summary_seq_q
gate-nomatch u_unit.summary_seq_q
gold-nomatch u_unit.summary_pending_q
gate-nomatch u_unit.summary_pending_q
gold-nomatch u_unit.summary_take
gate-nomatch u_unit.summary_take

# Prove all bits of a net in one partition, to keep the number of solver runs small
[partition blm_check_report_equiv]
merge /(.*)/ \1

[strategy sby]
use sby
engine abc pdr
xprop off
