// Unit testbench of the admission and accounting unit, paths from the repository root
rtl/kor_tm_pkg.sv
rtl/kor_tm_cfg_if.sv
rtl/kor_tm_admit_if.sv
rtl/kor_tm_free_if.sv
rtl/kor_tm_acct_if.sv
rtl/kor_tm_admit.sv
rtl/kor_tm_admit_checker.sv
dv/unit/kor_tm_admit_tb.sv
