// Reset synchronizer unit test
dv/unit/blm_sync/blm_sync_tb.sv
