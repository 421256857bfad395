// Bound checkers, read after the design sources by simulation and lint
rtl/kor_class_fifo_checker.sv
rtl/kor_class_arb_checker.sv
rtl/kor_rx_class_buf_checker.sv
rtl/kor_retry_checker.sv
rtl/kor_flit_checker.sv
rtl/kor_remap_checker.sv
rtl/kor_lane_monitor_checker.sv
rtl/kor_sideband_checker.sv
rtl/kor_link_ctrl_checker.sv
rtl/kor_ts_reader_checker.sv
rtl/kor_apb_checker.sv
rtl/kor_d2d_adapter_checker.sv
