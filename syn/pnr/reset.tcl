# Placement repair has buffered the reset net by now, so the reset exceptions of the
# constraint file are dropped before the clock tree, and the repair of that step already
# times recovery and removal.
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
