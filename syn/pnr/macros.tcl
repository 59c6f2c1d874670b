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

# The macro placer leaves this fence and sets the 28 code-table macros of dj_codetab_ram
# against the core edges, where the nets of the edge pins can cross them only on Metal5.
# Those macros are placed here in three columns in the middle of the core instead. The
# pins of a macro lie along one long side, so two macros are stacked with their pin
# sides facing a shared channel, and the pin-free sides of neighbouring pairs meet.
if {$::env(DESIGN_NAME) eq "dj_codetab_ram"} {
  set pin_channel 100.0
  set back_gap 1.0
  set column_gap 160.0

  set macros [dict create]
  foreach inst [[ord::get_db_block] getInsts] {
    if {![[$inst getMaster] isBlock]} continue
    set name [$inst getName]
    regsub -all {\\} $name {} plain
    if {[regexp {^u_(gen|dense|shift)_ram\.g_macros\.g_row\[(\d+)\]\.g_col\[(\d+)\]} $plain -> ram row col]} {
      dict set macros $ram,$row,$col $inst
    }
  }
  if {[dict size $macros] != 28} {
    error "expected 28 macros in dj_codetab_ram, found [dict size $macros]"
  }

  proc macro_height {inst} {
    set master [$inst getMaster]
    return [expr {[$master getHeight] / double([[ord::get_db_tech] getDbUnitsPerMicron])}]
  }

  # Each column is a list from the bottom up of single macros, whose pins face down,
  # and of pairs, whose pins face each other.
  proc column_height {column} {
    global pin_channel back_gap
    set height 0.0
    foreach group $column {
      foreach inst $group {
        set height [expr {$height + [macro_height $inst]}]
      }
      if {[llength $group] == 2} {
        set height [expr {$height + $pin_channel}]
      }
    }
    return [expr {$height + ([llength $column] - 1) * $back_gap}]
  }

  # lower left corner on the 5 nm grid
  proc place_at {inst x y orient} {
    set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
    set grid [expr {$dbu / 200}]
    $inst setOrient $orient
    $inst setLocation [expr {round($x * $dbu / $grid) * $grid}] [expr {round($y * $dbu / $grid) * $grid}]
    $inst setPlacementStatus FIRM
  }

  proc place_column {column x core_ly core_uy} {
    global pin_channel back_gap
    set y [expr {($core_ly + $core_uy - [column_height $column]) / 2.0}]
    foreach group $column {
      if {[llength $group] == 1} {
        set inst [lindex $group 0]
        place_at $inst $x $y R0
        set y [expr {$y + [macro_height $inst] + $back_gap}]
      } else {
        lassign $group lower upper
        place_at $lower $x $y MX
        set y [expr {$y + [macro_height $lower] + $pin_channel}]
        place_at $upper $x $y R0
        set y [expr {$y + [macro_height $upper] + $back_gap}]
      }
    }
  }

  # generator columns pair the two macro rows of one word column
  set left [list [list [dict get $macros gen,0,3]]]
  set middle [list [list [dict get $macros gen,1,3]]]
  foreach col {0 1 2} {
    lappend left [list [dict get $macros gen,0,$col] [dict get $macros gen,1,$col]]
  }
  foreach col {4 5 6} {
    lappend middle [list [dict get $macros gen,0,$col] [dict get $macros gen,1,$col]]
  }

  # dense and shift macros share the third column
  set right {}
  foreach col {0 2 4 6} {
    lappend right [list [dict get $macros dense,0,$col] [dict get $macros dense,0,[expr {$col + 1}]]]
  }
  foreach col {0 2 4} {
    lappend right [list [dict get $macros shift,0,$col] [dict get $macros shift,0,[expr {$col + 1}]]]
  }

  set width [expr {[[[dict get $macros gen,0,0] getMaster] getWidth] / double($dbu)}]
  set x [expr {($core_lx + $core_ux - 3 * $width - 2 * $column_gap) / 2.0}]
  foreach column [list $left $middle $right] {
    place_column $column $x $core_ly $core_uy
    set x [expr {$x + $width + $column_gap}]
  }
}

# x aligned so that the Metal2 pins of the macros lie on their tracks
proc dj_align_x {x dbu} {
  set pitch 420
  set phase 200
  set units [expr {round($x * $dbu)}]
  return [expr {($units - $phase + $pitch - 1) / $pitch * $pitch + $phase}]
}

