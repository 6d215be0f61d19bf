# 480 MHz, ASAP7 time unit is the picosecond
set clk_period 2083
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# PORT DELAYS
# The slices and the reset synchronizer around the block hang on the same clock tree as its
# own flops. Each port is therefore timed from the clock at one flop of the slice behind its
# interface, so that launch and capture move together at both corners. Before the clock tree
# is built that pin sees the ideal clock, and synthesis, which reads the constraints before
# the flop has its final name, times the ports from the ideal clock, which is the same.
#
# Data inputs leave the block a fifth of the period. The valid and ready inputs load up to
# 522 flops of a slice's output and skid registers, so these keep two fifths. The reset keeps
# the same share, though it now loads only the first stage of the reset tree and the ports'
# ready and valid flops. The earliest change is 5% of the period after the edge. Every
# output is driven from a flop and leaves the slice behind it 60% of the period. The flops
# outside need no hold time.
# Ports of one direction whose names match one of the patterns and that no earlier group took
proc take_ports {ports patterns} {
  upvar taken_names taken
  set matched {}
  foreach port $ports {
    set name [get_name $port]
    if {[info exists taken($name)]} {
      continue
    }
    foreach pattern $patterns {
      if {[string match $pattern $name]} {
        set taken($name) 1
        lappend matched $port
        break
      }
    }
  }
  return $matched
}

# The first pattern that matches a flop gives the reference.
proc reference_options {patterns} {
  foreach pattern $patterns {
    set cells [get_cells -quiet $pattern]
    if {[llength $cells]} {
      return [list -reference_pin [get_pins [get_full_name [lindex $cells 0]]/CLK]]
    }
  }
  if {[info exists ::env(PLATFORM)]} {
    error "no reference flop matches $patterns"
  }
  return {}
}

# A unit laid out alone has none of the top's interfaces, and its ports are timed as data
# ports from the ideal clock.
set handshake_names {
  s_axil_awvalid s_axil_wvalid s_axil_arvalid s_axil_bready s_axil_rready
  m_axi_row0_arready m_axi_row0_rvalid m_axi_row1_arready m_axi_row1_rvalid
  m_axi_arready m_axi_rvalid m_axi_awready m_axi_wready
  m_axi_bvalid rst_n
}
set input_min 0.05
set output_max 0.60
set taken_names(clk) 1
# A one-port build has no port 1 slice and times port 1 from port 0's.
foreach {patterns reference} {
  {m_axi_row0_*}
  {u_axi_rd.u_port0.u_r_slice.out_valid_reg*}

  {m_axi_row1_*}
  {u_axi_rd.g_port1.u_port1.u_r_slice.out_valid_reg* u_axi_rd.u_port0.u_r_slice.out_valid_reg*}

  {m_axi_aw* m_axi_ar* m_axi_w* m_axi_b* m_axi_rdata* m_axi_rid* m_axi_rresp* m_axi_rlast
    m_axi_rvalid m_axi_rready}
  {u_axi_mux.u_r_slice.out_valid_reg*}

  {s_axil_* rst_n irq}
  {u_regs.r_valid_reg*}

  {*}
  {}
} {
  set inputs [take_ports [all_inputs] $patterns]
  set outputs [take_ports [all_outputs] $patterns]
  if {![llength $inputs] && ![llength $outputs]} {
    continue
  }
  set options [list -clock clk]
  if {$reference ne ""} {
    set options [concat $options [reference_options $reference]]
  }
  foreach port $inputs {
    set share 0.80
    if {[lsearch -exact $handshake_names [get_name $port]] >= 0} {
      set share 0.60
    }
    set_input_delay -max [expr {$share * $clk_period}] {*}$options $port
    set_input_delay -min [expr {$input_min * $clk_period}] {*}$options $port
  }
  foreach port $outputs {
    set_output_delay -max [expr {$output_max * $clk_period}] {*}$options $port
    set_output_delay -min 0 {*}$options $port
  }
}

# Synthesis leaves the reset unbuffered, so it is untimed there. The layout flow sets
# PLATFORM, buffers the reset like any other net and times it as a data input.
if {![info exists ::env(PLATFORM)]} {
  set_false_path -from [get_ports rst_n]
}

# PORT LOADS
set_load 5 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [delete_from_list [all_inputs] [get_ports clk]]
