# Timing constraints of kor_tm (ASAP7, times in ps, loads in fF)

set clock_period 2500
set setup_uncertainty 50
set hold_uncertainty 10

# Port budgets
# The pipeline, the adapter's cell ports and the APB master register every signal they share
# with us, so the outside takes up to a fifth of the cycle either way and holds its data at
# least 50 ps, as for the adapter.
set input_max 500
set input_min 50
set output_max 500
set output_min 50
set port_load 4
set driving_cell BUFx4_ASAP7_75t_R

# Clocks
# The port delays are given against a virtual copy of clk that the layout aligns with the
# arrival of the tree at our registers, as in the adapter's constraints.
create_clock -name clk -period $clock_period [get_ports clk]
create_clock -name clk_ports -period $clock_period

# Uncertainty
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
# rst_n reaches every control register on one net that has no buffer tree before placement,
# so its paths into registers are not timed by synthesis. Its paths to the ports (the tready,
# tvalid, pready and pause_out gating) are always timed.
if {![info exists time_reset]} {
  set time_reset [expr {[info exists ::env(TIME_RESET)] && $::env(TIME_RESET) eq "1"}]
}
if {!$time_reset} {
  set_false_path -from $reset_port -to [all_registers -data_pins]
}
