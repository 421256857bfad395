[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang kor_tm_pkg.sv kor_tm_unit_if.sv kor_tm_axis_if.sv kor_tm_event_if.sv kor_tm_egress.sv kor_fv_tm_egress.sv --top kor_fv_tm_egress
prep -top kor_fv_tm_egress

[files]
../rtl/kor_tm_pkg.sv
../rtl/kor_tm_unit_if.sv
../rtl/kor_tm_axis_if.sv
../rtl/kor_tm_event_if.sv
../rtl/kor_tm_egress.sv
kor_fv_tm_egress.sv
