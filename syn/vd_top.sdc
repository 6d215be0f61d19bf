# 480 MHz, ASAP7 time unit is the picosecond
set clk_period 2083
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]

# Ports face registered AXI interconnect slices
set_input_delay -max [expr {0.40 * $clk_period}] -clock clk $data_inputs
set_input_delay -min 20 -clock clk $data_inputs
set_output_delay -max [expr {0.40 * $clk_period}] -clock clk [all_outputs]
set_output_delay -min 20 -clock clk [all_outputs]

# Reset fans out unbuffered until the tree is built, so it is left untimed here
set_input_delay -max [expr {0.40 * $clk_period}] -clock clk [get_ports rst_n]
set_input_delay -min 20 -clock clk [get_ports rst_n]
set_false_path -from [get_ports rst_n]

set_load 5 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
