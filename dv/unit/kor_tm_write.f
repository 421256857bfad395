// Write side unit testbench, paths from the repository root
rtl/kor_tm_pkg.sv
rtl/kor_tm_axis_if.sv
rtl/kor_tm_cfg_if.sv
rtl/kor_tm_admit_if.sv
rtl/kor_tm_alloc_if.sv
rtl/kor_tm_write_if.sv
rtl/kor_tm_read_if.sv
rtl/kor_tm_link_if.sv
rtl/kor_tm_free_if.sv
rtl/kor_tm_acct_if.sv
rtl/kor_tm_event_if.sv
rtl/kor_ram_1rw.sv
rtl/kor_tm_ingress.sv
rtl/kor_tm_buf_mgr.sv
rtl/kor_tm_buffer.sv
rtl/kor_tm_ingress_checker.sv
rtl/kor_tm_buf_mgr_checker.sv
rtl/kor_tm_buffer_checker.sv
dv/unit/kor_tm_write_tb.sv
