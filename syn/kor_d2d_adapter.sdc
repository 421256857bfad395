# Timing constraints of kor_d2d_adapter (ASAP7, times in ps, loads in fF)

set clock_period 2500
set setup_uncertainty 50
set hold_uncertainty 10

# Port budgets
# Every port is registered on the far side (client logic, the PHY or the APB master), so the
# outside takes up to a fifth of the cycle either way and holds its data at least 50 ps.
set input_max 500
set input_min 50
set output_max 500
set output_min 50
set port_load 4
set driving_cell BUFx4_ASAP7_75t_R

# Clocks
# The registers beyond the ports hang on the same clock tree as ours, so the port delays are
# given against a virtual copy of clk that the layout aligns with the arrival of the tree at
# our registers. Against clk itself, whose port sees no tree, every input would miss hold by
# the insertion delay and every output would lose it from its setup.
create_clock -name clk -period $clock_period [get_ports clk]
create_clock -name clk_ports -period $clock_period

# Uncertainty
# The setup figure covers period jitter and the skew of a tree that synthesis does not see.
# A hold check launches and captures on one edge, so jitter drops out, and the layout times
# the real skew from clock tree synthesis on. Hold therefore keeps a margin of 10 ps. With
# the full 50 ps, some 40,000 short paths (shift registers, FIFO entries) needed hold buffers.
set_clock_uncertainty -setup $setup_uncertainty [get_clocks {clk clk_ports}]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks {clk clk_ports}]

# Inputs, the reset included
set clock_port [get_ports clk]
set reset_port [get_ports rst_n]
set inputs [delete_from_list [all_inputs] $clock_port]
set_input_delay -clock clk_ports -max $input_max $inputs
set_input_delay -clock clk_ports -min $input_min $inputs
set_driving_cell -lib_cell $driving_cell $inputs

# Outputs
set_output_delay -clock clk_ports -max $output_max [all_outputs]
set_output_delay -clock clk_ports -min $output_min [all_outputs]
set_load $port_load [all_outputs]

# Reset
# rst_n reaches every control register of the block on one net, and that net has no buffer
# tree until placement builds one. Its paths into registers are therefore not timed before
# placement. The layout takes this exception back before clock tree synthesis
# (pnr_time_reset.tcl), so every step from there on times them. Setting time_reset to 1, or
# TIME_RESET=1 in the environment, times them from the start. Its paths to the ports (the
# tready and tvalid gating) are always timed.
if {![info exists time_reset]} {
  set time_reset [expr {[info exists ::env(TIME_RESET)] && $::env(TIME_RESET) eq "1"}]
}
if {!$time_reset} {
  set_false_path -from $reset_port -to [all_registers -data_pins]
}
