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

# the unit's figure per corner from such a report, the rising edge at its latest clock pin
proc read_clock_latency {name} {
  set channel [open $::env(REPORTS_DIR)/$name]
  set lines [split [read $channel] "\n"]
  close $channel
  set figures [dict create]
  set corner ""
  set edge ""
  foreach line $lines {
    set line [string trim $line]
    if {[regexp {^corner (\S+)$} $line -> corner]} {
      set edge ""
      continue
    }
    if {[regexp {^(rise|fall) -> (rise|fall)$} $line edge]} {
      continue
    }
    if {$edge eq "rise -> rise" && [regexp {^(-?[0-9.]+) +(-?[0-9.]+) latency$} $line -> min max]} {
      dict set figures $corner $max
    }
  }
  foreach corner {slow fast} {
    if {![dict exists $figures $corner]} {
      error "no rising edge latency at the $corner corner in $name"
    }
  }
  return $figures
}
