# insertion delay of the unit's tree per corner, which the port budgets take as clock latency
set latency_file $::env(REPORTS_DIR)/4_clock_latency.rpt
set channel [open $latency_file w]
close $channel
foreach corner {slow fast} {
  set channel [open $latency_file a]
  puts $channel "corner $corner"
  close $channel
  report_clock_latency -clocks [get_clocks clk] -scenes $corner -include_internal_latency -digits 3 \
    >> $latency_file
}
