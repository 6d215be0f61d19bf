# 480 MHz, ASAP7 time unit is the picosecond
set clk_period 2083
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]

# PORT DELAYS
# Every port faces a registered AXI interconnect slice, and every output is driven from a
# flop. Delays are fractions of the period.
set input_max 0.40
set input_min 0.01
set output_max 0.40
set output_min 0.01
set_input_delay -max [expr {$input_max * $clk_period}] -clock clk $data_inputs
set_input_delay -min [expr {$input_min * $clk_period}] -clock clk $data_inputs
set_output_delay -max [expr {$output_max * $clk_period}] -clock clk [all_outputs]
set_output_delay -min [expr {$output_min * $clk_period}] -clock clk [all_outputs]

# RESET
set_input_delay -max [expr {$input_max * $clk_period}] -clock clk [get_ports rst_n]
set_input_delay -min [expr {$input_min * $clk_period}] -clock clk [get_ports rst_n]

# Synthesis leaves the reset unbuffered, so it is untimed there. The layout flow sets
# PLATFORM, buffers the reset like any other net and times it as a data input.
if {![info exists ::env(PLATFORM)]} {
  set_false_path -from [get_ports rst_n]
}

# PORT LOADS
set_load 5 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
