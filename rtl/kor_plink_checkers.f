// Package link bound checkers, read after the design sources by simulation and lint
rtl/kor_class_fifo_checker.sv
rtl/kor_class_arb_checker.sv
rtl/kor_plink_apb_checker.sv
rtl/kor_plink_fec_dec_checker.sv
rtl/kor_plink_link_ctrl_checker.sv
rtl/kor_plink_deskew_checker.sv
rtl/kor_plink_retry_tx_checker.sv
rtl/kor_plink_retry_rx_checker.sv
rtl/kor_plink_rx_buf_checker.sv
rtl/kor_plink_flit_tx_checker.sv
rtl/kor_plink_flit_rx_checker.sv
