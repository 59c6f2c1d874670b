source [file join [file dirname [info script]] reset.tcl]

# Placement repair buffers the reset net of dj_codetab as chains of small buffers, since the
# net is untimed until now, and the far end of a chain reached its 4,447 reset pins about 29 ns
# after the port. The chains are taken out here and replaced by a tree clustered by location,
# so that every pin sits a few levels below the port.
set ::reset_tree_leaf_cell sg13g2_buf_4
set ::reset_tree_cell sg13g2_buf_16
set ::reset_tree_leaf_pins 8
set ::reset_tree_leaf_span 100.0
set ::reset_tree_fanout 4

proc reset_tree_is_buffer {cell} {
  set lib_cell [get_lib_cells -of_objects $cell]
  return [expr {[llength $lib_cell] > 0 && [get_property $lib_cell is_buffer]}]
}

proc reset_tree_loads {net} {
  set loads {}
  foreach pin [get_pins -quiet -of_objects $net] {
    if {[get_property $pin direction] eq "input"} {
      lappend loads $pin
    }
  }
  return $loads
}

# centre of the instance of a pin in microns
proc reset_tree_point {pin} {
  set box [[sta::sta_to_db_inst [get_cells -of_objects $pin]] getBBox]
  return [list [ord::dbu_to_microns [expr {([$box xMin] + [$box xMax]) / 2}]] \
            [ord::dbu_to_microns [expr {([$box yMin] + [$box yMax]) / 2}]]]
}

# recursive halving along the wider side until a group is small and close enough
proc reset_tree_split {items max_count max_span} {
  set xs {}
  set ys {}
  foreach item $items {
    lappend xs [lindex $item 1]
    lappend ys [lindex $item 2]
  }
  set xs [lsort -real $xs]
  set ys [lsort -real $ys]
  set width [expr {[lindex $xs end] - [lindex $xs 0]}]
  set height [expr {[lindex $ys end] - [lindex $ys 0]}]
  if {[llength $items] <= $max_count && max($width, $height) <= $max_span} {
    return [list $items]
  }
  set index [expr {$width >= $height ? 1 : 2}]
  set sorted [lsort -real -index $index $items]
  set half [expr {[llength $sorted] / 2}]
  return [concat [reset_tree_split [lrange $sorted 0 [expr {$half - 1}]] $max_count $max_span] \
            [reset_tree_split [lrange $sorted $half end] $max_count $max_span]]
}

# One buffer per group, set on the member nearest the group centre, which lies in a row
# rather than on a macro. Returns the input pins of the new buffers.
proc reset_tree_level {items max_count max_span cell level} {
  set inputs {}
  set index 0
  foreach group [reset_tree_split $items $max_count $max_span] {
    set sum_x 0.0
    set sum_y 0.0
    set pins {}
    foreach item $group {
      lappend pins [lindex $item 0]
      set sum_x [expr {$sum_x + [lindex $item 1]}]
      set sum_y [expr {$sum_y + [lindex $item 2]}]
    }
    set centre_x [expr {$sum_x / [llength $group]}]
    set centre_y [expr {$sum_y / [llength $group]}]
    set best {}
    set best_distance 1e30
    foreach item $group {
      set distance [expr {abs([lindex $item 1] - $centre_x) + abs([lindex $item 2] - $centre_y)}]
      if {$distance < $best_distance} {
        set best_distance $distance
        set best [lrange $item 1 2]
      }
    }
    set name "reset_tree_${level}_$index"
    insert_buffer -buffer_cell $cell -load_pins $pins -location $best \
      -buffer_name $name -net_name "${name}_net"
    set driver [get_pins -of_objects [get_nets -of_objects [lindex $pins 0]] -filter "direction == output"]
    lappend inputs [get_pins -of_objects [get_cells -of_objects $driver] -filter "direction == input"]
    incr index
  }
  return $inputs
}

