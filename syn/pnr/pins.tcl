# The dj_out macros stand in two columns across the left and right edges, and their Metal3
# blockage leaves a pin in front of a macro pair no way into the core but around the pair.
# Those spans of both side edges take no pins, so the side pins enter the cell bands
# between the pairs. The dj_llrin macros stand in the same columns.
if {$::env(DESIGN_NAME) in {dj_out dj_llrin}} {
  # the placement blockages are the macros with their halos
  set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
  set spans {}
  foreach blockage [[ord::get_db_block] getBlockages] {
    set box [$blockage getBBox]
    lappend spans [list [expr {[$box yMin] / double($dbu)}] [expr {[$box yMax] / double($dbu)}]]
  }

  # merge the spans of each back-to-back pair
  set merged {}
  foreach span [lsort -real -index 0 $spans] {
    lassign $span low high
    if {[llength $merged] > 0 && $low <= [lindex $merged end 1]} {
      lset merged end 1 [expr {max($high, [lindex $merged end 1])}]
    } else {
      lappend merged [list $low $high]
    }
  }

  set excludes {}
  foreach span $merged {
    lassign $span low high
    foreach edge {left right} {
      lappend excludes -exclude [format "%s:%.2f-%.2f" $edge $low $high]
    }
  }
  puts "$::env(DESIGN_NAME) pin exclusions $excludes"
  set ::env(PLACE_PINS_ARGS) [concat [env_var_or_empty PLACE_PINS_ARGS] $excludes]
  return
}

# clock pin alone in the middle of the bottom edge
lassign [ord::get_die_area] x0 y0 x1 y1
set pitch 0.42
set x [expr {round(($x0 + $x1) / 2.0 / $pitch) * $pitch}]
place_pin -pin_name clk_i -layer $::env(IO_PLACER_V) -location [list $x $y0] -force_to_die_boundary
set ::env(PLACE_PINS_ARGS) [concat [env_var_or_empty PLACE_PINS_ARGS] \
  -exclude bottom:[expr {$x - 5.0}]-[expr {$x + 5.0}]]
