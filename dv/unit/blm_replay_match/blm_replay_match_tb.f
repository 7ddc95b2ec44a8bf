// Replay matcher unit test
dv/unit/blm_replay_match/blm_replay_match_tb.sv
