// Transaction framer unit test
dv/unit/blm_txn_frame/blm_txn_frame_tb_pkg.sv
dv/unit/blm_txn_frame/blm_txn_frame_tb.sv
