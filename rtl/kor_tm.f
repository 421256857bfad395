// Traffic manager design sources, paths from the repository root
rtl/kor_tm_pkg.sv
rtl/kor_tm_axis_if.sv
rtl/kor_tm_cfg_if.sv
rtl/kor_tm_admit_if.sv
rtl/kor_tm_alloc_if.sv
rtl/kor_tm_write_if.sv
rtl/kor_tm_read_if.sv
rtl/kor_tm_link_if.sv
rtl/kor_tm_queue_if.sv
rtl/kor_tm_lookup_if.sv
rtl/kor_tm_free_if.sv
rtl/kor_tm_sched_if.sv
rtl/kor_tm_unit_if.sv
rtl/kor_tm_flush_if.sv
rtl/kor_tm_acct_if.sv
rtl/kor_tm_event_if.sv
rtl/kor_ram_1rw.sv
rtl/kor_sat_counter.sv
rtl/kor_tm_ingress.sv
rtl/kor_tm_admit.sv
rtl/kor_tm_buf_mgr.sv
rtl/kor_tm_buffer.sv
rtl/kor_tm_qmgr.sv
rtl/kor_tm_sched.sv
rtl/kor_tm_read_arb.sv
rtl/kor_tm_egress.sv
rtl/kor_tm_event_counter.sv
rtl/kor_tm_apb_counters.sv
rtl/kor_tm_apb_regs.sv
rtl/kor_tm.sv
