# MACRO HOLD MARGIN
# Sourced before and after a hold repair. The first call adds MACRO_HOLD_MARGIN of hold
# uncertainty at the RAM macros' clock pins and the second takes it off, so that no written
# constraint carries it.
if {[info exists ::macro_hold_pins]} {
  if {[llength $::macro_hold_pins]} {
    unset_clock_uncertainty -hold $::macro_hold_pins
  }
  unset ::macro_hold_pins
} else {
  set ::macro_hold_pins {}
  set macros [get_cells -hierarchical -filter "ref_name =~ fake*"]
  foreach pin [get_pins -of_objects $macros -filter "direction == input"] {
    if {[get_property $pin is_clock]} {
      lappend ::macro_hold_pins $pin
    }
  }
  puts "Hold margin of $::env(MACRO_HOLD_MARGIN) ps at [llength $::macro_hold_pins] macro clock pins"
  if {[llength $::macro_hold_pins]} {
    set_clock_uncertainty -hold $::env(MACRO_HOLD_MARGIN) $::macro_hold_pins
  }
}
