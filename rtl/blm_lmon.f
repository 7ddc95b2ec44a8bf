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
rtl/blm_replay_match.sv
rtl/blm_hold_banks.sv
rtl/blm_hold_slots.sv
rtl/blm_rebuild_arrival.sv
rtl/blm_rebuild_decide.sv
rtl/blm_rebuild_scan.sv
rtl/blm_rebuild_point.sv
rtl/blm_rebuild_release.sv
rtl/blm_stream_rebuild.sv
rtl/blm_txn_frame.sv
rtl/blm_check_pkg.sv
rtl/blm_check_take.sv
rtl/blm_check_ticks.sv
rtl/blm_check_credit.sv
rtl/blm_check_tags.sv
rtl/blm_check_report.sv
rtl/blm_proto_check.sv
rtl/blm_regs_ring.sv
rtl/blm_stat_counters.sv
rtl/blm_event_merge.sv
rtl/blm_trigger_match.sv
rtl/blm_trigger.sv
rtl/blm_capture.sv
rtl/blm_apb_regs.sv
rtl/blm_timestamp.sv
rtl/blm_lmon.sv
