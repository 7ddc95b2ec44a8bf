// Outstanding-read table unit test
dv/unit/blm_check_tags/blm_check_tags_tb.sv
