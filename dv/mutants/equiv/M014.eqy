# M014: blm_lane_align with and without the row's change, from reset

[gold]
read_slang -U SYNTHESIS --top blm_lane_align_equiv gold/rtl/blm_pkg.sv gold/rtl/blm_clock_gate.sv gold/rtl/blm_lane_align.sv dv/mutants/equiv/blm_lane_align_equiv.sv
prep -top blm_lane_align_equiv
flatten
formalff -declockgate
zinit -all
async2sync

[gate]
read_slang -U SYNTHESIS --top blm_lane_align_equiv gate/rtl/blm_pkg.sv gate/rtl/blm_clock_gate.sv gate/rtl/blm_lane_align.sv dv/mutants/equiv/blm_lane_align_equiv.sv
prep -top blm_lane_align_equiv
flatten
formalff -declockgate
zinit -all
async2sync

# Match every net by name but uncorrectable_run and the alignment state that decides when it is
# cleared and read, so that each partition that reads it also sees that state. The status
# output that carries the alignment state is sticky for the same reason. Names that the reader
# makes up ($) are never matched, as they differ between the two sides.
[match blm_lane_align_equiv]
gold-nomatch /.*\$.*/
gate-nomatch /.*\$.*/
gold-nomatch u_unit.uncorrectable_run
gate-nomatch u_unit.uncorrectable_run
gold-nomatch u_unit.run_next
gate-nomatch u_unit.run_next
gold-nomatch u_unit.run_limit_hit
gate-nomatch u_unit.run_limit_hit
gold-nomatch u_unit.verdict_break
gate-nomatch u_unit.verdict_break
gold-nomatch u_unit.lose
gate-nomatch u_unit.lose
gold-nomatch u_unit.stay_aligned
gate-nomatch u_unit.stay_aligned
gold-nomatch u_unit.acquire
gate-nomatch u_unit.acquire
gold-nomatch u_unit.aligned
gate-nomatch u_unit.aligned
gold-nomatch u_unit.confirmed
gate-nomatch u_unit.confirmed

# Prove all bits of a net in one partition, to keep the number of solver runs small
[partition blm_lane_align_equiv]
merge /(.*)/ \1
sticky align_regs_status
sticky u_unit.align_regs_status

[strategy sby]
use sby
engine abc pdr
xprop off
