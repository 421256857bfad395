// Read side unit testbench, paths from the repository root
rtl/kor_tm_pkg.sv
rtl/kor_tm_axis_if.sv
rtl/kor_tm_cfg_if.sv
rtl/kor_tm_read_if.sv
rtl/kor_tm_queue_if.sv
rtl/kor_tm_lookup_if.sv
rtl/kor_tm_free_if.sv
rtl/kor_tm_sched_if.sv
rtl/kor_tm_unit_if.sv
rtl/kor_tm_flush_if.sv
rtl/kor_tm_event_if.sv
rtl/kor_tm_sched.sv
rtl/kor_tm_read_arb.sv
rtl/kor_tm_egress.sv
rtl/kor_tm_sched_checker.sv
rtl/kor_tm_read_arb_checker.sv
rtl/kor_tm_egress_checker.sv
dv/unit/kor_tm_read_tb.sv
