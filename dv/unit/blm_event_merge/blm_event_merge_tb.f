// Event merger test
dv/unit/blm_event_merge/blm_event_merge_tb.sv
