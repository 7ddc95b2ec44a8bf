dv/unit/blm_timestamp/blm_timestamp_tb.sv
