# The reset net is buffered and the clock propagated by now, so the reset exceptions of
# the constraint file are dropped and recovery and removal are timed in every later step.
set reset_port [get_ports -quiet rst_ni]
if {[llength $reset_port] > 0} {
  unset_path_exceptions -from $reset_port
  foreach reset_pin {*/RESET_B */SET_B} {
    set pins [get_pins -quiet -hierarchical $reset_pin]
    if {[llength $pins] > 0} {
      unset_path_exceptions -to $pins
    }
  }
  set paths [find_timing_paths -path_group asynchronous -path_delay max -group_path_count 1]
  if {[llength $paths] == 0} {
    error "reset exceptions still in place, no recovery check timed"
  }
  puts "reset exceptions dropped, recovery and removal timed"
}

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
