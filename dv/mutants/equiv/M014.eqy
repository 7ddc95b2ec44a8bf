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

[match *]
nodefault

[match blm_lane_align_equiv]
gold-match clk
gold-match rst_n
gold-match flush
gold-match cfg
gold-match now
gold-match pcs_align_beat
gold-match pcs_align_mode
gold-match crc_align_verdict
gold-match align_fec_ready
gold-match align_fec_data
gold-match align_fec_ts
gold-match fec_align_pop
gold-match align_regs_status
gold-match align_regs_stat
gold-match align_event

[strategy sby]
use sby
engine abc pdr
xprop off
