// Cover point monitors for the coverage build
dv/coverage/blm_align_cover.sv
dv/coverage/blm_rebuild_cover.sv
dv/coverage/blm_lmon_cover.sv
