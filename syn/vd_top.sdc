# 480 MHz, ASAP7 time unit is the picosecond
set clk_period 2083
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# CLOCK INSERTION
# The AXI slices around the block hang on the same clock tree as the block's own flops.
# Their launch is modelled by a virtual clock whose source latency is the insertion delay
# that the block's clock tree is expected to have. Before the clock tree is built the same
# figure stands as the ideal clock's latency, so that port paths see one budget throughout.
# The figures are the middle of the range that each size's last layout built, at WC and at
# BC. The layout sets VD_LAYOUT_SIZE, and synthesis takes the default size. The layout
# report fails when the built tree strays more than 100 ps from the figure.
set insertion_default {769 473}
set insertion_min {542 332}
set layout_size default
if {[info exists ::env(VD_LAYOUT_SIZE)] && $::env(VD_LAYOUT_SIZE) ne ""} {
  set layout_size $::env(VD_LAYOUT_SIZE)
}
if {![info exists insertion_$layout_size]} {
  error "no clock insertion figure for layout size $layout_size"
}
set clk_insertion [lindex [set insertion_$layout_size] 0]
set clk_insertion_fast [lindex [set insertion_$layout_size] 1]
set_clock_latency $clk_insertion [get_clocks clk]
create_clock -name io_clk -period $clk_period
set_clock_latency -source $clk_insertion [get_clocks io_clk]
set_clock_uncertainty -setup 50 [get_clocks io_clk]
set_clock_uncertainty -hold 20 [get_clocks io_clk]

# PORT DELAYS
# Every input but the reset reaches its first flop through at most a gate and a load
# enable. Data inputs leave the block a fifth of the period. The valid and ready inputs
# of the slices load up to 522 flops of a slice's output and skid registers, so they keep
# two fifths for the buffer tree. The earliest change is 5% of the period after the
# slice's clock edge. Every output is driven from a flop and leaves the slice behind it
# 60% of the period, with no hold time asked of it. At the fast corner the tree is
# shorter, so the slices launch and capture earlier than the WC figure, and the min
# delays are moved earlier by the difference.
set handshake_inputs {}
foreach name {
  s_axil_awvalid s_axil_wvalid s_axil_arvalid s_axil_bready s_axil_rready
  m_axi_row_arready m_axi_row_rvalid m_axi_arready m_axi_rvalid m_axi_awready m_axi_wready
  m_axi_bvalid
} {
  foreach port [get_ports -quiet $name] {
    lappend handshake_inputs $port
  }
}
set data_inputs [delete_from_list [all_inputs] \
  [concat [get_ports clk] [get_ports rst_n] $handshake_inputs]]
set input_min 0.05
set early_shift [expr {$clk_insertion - $clk_insertion_fast}]
set_input_delay -max [expr {0.80 * $clk_period}] -clock io_clk $data_inputs
set_input_delay -max [expr {0.60 * $clk_period}] -clock io_clk $handshake_inputs
set_input_delay -min [expr {$input_min * $clk_period - $early_shift}] -clock io_clk \
  [concat $data_inputs $handshake_inputs]
set_output_delay -max [expr {0.60 * $clk_period}] -clock io_clk [all_outputs]
set_output_delay -min $early_shift -clock io_clk [all_outputs]

# RESET
# The reset comes from a synchronizer flop on the same tree and fans out to every control
# flop, so it keeps two fifths of the period.
set_input_delay -max [expr {0.60 * $clk_period}] -clock io_clk [get_ports rst_n]
set_input_delay -min [expr {$input_min * $clk_period - $early_shift}] -clock io_clk [get_ports rst_n]

# Synthesis leaves the reset unbuffered, so it is untimed there. The layout flow sets
# PLATFORM, buffers the reset like any other net and times it as a data input.
if {![info exists ::env(PLATFORM)]} {
  set_false_path -from [get_ports rst_n]
}

# PORT LOADS
set_load 5 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [delete_from_list [all_inputs] [get_ports clk]]
