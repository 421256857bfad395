// Unit testbench of the FEC decoder, paths from the repository root
rtl/kor_pkg.sv
rtl/kor_plink_pkg.sv
rtl/kor_plink_gf_pkg.sv
rtl/kor_plink_beat_if.sv
rtl/kor_plink_rxflit_if.sv
rtl/kor_plink_fec_stat_if.sv
rtl/kor_plink_link_if.sv
rtl/kor_plink_fec_dec.sv
rtl/kor_plink_fec_dec_checker.sv
dv/unit/kor_plink_fec_tb.sv
