// Capture ring unit test
dv/unit/blm_capture/blm_capture_tb.sv