proc reset_tree_build {} {
  global reset_tree_leaf_cell reset_tree_cell reset_tree_leaf_pins reset_tree_leaf_span
  global reset_tree_fanout

  # root is the net behind the input buffer of the port
  set port_net [get_nets rst_ni]
  set port_loads [reset_tree_loads $port_net]
  if {[llength $port_loads] != 1 || ![reset_tree_is_buffer [get_cells -of_objects $port_loads]]} {
    error "reset port of dj_codetab is not behind one input buffer"
  }
  set input_buffer [get_cells -of_objects $port_loads]
  set root_net [get_nets -of_objects [get_pins -of_objects $input_buffer -filter "direction == output"]]

  # every buffer below the root and the pins at the ends
  set chain {}
  set leaves {}
  set nets [list $root_net]
  while {[llength $nets] > 0} {
    set next {}
    foreach net $nets {
      foreach pin [reset_tree_loads $net] {
        set cell [get_cells -of_objects $pin]
        if {[reset_tree_is_buffer $cell]} {
          lappend chain $cell
          lappend next [get_nets -of_objects [get_pins -of_objects $cell -filter "direction == output"]]
        } else {
          lappend leaves $pin
        }
      }
    }
    set nets $next
  }
  puts "reset tree: [llength $chain] placement buffers removed, [llength $leaves] reset pins"
  set root [sta::sta_to_db_net $root_net]
  foreach pin $leaves {
    set iterm [sta::sta_to_db_pin $pin]
    if {[$iterm getNet] ne $root} {
      $iterm disconnect
      $iterm connect $root
    }
  }
  set chain_nets {}
  foreach cell $chain {
    set inst [sta::sta_to_db_inst $cell]
    foreach iterm [$inst getITerms] {
      set net [$iterm getNet]
      if {$net ne "NULL" && $net ne $root && [lsearch -exact $chain_nets $net] < 0} {
        lappend chain_nets $net
      }
    }
    odb::dbInst_destroy $inst
  }
  foreach net $chain_nets {
    if {[llength [$net getITerms]] == 0 && [llength [$net getBTerms]] == 0} {
      odb::dbNet_destroy $net
    }
  }

  set items {}
  foreach pin $leaves {
    lappend items [concat [list $pin] [reset_tree_point $pin]]
  }
  set inputs [reset_tree_level $items $reset_tree_leaf_pins $reset_tree_leaf_span $reset_tree_leaf_cell 0]
  set level 1
  set span [expr {4 * $reset_tree_leaf_span}]
  while {[llength $inputs] > $reset_tree_fanout} {
    puts "reset tree: level [expr {$level - 1}] has [llength $inputs] buffers"
    set items {}
    foreach pin $inputs {
      lappend items [concat [list $pin] [reset_tree_point $pin]]
    }
    set inputs [reset_tree_level $items $reset_tree_fanout $span $reset_tree_cell $level]
    set span [expr {2 * $span}]
    incr level
  }
  puts "reset tree: [llength $inputs] buffers at the top, $level levels"

  # long wires between the upper levels get repeaters, and every cell its size
  estimate_parasitics -placement
  repair_design_helper
}

reset_tree_build

# The register tree of dj_codetab reaches its flops between 1.9 and 2.9 ns at the fast corner
# (2.9 to 4.1 ns at the slow corner), because its branches detour around the three macro
# columns. The early flops fail hold at the output ports, whose budget counts from the latest
# flop, and the flops that write the macros run ahead of the macro clock pins. Every branch of
# the register tree that ends early therefore gets a chain of buffers in front of its buffer,
# as high in the tree as its whole subtree allows, until its latest flop meets the latest flop
# of the unit at the fast corner, where hold is repaired. A chain stage is slower against the
# tree at the slow corner, so the padded branches end up to 0.8 ns later there than the rest.
# The macro branches are left early.
set ::clock_pad_cell sg13g2_buf_4
# delay of one stage in a chain at the fast corner, as measured on this tree
set ::clock_pad_stage 0.062

proc clock_pad_driver {pin} {
  set net [get_nets -quiet -of_objects $pin]
  if {[llength $net] == 0} {
    return {}
  }
  return [get_pins -quiet -of_objects $net -filter "direction == output"]
}