# a macro placed and locked at database units, with the halo the macro placer would leave
# around it, since the placer skips locked macros
proc dj_place_locked {name x_units y_units orient halo_x halo_y} {
  set block [ord::get_db_block]
  set core [ord::get_db_core]
  set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
  place_macro -macro_name $name \
    -location [list [expr {$x_units / double($dbu)}] [expr {$y_units / double($dbu)}]] \
    -orientation $orient -exact
  set inst [$block findInst $name]
  $inst setPlacementStatus LOCKED
  set box [$inst getBBox]
  odb::dbBlockage_create $block \
    [expr {max([$core xMin], [$box xMin] - round($halo_x * $dbu))}] \
    [expr {max([$core yMin], [$box yMin] - round($halo_y * $dbu))}] \
    [expr {min([$core xMax], [$box xMax] + round($halo_x * $dbu))}] \
    [expr {min([$core yMax], [$box yMax] + round($halo_y * $dbu))}]
}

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
        dj_place_locked $name $column_units $row_units $orient $halo_x $halo_y
        incr index
        set y [expr {$y + $height + 2 * $halo_y}]
      }
      set y [expr {$y - 2 * $halo_y + $inner}]
    }
  }
}

# The macro placer finds no arrangement for the 12 macros of the 16-lane dj_llrin, so they
# are placed here in two columns of back-to-back pairs as in dj_out, the left column holding
# RAMs 0 and 1 and the right one RAMs 2 and 3. The write data of a word column goes to all
# four RAMs, so the pin edges of one word column face the same band of cells in both
# columns. The last word column, which is only partly used, faces the outer bands.
if {$::env(DESIGN_NAME) eq "dj_llrin"} {
  lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
  set macros [dict create]
  foreach inst [[ord::get_db_block] getInsts] {
    if {![[$inst getMaster] isBlock]} continue
    regsub -all {\\} [$inst getName] {} plain
    if {![regexp {^g_ram\[(\d+)\]\.u_ram\.g_macros\.g_row\[0\]\.g_col\[(\d+)\]} $plain -> ram col]} {
      error "dj_llrin macro $plain is not in one row of a RAM"
    }
    dict set macros $ram,$col [$inst getName]
  }
  set word_cols [expr {[dict size $macros] / 4}]
  if {$word_cols < 2 || [dict size $macros] != 4 * $word_cols} {
    error "dj_llrin macro placement expects 4 RAMs of 2 or more macros, found [dict size $macros] macros"
  }
  set master [[[ord::get_db_block] findInst [dict get $macros 0,0]] getMaster]
  set width [expr {[$master getWidth] / double($dbu)}]
  set height [expr {[$master getHeight] / double($dbu)}]

  # each column from the bottom up, lower and upper macro of every pair
  proc dj_llrin_column {macros lower upper word_cols} {
    set last [expr {$word_cols - 1}]
    set column [list [dict get $macros $lower,$last]]
    for {set col 0} {$col < $last} {incr col} {
      lappend column [dict get $macros $lower,$col] [dict get $macros $upper,$col]
    }
    lappend column [dict get $macros $upper,$last]
    return $column
  }

  set pair [expr {2 * $height + 2 * $halo_y}]
  set spare [expr {$::env(RTLMP_FENCE_UY) - $::env(RTLMP_FENCE_LY) - $word_cols * $pair}]
  if {$spare < 0} {
    error "dj_llrin macro columns do not fit the fence"
  }
  set outer [expr {0.1 * $spare}]
  set inner [expr {0.8 * $spare / ($word_cols - 1)}]

  # rows on the row grid
  set row_height [[[lindex [[ord::get_db_block] getRows] 0] getSite] getHeight]
  set columns [list \
    [dj_align_x $::env(RTLMP_FENCE_LX) $dbu] [dj_llrin_column $macros 0 1 $word_cols] \
    [expr {[dj_align_x [expr {$::env(RTLMP_FENCE_UX) - $width}] $dbu] - 420}] \
    [dj_llrin_column $macros 2 3 $word_cols]]

  # The upper macro of a pair sits a whole number of rows above the lower one, just under
  # two halos, so that their halos overlap and leave no room for a side pin between them.
  set pair_rows [expr {int(($height + 2 * $halo_y) * $dbu / $row_height)}]
  foreach {column_units column} $columns {
    set y [expr {$::env(RTLMP_FENCE_LY) + $outer}]
    foreach {lower upper} $column {
      set row_units [expr {[$core yMin] + round(($y * $dbu - [$core yMin]) / $row_height) * $row_height}]
      foreach name [list $lower $upper] orient {R0 MX} {
        dj_place_locked $name $column_units $row_units $orient $halo_x $halo_y
        set row_units [expr {$row_units + $pair_rows * $row_height}]
      }
      set y [expr {$row_units / double($dbu) - $pair_rows * $row_height / double($dbu) + $height + $inner}]
    }
  }

  # The area check of the macro placer counts a macro both as an instance and under its
  # halo blockage, which overfills the fence, so the fence is opened to the whole core. No
  # macro is left for the placer to move.
  set ::env(RTLMP_FENCE_LX) $core_lx
  set ::env(RTLMP_FENCE_LY) $core_ly
  set ::env(RTLMP_FENCE_UX) $core_ux
  set ::env(RTLMP_FENCE_UY) $core_uy
}
