// Stream rebuilder proof harnesses in simulation
dv/formal/blm_fv_pkg.sv
dv/formal/blm_stream_rebuild_stim.sv
dv/formal/blm_stream_rebuild_bench.sv
dv/formal/blm_stream_rebuild_owner_fv.sv
dv/formal/blm_stream_rebuild_order_fv.sv
dv/formal/blm_stream_rebuild_unique_fv.sv
dv/formal/blm_stream_rebuild_data_fv.sv
dv/formal/blm_stream_rebuild_progress_fv.sv
dv/formal/blm_stream_rebuild_fv_tb.sv
