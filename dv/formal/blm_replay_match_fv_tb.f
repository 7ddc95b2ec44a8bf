// Replay matcher proof harness in simulation
dv/formal/blm_replay_match_fv_pkg.sv
dv/formal/blm_replay_match_fv.sv
dv/formal/blm_replay_match_fv_tb.sv
