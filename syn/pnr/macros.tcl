# The macros are fenced away from every edge, so that the pins keep a channel of standard
# cells and routing between them and the nearest macro. The channel is a twentieth of the
# core side and at least 60 um.
set core [ord::get_db_core]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set core_lx [expr {[$core xMin] / double($dbu)}]
set core_ly [expr {[$core yMin] / double($dbu)}]
set core_ux [expr {[$core xMax] / double($dbu)}]
set core_uy [expr {[$core yMax] / double($dbu)}]
set channel_x [expr {max(60.0, 0.05 * ($core_ux - $core_lx))}]
set channel_y [expr {max(60.0, 0.05 * ($core_uy - $core_ly))}]

set ::env(RTLMP_FENCE_LX) [expr {$core_lx + $channel_x}]
set ::env(RTLMP_FENCE_UX) [expr {$core_ux - $channel_x}]
set ::env(RTLMP_FENCE_LY) [expr {$core_ly + $channel_y}]
set ::env(RTLMP_FENCE_UY) [expr {$core_uy - $channel_y}]
puts "macro fence $::env(RTLMP_FENCE_LX) $::env(RTLMP_FENCE_LY) $::env(RTLMP_FENCE_UX) $::env(RTLMP_FENCE_UY) um"

# The macro placer set two dj_out macros with their pin edges facing across a channel of
# two halos, where no cell fits, so every pin net ran to the ends of that channel and global
# routing overflowed there. The 12 macros are therefore placed here in two columns of three
# back-to-back pairs, so that each pin edge faces a band of cells, and locked for the placer.
if {$::env(DESIGN_NAME) eq "dj_out"} {
  lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
  set macros {}
  foreach inst [[ord::get_db_block] getInsts] {
    if {[[$inst getMaster] isBlock]} {
      lappend macros [$inst getName]
    }
  }
  set macros [lsort -dictionary $macros]
  if {[llength $macros] != 12} {
    error "dj_out macro placement expects 12 macros, found [llength $macros]"
  }
  set master [[[ord::get_db_block] findInst [lindex $macros 0]] getMaster]
  set width [expr {[$master getWidth] / double($dbu)}]
  set height [expr {[$master getHeight] / double($dbu)}]

  # pairs separated by two halos, pin bands between pairs four times the outer ones
  set pair [expr {2 * $height + 2 * $halo_y}]
  set spare [expr {$::env(RTLMP_FENCE_UY) - $::env(RTLMP_FENCE_LY) - 3 * $pair}]
  if {$spare < 0} {
    error "dj_out macro columns do not fit the fence"
  }
  set outer [expr {0.1 * $spare}]
  set inner [expr {0.4 * $spare}]

  # x aligned so that the Metal2 pins of the macros lie on their tracks
  proc dj_align_x {x dbu} {
    set pitch 420
    set phase 200
    set units [expr {round($x * $dbu)}]
    return [expr {($units - $phase + $pitch - 1) / $pitch * $pitch + $phase}]
  }
  set column_x [list [dj_align_x $::env(RTLMP_FENCE_LX) $dbu] \
    [expr {[dj_align_x [expr {$::env(RTLMP_FENCE_UX) - $width}] $dbu] - 420}]]

  # y on the row grid, because an off-grid macro leaves the Metal5 stripes off its pins
  set row_height [[lindex [[ord::get_db_block] getRows] 0] getSite]
  set row_height [$row_height getHeight]
  set index 0
  foreach column_units $column_x {
    set y [expr {$::env(RTLMP_FENCE_LY) + $outer}]
    for {set pair_index 0} {$pair_index < 3} {incr pair_index} {
      foreach orient {R0 MX} {
        set name [lindex $macros $index]
        set row_units [expr {[$core yMin] + round(($y * $dbu - [$core yMin]) / $row_height) * $row_height}]
        place_macro -macro_name $name \
          -location [list [expr {$column_units / double($dbu)}] [expr {$row_units / double($dbu)}]] \
          -orientation $orient -exact
        set inst [[ord::get_db_block] findInst $name]
        $inst setPlacementStatus LOCKED

        # halo as the macro placer would leave it, since it skips locked macros
        set box [$inst getBBox]
        odb::dbBlockage_create [ord::get_db_block] \
          [expr {max([$core xMin], [$box xMin] - round($halo_x * $dbu))}] \
          [expr {max([$core yMin], [$box yMin] - round($halo_y * $dbu))}] \
          [expr {min([$core xMax], [$box xMax] + round($halo_x * $dbu))}] \
          [expr {min([$core yMax], [$box yMax] + round($halo_y * $dbu))}]
        incr index
        set y [expr {$y + $height + 2 * $halo_y}]
      }
      set y [expr {$y - 2 * $halo_y + $inner}]
    }
  }
}
