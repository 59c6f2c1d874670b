# largest and smallest clock latency of the unit's tree per corner, into one report
proc write_clock_latency {name} {
  set path $::env(REPORTS_DIR)/$name
  close [open $path w]
  foreach corner {slow fast} {
    set channel [open $path a]
    puts $channel "corner $corner"
    close $channel
    report_clock_latency -clocks [get_clocks clk] -scenes $corner -include_internal_latency -digits 3 \
      >> $path
  }
}
