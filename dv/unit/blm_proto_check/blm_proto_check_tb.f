// Protocol checker unit test
dv/unit/blm_proto_check/blm_proto_check_tb.sv