# arrival at the slow corner (latest over the corners) and at the fast corner (earliest)
proc clock_pad_latency {pin corner} {
  set value [get_property $pin [expr {$corner eq "slow" ? "arrival_max_rise" : "arrival_min_rise"}]]
  if {![string is double -strict $value]} {
    return -1e9
  }
  return $value
}

proc clock_pad_chain {pin count tag} {
  global clock_pad_cell
  set cell [get_cells -of_objects $pin]
  lassign [[sta::sta_to_db_inst $cell] getLocation] x y
  set location [list [ord::dbu_to_microns $x] [ord::dbu_to_microns $y]]
  for {set stage 0} {$stage < $count} {incr stage} {
    insert_buffer -buffer_cell $clock_pad_cell -load_pins $pin -location $location \
      -buffer_name "clock_pad_${tag}_$stage" -net_name "clock_pad_net_${tag}_$stage"
  }
}

proc clock_pad_balance {} {
  estimate_parasitics -placement

  # tree of clock buffers above the flops, with the latest flop below each buffer
  set parent [dict create]
  set depth [dict create]
  set input_of [dict create]
  set latest [dict create]
  set macro_below [dict create]
  set target_slow -1e9
  set target_fast -1e9
  foreach pin [all_registers -clock_pins] {
    set is_macro [[[sta::sta_to_db_inst [get_cells -of_objects $pin]] getMaster] isBlock]
    set slow [clock_pad_latency $pin slow]
    set fast [clock_pad_latency $pin fast]
    if {!$is_macro} {
      set target_slow [expr {max($target_slow, $slow)}]
      set target_fast [expr {max($target_fast, $fast)}]
    }
    set path {}
    set load $pin
    while {1} {
      set driver [clock_pad_driver $load]
      if {[llength $driver] != 1} break
      set cell [get_cells -of_objects $driver]
      set inputs [get_pins -of_objects $cell -filter "direction == input"]
      if {[llength $inputs] != 1} break
      set node [get_full_name $cell]
      dict set input_of $node $inputs
      if {[llength $path] > 0} {
        dict set parent [lindex $path end] $node
      }
      lappend path $node
      if {$is_macro} {
        dict set macro_below $node 1
      } elseif {![dict exists $latest $node]} {
        dict set latest $node [list $slow $fast]
      } else {
        lassign [dict get $latest $node] node_slow node_fast
        dict set latest $node [list [expr {max($node_slow, $slow)}] [expr {max($node_fast, $fast)}]]
      }
      set load $inputs
    }
    # depth counted from the root
    set count [llength $path]
    foreach node $path {
      dict set depth $node $count
      incr count -1
    }
  }
  puts [format "clock pad: latest flop %.3f ns slow, %.3f ns fast" $target_slow $target_fast]

  set stage $::clock_pad_stage

  # chains from the root down, each less what its ancestors already add
  set nodes {}
  dict for {node value} $latest {
    lappend nodes [list $node [dict get $depth $node]]
  }
  set added [dict create]
  set total 0
  set index 0
  foreach entry [lsort -integer -index 1 $nodes] {
    set node [lindex $entry 0]
    set above 0
    if {[dict exists $parent $node] && [dict exists $added [dict get $parent $node]]} {
      set above [dict get $added [dict get $parent $node]]
    }
    set count 0
    if {![dict exists $macro_below $node]} {
      set fast [expr {[lindex [dict get $latest $node] 1] + $above * $stage}]
      set count [expr {max(0, int(round(($target_fast - $fast) / $stage)))}]
    }
    if {$count > 0} {
      clock_pad_chain [dict get $input_of $node] $count $index
      incr total $count
      incr index
    }
    dict set added $node [expr {$above + $count}]
  }
  puts "clock pad: $total buffers on $index branches"
}

# the chains go in ahead of the repair of the clock tree step
rename clock_tree_synthesis codetab_clock_tree_synthesis
proc clock_tree_synthesis {args} {
  codetab_clock_tree_synthesis {*}$args
  clock_pad_balance
}
