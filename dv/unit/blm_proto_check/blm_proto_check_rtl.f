// Checker sources with the table model of the unit test
rtl/blm_pkg.sv
rtl/blm_check_pkg.sv
rtl/blm_clock_gate.sv
rtl/blm_check_take.sv
rtl/blm_check_ticks.sv
rtl/blm_check_credit.sv
dv/unit/blm_proto_check/blm_check_tags_model.sv
rtl/blm_check_report.sv
rtl/blm_proto_check.sv
rtl/assert/blm_proto_check_assert.sv
