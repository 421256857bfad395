// Queue manager unit testbench, paths from the repository root
rtl/kor_tm_pkg.sv
rtl/kor_tm_link_if.sv
rtl/kor_tm_queue_if.sv
rtl/kor_tm_lookup_if.sv
rtl/kor_tm_free_if.sv
rtl/kor_tm_flush_if.sv
rtl/kor_tm_qmgr.sv
rtl/kor_tm_qmgr_checker.sv
dv/unit/kor_tm_qmgr_tb.sv
