# worst slack and timed endpoints per check and corner, on the extracted parasitics
set checks {
  setup    max {clk clk_io {gated clock}}
  hold     min {clk clk_io {gated clock}}
  recovery max asynchronous
  removal  min asynchronous
}

set report_file $::env(REPORTS_DIR)/6_corners.rpt
set channel [open $report_file w]
foreach corner {slow fast} {
  foreach {check delay groups} $checks {
    set paths [find_timing_paths -path_delay $delay -corner $corner -path_group $groups \
      -sort_by_slack -group_path_count 1000000 -endpoint_path_count 1]
    if {[llength $paths] == 0} {
      puts $channel "$check $corner 0.000 0 none none"
      continue
    }
    set path [lindex $paths 0]
    # four places, and the sign kept below a tenth of a picosecond, so a slack that only
    # rounds to zero still fails
    set slack [format "%.4f" [get_property $path slack]]
    set from [get_full_name [get_property $path startpoint]]
    set to [get_full_name [get_property $path endpoint]]
    puts $channel "$check $corner $slack [llength $paths] $from $to"
  }
}
close $channel

# insertion delay of the routed tree, from which a later run may take its latency figure
source [file join [file dirname [info script]] clock_latency.tcl]
write_clock_latency 6_clock_latency.rpt

# the same without the clock chains of the port flops, which the unit's figure leaves out
set chains [get_nets -quiet port_clock_net_*]
if {[llength $chains] > 0} {
  set chains [get_cells -of_objects [get_pins -of_objects $chains -filter "direction==output"]]
  set_disable_timing $chains
  write_clock_latency 6_clock_latency_tree.rpt
  unset_disable_timing $chains
}

# failing paths in full, for the timing cases
report_checks -path_delay max -corner slow -slack_max 0 -group_path_count 20 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 3 > $::env(REPORTS_DIR)/6_setup_slow.rpt
report_checks -path_delay min -corner fast -slack_max 0 -group_path_count 20 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 3 > $::env(REPORTS_DIR)/6_hold_fast.rpt
report_checks -path_delay max -corner slow -path_group asynchronous -group_path_count 5 \
  -endpoint_path_count 1 -fields {fanout cap slew} -digits 3 > $::env(REPORTS_DIR)/6_recovery_slow.rpt
report_checks -path_delay min -corner fast -path_group asynchronous -group_path_count 5 \
  -endpoint_path_count 1 -fields {fanout cap slew} -digits 3 > $::env(REPORTS_DIR)/6_removal_fast.rpt
