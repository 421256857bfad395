// Traffic manager bound checkers, read after the design sources by simulation and lint
rtl/kor_tm_ingress_checker.sv
rtl/kor_tm_admit_checker.sv
rtl/kor_tm_buf_mgr_checker.sv
rtl/kor_tm_buffer_checker.sv
rtl/kor_tm_qmgr_checker.sv
rtl/kor_tm_list_checker.sv
rtl/kor_tm_sched_checker.sv
rtl/kor_tm_read_arb_checker.sv
rtl/kor_tm_egress_checker.sv
rtl/kor_tm_apb_checker.sv
rtl/kor_tm_checker.sv
