# SLACK BY CORNER
set channel [open $::env(REPORTS_DIR)/6_corner_slack.rpt w]
foreach corner {WC BC} {
  puts $channel [format "setup %s %.2f" $corner [worst_slack -max -corner $corner]]
  puts $channel [format "hold %s %.2f" $corner [worst_slack -min -corner $corner]]
}
close $channel

# CLOCK INSERTION
# Insertion delay of the built tree at each corner
set latency_report $::env(REPORTS_DIR)/6_clock_latency.rpt
set channel [open $latency_report w]
foreach corner {WC BC} {
  set corner_report $::env(REPORTS_DIR)/6_clock_latency_$corner.rpt
  report_clock_latency -clocks clk -corner $corner > $corner_report
  set part [open $corner_report r]
  puts $channel "corner $corner"
  puts $channel [read $part]
  close $part
}
close $channel

# WORST PATHS
foreach corner {WC BC} {
  set name [string tolower $corner]
  report_checks -path_delay max -corner $corner -group_path_count 5 -format end \
    > $::env(REPORTS_DIR)/6_setup_$name.rpt
  report_checks -path_delay min -corner $corner -group_path_count 5 -format end \
    > $::env(REPORTS_DIR)/6_hold_$name.rpt
}

# Register to register, apart from the port budgets of a unit laid out alone
report_checks -path_delay max -corner WC -group_path_count 5 -format end \
  -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  > $::env(REPORTS_DIR)/6_setup_wc_registers.rpt
