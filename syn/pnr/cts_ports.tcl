source [file join [file dirname [info script]] reset.tcl]
source [file join [file dirname [info script]] clock_latency.tcl]

# The latency balancer evens out the register tree against the latest gated trees at the
# slow corner with a chain of clock buffers, while those gated trees span the die on long
# wires. At the fast corner the register tree then runs about 0.3 ns ahead of the latency
# figure, and hold repair leaves outputs of the flop class failing. Each flop behind such
# an output gets a chain of small buffers in front of its clock pin, which splits its own
# slack evenly between hold at the fast corner and setup at the slow corner.
# dj_mexch sends its minima from flops placed by their inputs, up to 0.34 ns ahead of the
# latest flop of its tree at the fast corner, and routing took 0.18 ns more hold from them
set ::port_clock_ports [dict get {
  dj_part  {hd_we_o hd_buf_o hd_col_o hd_data_o flip_slot_o flip_last_o x_valid_o x_slot_o x_full_o}
  dj_mexch {min1_o min2_o owner_o}
} $::env(DESIGN_NAME)]
set ::port_clock_cell sg13g2_buf_1
set ::port_clock_hold 0.15
# clock shift of one stage, as measured after clock tree synthesis of dj_part
set ::port_clock_fast 0.042
set ::port_clock_slow 0.102

proc port_clock_slack {pin delay scene {ports {}}} {
  if {[llength $ports] > 0} {
    set paths [find_timing_paths -from $pin -to $ports -path_delay $delay -scenes $scene \
      -group_path_count 1 -endpoint_path_count 1]
  } else {
    set paths [find_timing_paths -from $pin -path_delay $delay -scenes $scene \
      -group_path_count 1 -endpoint_path_count 1]
  }
  set slack 1e9
  foreach path $paths {
    set slack [expr {min($slack, [get_property $path slack])}]
  }
  return $slack
}

proc port_clock_delay {} {
  global port_clock_ports port_clock_cell port_clock_hold port_clock_fast port_clock_slow
  estimate_parasitics -placement

  # every flop that launches an output of the flop class, with its slack on both sides
  set outputs {}
  foreach name $port_clock_ports {
    lappend outputs {*}[get_ports -regexp "${name}(\\\[.*\\\])?"]
  }
  set plan {}
  foreach start [get_fanin -to $outputs -startpoints_only -flat] {
    if {[get_property $start is_port]} continue
    set hold [port_clock_slack $start min fast $outputs]
    if {$hold >= $port_clock_hold} continue
    set setup [expr {min([port_clock_slack $start max slow], [port_clock_slack $start max slow $outputs])}]
    set need [expr {int(ceil(($port_clock_hold - $hold) / $port_clock_fast))}]
    set even [expr {int(floor(($setup - $hold) / ($port_clock_fast + $port_clock_slow)))}]
    set count [expr {max(0, min($need, $even))}]
    puts "port clock [get_full_name $start] hold $hold setup $setup buffers $count"
    if {$count > 0} {
      lappend plan [list $start $count]
    }
  }

  # the figure of the tree itself, which the chains below overtake at the slow corner
  write_clock_latency 4_clock_latency_tree.rpt

  set index 0
  foreach entry $plan {
    lassign $entry pin count
    lassign [[sta::sta_to_db_inst [get_cells -of_objects $pin]] getLocation] x y
    set location [list [ord::dbu_to_microns $x] [ord::dbu_to_microns $y]]
    for {set stage 0} {$stage < $count} {incr stage} {
      insert_buffer -buffer_cell $port_clock_cell -load_pins $pin -location $location \
        -buffer_name "port_clock_${index}_$stage" -net_name "port_clock_net_${index}_$stage"
    }
    incr index
  }
}

# the chains go in before the hold repair of the clock tree step
rename clock_tree_synthesis clock_tree_synthesis_tree
proc clock_tree_synthesis {args} {
  clock_tree_synthesis_tree {*}$args
  port_clock_delay
}
