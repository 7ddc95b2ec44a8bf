// Register file event log testbench, after the design's own file lists
dv/unit/blm_apb_regs/blm_apb_regs_tb.sv
