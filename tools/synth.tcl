# Synthesis of kor_d2d_adapter or kor_tm for ASAP7, RVT cells at the slow corner.
# Words: output folder, then NAME=VALUE parameter overrides, -units, -stages and -top NAME.

set out_dir [file normalize [lindex $argv 0]]
set overrides {}
set keep_units 0
set write_stages 0
set top kor_d2d_adapter
set words [lrange $argv 1 end]
for {set index 0} {$index < [llength $words]} {incr index} {
  set word [lindex $words $index]
  switch -- $word {
    -units {set keep_units 1}
    -stages {set write_stages 1}
    -top {
      incr index
      set top [lindex $words $index]
    }
    default {lappend overrides $word}
  }
}
set repo [file normalize [file join [file dirname [info script]] ..]]
set platform [file join $::env(FLOW_HOME) platforms asap7]
set lib_dir [file join $platform lib NLDM]
set lef_dir [file join $platform lef]
file mkdir $out_dir

set threads 8
if {[info exists ::env(SYNTH_THREADS)]} {
  set threads $::env(SYNTH_THREADS)
}
set effort medium
if {[info exists ::env(SYNTH_EFFORT)]} {
  set effort $::env(SYNTH_EFFORT)
}
set_thread_count $threads

# Libraries
# The standard cells go first because the first library sets the time unit (ps). The macro
# libraries are in ns and are read last.
set cell_libs {
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
}
set macros {
  fakeram7_64x256
  fakeram7_128x64
  fakeram7_256x256
  fakeregfile_32x46
  fakeregfile_64x64
  fakeregfile_128x64
}
foreach lib $cell_libs {
  read_liberty [file join $lib_dir $lib]
}
foreach macro $macros {
  read_liberty [file join $lib_dir $macro.lib]
}

# Physical views for the wire estimate
read_lef [file join $lef_dir asap7_tech_1x_201209.lef]
read_lef [file join $lef_dir asap7sc7p5t_28_R_1x_220121a.lef]
foreach macro $macros {
  read_lef [file join $lef_dir $macro.lef]
}

# Cells the platform keeps out of synthesis
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Design rules
# Registers keep the polarity of the source so that equivalence can pair them by name. The
# CRCs and several masks and choices are written bit by bit, so we have them rebuilt as the
# tool builds its own operators. Without that the deskew check byte alone took 75 gate levels.
set_design_rules -same_polarity -no_loops -rebuild {parities chains choices}
set_reset_inputs rst_n
set_reset_gates -where_needed

# Sources in file-list order
set sources {}
set list [open [file join $repo rtl $top.f]]
foreach line [split [read $list] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "//*" $line]} {
    continue
  }
  lappend sources [file join $repo $line]
}
close $list

# Units
# Every module is kept for the report by unit, but logic is optimised across the borders and
# only then grouped into modules. This gives the flat run's cells, area and slack, where keeping
# just the adapter's twelve units as borders cost 280 ps of slack.
if {$keep_units} {
  set_keep_hierarchy -all -across
}

set parameters {}
foreach override $overrides {
  lappend parameters -parameter $override
}
read_rtl -top $top -ignore_assertions {*}$parameters {*}$sources

read_sdc [file join $repo syn $top.sdc]

# The inner stages guide the equivalence check and leave the netlist as it is
if {$write_stages} {
  file delete -force [file join $out_dir stages]
  synthesize -effort $effort -stages [file join $out_dir stages]
  write_reference -findings [file join $out_dir reference.findings] [file join $out_dir reference.v]
} else {
  synthesize -effort $effort
}

# Netlist and reports
write_netlist [file join $out_dir $top.v]
report_results > [file join $out_dir results.rpt]
report_design_area > [file join $out_dir area.rpt]
report_cell_usage > [file join $out_dir cells.rpt]
report_memories > [file join $out_dir memories.rpt]
report_checks -path_count 10 -format end > [file join $out_dir paths_summary.rpt]
report_checks -path_count 10 > [file join $out_dir paths.rpt]
report_checks -path_count 5000 -slack_max 0 -format end > [file join $out_dir failing.rpt]
report_estimate -path_count 4 > [file join $out_dir estimate.rpt]
report_check_types > [file join $out_dir design_rules.rpt]
report_checks -from [get_ports rst_n] -path_count 4 -format end > [file join $out_dir reset_paths.rpt]
report_self_check > [file join $out_dir self_check.rpt]

# Cells, flops, macros and area by unit, the rest under top
if {$keep_units} {
  if {$top eq "kor_tm"} {
    set units {
      u_ingress0 u_ingress1 u_admit u_buf_mgr u_buffer u_qmgr u_sched0 u_sched1 u_read_arb
      u_egress0 u_egress1 u_apb_regs
    }
  } else {
    set units {
      u_class_arb u_retry_tx u_flit_pack u_remap_tx u_deskew u_lane_monitor u_remap_rx
      u_flit_unpack u_retry_rx u_rx_class_buf u_link_ctrl u_apb_regs
    }
  }
  set table [open [file join $out_dir units.rpt] w]
  puts $table [format "%-16s %8s %8s %8s %12s" unit cells flops macros area]
  set rest [get_cells *]
  foreach unit [concat $units top] {
    if {$unit eq "top"} {
      set cells $rest
    } else {
      set cells [get_cells $unit/*]
      set rest [delete_from_list $rest $cells]
    }
    set flops 0
    set macros 0
    set area 0.0
    foreach cell $cells {
      if {[string match DFF* [get_property $cell ref_name]]} {
        incr flops
      }
      if {[get_property $cell is_macro]} {
        incr macros
      }
      set area [expr {$area + [get_property $cell area]}]
    }
    puts $table [format "%-16s %8d %8d %8d %12.1f" $unit [llength $cells] $flops $macros $area]
  }
  close $table
}

report_results
report_worst_slack -max
