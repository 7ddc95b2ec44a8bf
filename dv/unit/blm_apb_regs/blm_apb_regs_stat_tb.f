// Register file counter width testbench, after the design's own file lists
dv/unit/blm_apb_regs/blm_apb_regs_stat_tb.sv
