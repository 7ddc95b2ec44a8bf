// Bound checker modules
rtl/assert/blm_sync_assert.sv
rtl/assert/blm_ram_sp_assert.sv
rtl/assert/blm_lane_align_assert.sv
rtl/assert/blm_fec_dec_assert.sv
rtl/assert/blm_crc_chk_assert.sv
