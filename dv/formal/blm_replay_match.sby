[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 28
cover: mode cover
cover: depth 40

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D FORMAL -D BLM_FORMAL -U SYNTHESIS --top blm_replay_match_fv blm_pkg.sv blm_clock_gate.sv blm_ram_sp.sv blm_replay_match.sv blm_replay_match_fv_pkg.sv blm_replay_match_fv.sv
prep -top blm_replay_match_fv
formalff -declockgate
memory_map
opt -full

[files]
rtl/blm_pkg.sv
rtl/blm_clock_gate.sv
rtl/blm_ram_sp.sv
rtl/blm_replay_match.sv
dv/formal/blm_replay_match_fv_pkg.sv
dv/formal/blm_replay_match_fv.sv
