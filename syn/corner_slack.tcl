# SLACK BY CORNER
set channel [open $::env(REPORTS_DIR)/6_corner_slack.rpt w]
foreach corner {WC BC} {
  puts $channel [format "setup %s %.2f" $corner [worst_slack -max -corner $corner]]
  puts $channel [format "hold %s %.2f" $corner [worst_slack -min -corner $corner]]
}
close $channel

# CLOCK INSERTION
# Compared by the report with the insertion delay that the constraints assume at the ports
set latency_report $::env(REPORTS_DIR)/6_clock_latency.rpt
close [open $latency_report w]
foreach corner {WC BC} {
  set channel [open $latency_report a]
  puts $channel "corner $corner"
  close $channel
  report_clock_latency -clocks clk -corner $corner >> $latency_report
}
