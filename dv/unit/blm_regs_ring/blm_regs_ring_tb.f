// Statistics counter ring test
dv/unit/blm_regs_ring/blm_regs_ring_tb.sv
