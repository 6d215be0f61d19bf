# PIN PLACEMENT
# Each interface keeps its pins on one edge, so that its slices are placed beside them: row
# port 0 on the left, row port 1 on the bottom, the 256-bit port on the right, and the register
# slave with the clock, reset and interrupt on the top. A unit laid out alone has none of these ports and is left
# to the pin placer.
proc pins_named {patterns} {
  set names {}
  foreach pattern $patterns {
    foreach port [get_ports -quiet $pattern] {
      lappend names [get_name $port]
    }
  }
  return $names
}

set row_port_pins [pins_named {m_axi_row0_*}]
set row1_port_pins [pins_named {m_axi_row1_*}]
set bus_port_pins [pins_named {
  m_axi_aw* m_axi_w* m_axi_b* m_axi_ar* m_axi_rid* m_axi_rdata* m_axi_rresp* m_axi_rlast
  m_axi_rvalid m_axi_rready
}]
set control_pins [pins_named {s_axil_* clk rst_n irq}]

foreach {edge pins} [list left $row_port_pins bottom $row1_port_pins right $bus_port_pins \
  top $control_pins] {
  if {[llength $pins]} {
    set_io_pin_constraint -region $edge:* -pin_names $pins
  }
}
