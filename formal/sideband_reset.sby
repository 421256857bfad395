[tasks]
mutant
handoff
cover_mutant mutant_files
cover_handoff handoff_files

[options]
mutant: mode prove
handoff: mode prove
cover_mutant: mode cover
cover_mutant: depth 6
cover_handoff: mode cover
cover_handoff: depth 12

[engines]
mutant: abc pdr
handoff: abc pdr
cover_mutant: smtbmc yices
cover_handoff: smtbmc yices

[script]
mutant: read_slang kor_pkg.sv kor_sideband.sv ../../kor_sideband_mutant.sv kor_fv_sideband_reset.sv --top kor_fv_sideband_reset
mutant_files: read_slang kor_pkg.sv kor_sideband.sv ../../kor_sideband_mutant.sv kor_fv_sideband_reset.sv --top kor_fv_sideband_reset
mutant: prep -top kor_fv_sideband_reset
mutant_files: prep -top kor_fv_sideband_reset
handoff: read_slang kor_pkg.sv kor_link_if.sv kor_reg_if.sv kor_map_if.sv kor_lane_if.sv kor_deskew_if.sv kor_monitor_if.sv kor_lane_map.sv kor_ts_gen.sv kor_ts_reader.sv kor_rx_train.sv kor_sideband.sv kor_link_ctrl.sv kor_fv_link_ctrl_start.sv --top kor_fv_link_ctrl_start
handoff_files: read_slang kor_pkg.sv kor_link_if.sv kor_reg_if.sv kor_map_if.sv kor_lane_if.sv kor_deskew_if.sv kor_monitor_if.sv kor_lane_map.sv kor_ts_gen.sv kor_ts_reader.sv kor_rx_train.sv kor_sideband.sv kor_link_ctrl.sv kor_fv_link_ctrl_start.sv --top kor_fv_link_ctrl_start
handoff: prep -top kor_fv_link_ctrl_start
handoff_files: prep -top kor_fv_link_ctrl_start
handoff: setundef -undriven -anyseq
handoff_files: setundef -undriven -anyseq

[files]
../rtl/kor_pkg.sv
../rtl/kor_link_if.sv
../rtl/kor_reg_if.sv
../rtl/kor_map_if.sv
../rtl/kor_lane_if.sv
../rtl/kor_deskew_if.sv
../rtl/kor_monitor_if.sv
../rtl/kor_lane_map.sv
../rtl/kor_ts_gen.sv
../rtl/kor_ts_reader.sv
../rtl/kor_rx_train.sv
../rtl/kor_sideband.sv
../rtl/kor_link_ctrl.sv
kor_fv_sideband_reset.sv
kor_fv_link_ctrl_start.sv
