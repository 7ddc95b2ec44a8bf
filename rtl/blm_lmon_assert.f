// Bound checker modules
rtl/assert/blm_sync_assert.sv
rtl/assert/blm_ram_sp_assert.sv
rtl/assert/blm_lane_align_assert.sv
rtl/assert/blm_fec_dec_assert.sv
rtl/assert/blm_crc_chk_assert.sv
rtl/assert/blm_link_track_assert.sv
rtl/assert/blm_replay_match_assert.sv
rtl/assert/blm_hold_banks_assert.sv
rtl/assert/blm_stream_rebuild_assert.sv
rtl/assert/blm_txn_frame_assert.sv
rtl/assert/blm_check_ticks_assert.sv
rtl/assert/blm_check_tags_assert.sv
rtl/assert/blm_check_report_assert.sv
rtl/assert/blm_proto_check_assert.sv
rtl/assert/blm_regs_ring_assert.sv
rtl/assert/blm_stat_counters_assert.sv
rtl/assert/blm_event_merge_assert.sv
rtl/assert/blm_apb_regs_assert.sv
rtl/assert/blm_timestamp_assert.sv
rtl/assert/blm_lmon_assert.sv
rtl/assert/blm_trigger_assert.sv
rtl/assert/blm_trigger_match_assert.sv
rtl/assert/blm_capture_assert.sv
