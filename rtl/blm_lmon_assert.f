// Bound checker modules
rtl/assert/blm_sync_assert.sv
rtl/assert/blm_ram_sp_assert.sv
