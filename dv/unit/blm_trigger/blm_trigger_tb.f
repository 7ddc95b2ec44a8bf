// Trigger sequencer unit test
dv/unit/blm_trigger/blm_trigger_tb.sv
