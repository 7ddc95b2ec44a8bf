// Basinet-LMON synthesizable sources in compile order
rtl/blm_pkg.sv
rtl/blm_sync.sv
rtl/blm_clock_gate.sv
rtl/blm_ram_sp.sv
rtl/blm_lane_align.sv
rtl/blm_gf_const_mul.sv
rtl/blm_gf_log_rom.sv
rtl/blm_fec_syndrome.sv
rtl/blm_fec_dec.sv
rtl/blm_crc64_matrix.sv
rtl/blm_crc_chk.sv
rtl/blm_link_track.sv
rtl/blm_hold_banks.sv
rtl/blm_hold_slots.sv
rtl/blm_stream_rebuild.sv
rtl/blm_stat_counters.sv
rtl/blm_event_merge.sv
rtl/blm_apb_regs.sv
rtl/blm_timestamp.sv
rtl/blm_lmon.sv
