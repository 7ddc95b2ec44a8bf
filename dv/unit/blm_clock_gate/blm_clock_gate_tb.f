// Clock gate unit test
dv/unit/blm_clock_gate/blm_clock_gate_tb.sv
