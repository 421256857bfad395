[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 14

[engines]
smtbmc bitwuzla

[script]
read_slang kor_tm_pkg.sv kor_tm_link_if.sv kor_tm_queue_if.sv kor_tm_lookup_if.sv kor_tm_free_if.sv kor_tm_flush_if.sv kor_tm_qmgr.sv kor_fv_tm_qmgr.sv --top kor_fv_tm_qmgr -G Units=3
prep -top kor_fv_tm_qmgr

[files]
../rtl/kor_tm_pkg.sv
../rtl/kor_tm_link_if.sv
../rtl/kor_tm_queue_if.sv
../rtl/kor_tm_lookup_if.sv
../rtl/kor_tm_free_if.sv
../rtl/kor_tm_flush_if.sv
../rtl/kor_tm_qmgr.sv
kor_fv_tm_qmgr.sv
