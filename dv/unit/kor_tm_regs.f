// Unit testbench of the traffic manager register block, paths from the repository root
rtl/kor_tm_pkg.sv
rtl/kor_tm_cfg_if.sv
rtl/kor_tm_acct_if.sv
rtl/kor_tm_flush_if.sv
rtl/kor_tm_queue_if.sv
rtl/kor_tm_event_if.sv
rtl/kor_sat_counter.sv
rtl/kor_tm_event_counter.sv
rtl/kor_tm_apb_counters.sv
rtl/kor_tm_apb_regs.sv
rtl/kor_tm_apb_checker.sv
dv/unit/kor_tm_regs_tb.sv
