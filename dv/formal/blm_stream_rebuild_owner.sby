[tasks]
prove
point
cover

[options]
prove: mode prove
prove: depth 1
point: mode bmc
point: depth 30
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc bitwuzla
point: abc bmc3
cover: smtbmc yices

[script]
read_slang -D FORMAL -D BLM_FORMAL -U SYNTHESIS --top blm_stream_rebuild_owner_fv blm_pkg.sv blm_clock_gate.sv blm_ram_sp.sv blm_hold_banks.sv blm_hold_slots.sv blm_rebuild_arrival.sv blm_rebuild_decide.sv blm_rebuild_scan.sv blm_rebuild_point.sv blm_rebuild_release.sv blm_stream_rebuild.sv blm_fv_pkg.sv blm_stream_rebuild_stim.sv blm_stream_rebuild_bench.sv blm_stream_rebuild_owner_fv.sv
prep -top blm_stream_rebuild_owner_fv
formalff -declockgate
prove: chformal -remove */a_point_reach
point: chformal -assert2assume
point: chformal -assume2assert */a_point_reach

[files]
rtl/blm_pkg.sv
rtl/blm_clock_gate.sv
rtl/blm_ram_sp.sv
rtl/blm_hold_banks.sv
rtl/blm_hold_slots.sv
rtl/blm_rebuild_arrival.sv
rtl/blm_rebuild_decide.sv
rtl/blm_rebuild_scan.sv
rtl/blm_rebuild_point.sv
rtl/blm_rebuild_release.sv
rtl/blm_stream_rebuild.sv
dv/formal/blm_fv_pkg.sv
dv/formal/blm_stream_rebuild_stim.sv
dv/formal/blm_stream_rebuild_bench.sv
dv/formal/blm_stream_rebuild_owner_fv.sv
