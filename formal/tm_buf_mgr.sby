[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 6

[engines]
smtbmc yices

[script]
read_slang kor_tm_pkg.sv kor_tm_alloc_if.sv kor_tm_free_if.sv kor_tm_read_if.sv kor_tm_acct_if.sv kor_tm_buf_mgr.sv kor_fv_tm_buf_mgr.sv --top kor_fv_tm_buf_mgr
prep -top kor_fv_tm_buf_mgr

[files]
../rtl/kor_tm_pkg.sv
../rtl/kor_tm_alloc_if.sv
../rtl/kor_tm_free_if.sv
../rtl/kor_tm_read_if.sv
../rtl/kor_tm_acct_if.sv
../rtl/kor_tm_buf_mgr.sv
kor_fv_tm_buf_mgr.sv
