[tasks]
port0 proof
port1 proof
bound0 bound
bound1 bound
cover

[options]
proof: mode prove
proof: depth 2
bound: mode prove
bound: depth 2
cover: mode cover
cover: depth 8

[engines]
smtbmc yices

[script]
port0: read_slang kor_tm_pkg.sv kor_tm_cfg_if.sv kor_tm_queue_if.sv kor_tm_flush_if.sv kor_tm_sched_if.sv kor_tm_sched.sv kor_fv_tm_sched.sv --top kor_fv_tm_sched -G Port=0
port1: read_slang kor_tm_pkg.sv kor_tm_cfg_if.sv kor_tm_queue_if.sv kor_tm_flush_if.sv kor_tm_sched_if.sv kor_tm_sched.sv kor_fv_tm_sched.sv --top kor_fv_tm_sched -G Port=1
bound0: read_slang kor_tm_pkg.sv kor_tm_cfg_if.sv kor_tm_queue_if.sv kor_tm_flush_if.sv kor_tm_sched_if.sv kor_tm_sched.sv kor_fv_tm_sched.sv --top kor_fv_tm_sched -G Port=0 -G ReadRules=1
bound1: read_slang kor_tm_pkg.sv kor_tm_cfg_if.sv kor_tm_queue_if.sv kor_tm_flush_if.sv kor_tm_sched_if.sv kor_tm_sched.sv kor_fv_tm_sched.sv --top kor_fv_tm_sched -G Port=1 -G ReadRules=1
cover: read_slang kor_tm_pkg.sv kor_tm_cfg_if.sv kor_tm_queue_if.sv kor_tm_flush_if.sv kor_tm_sched_if.sv kor_tm_sched.sv kor_fv_tm_sched.sv --top kor_fv_tm_sched -G Port=0
prep -top kor_fv_tm_sched

[files]
../rtl/kor_tm_pkg.sv
../rtl/kor_tm_cfg_if.sv
../rtl/kor_tm_queue_if.sv
../rtl/kor_tm_flush_if.sv
../rtl/kor_tm_sched_if.sv
../rtl/kor_tm_sched.sv
kor_fv_tm_sched.sv
