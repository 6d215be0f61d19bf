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
# The layout report prints the insertion delay that was built, to compare with this figure.
# At the fast corner the tree is shorter, so the slices launch and capture earlier than this
# figure. The min delays of the ports are moved earlier by the difference.
set clk_insertion 500
set clk_insertion_fast 300
set_clock_latency $clk_insertion [get_clocks clk]
create_clock -name io_clk -period $clk_period
set_clock_latency -source $clk_insertion [get_clocks io_clk]
set_clock_uncertainty -setup 50 [get_clocks io_clk]
set_clock_uncertainty -hold 20 [get_clocks io_clk]

# PORT DELAYS
# Fractions of the period taken outside the block, by input group as the port timing
# section of the interface specification lists them. Inputs that go straight to a flop
# leave the block a fifth of the period; inputs with a few gates before their flop leave
# it two fifths; the deep inputs, which hold a decode or a choice of the next burst, leave
# it three fifths. The earliest change is 5% of the period after the slice's clock edge.
# Every output is driven from a flop and leaves the slice behind it 60% of the period,
# with no hold time asked of it.
proc port_group {names} {
  set ports {}
  foreach name $names {
    foreach port [get_ports -quiet $name] {
      lappend ports $port
    }
  }
  return $ports
}
set shallow_inputs [port_group {
  s_axil_awvalid s_axil_wvalid s_axil_arvalid s_axil_bready s_axil_rready
  m_axi_row_arready m_axi_arready m_axi_row_rvalid m_axi_rvalid m_axi_rresp* m_axi_rlast
}]
set deep_inputs [port_group {
  s_axil_araddr* m_axi_awready m_axi_wready m_axi_bvalid m_axi_bid* m_axi_bresp*
}]
set direct_inputs [delete_from_list [all_inputs] \
  [concat [get_ports clk] [get_ports rst_n] $shallow_inputs $deep_inputs]]

set input_min 0.05
set early_shift [expr {$clk_insertion - $clk_insertion_fast}]
set_input_delay -max [expr {0.80 * $clk_period}] -clock io_clk $direct_inputs
set_input_delay -max [expr {0.60 * $clk_period}] -clock io_clk $shallow_inputs
set_input_delay -max [expr {0.40 * $clk_period}] -clock io_clk $deep_inputs
set_input_delay -min [expr {$input_min * $clk_period - $early_shift}] -clock io_clk \
  [concat $direct_inputs $shallow_inputs $deep_inputs]
set_output_delay -max [expr {0.60 * $clk_period}] -clock io_clk [all_outputs]
set_output_delay -min $early_shift -clock io_clk [all_outputs]

# RESET
# The reset comes from a synchronizer flop on the same tree and fans out to every control
# flop, so it has the shallow inputs' budget.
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
