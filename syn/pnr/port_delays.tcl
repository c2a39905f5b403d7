# Unit port delays

# Split the period at the unit boundary
# A path between two units is shared evenly, so each input arrives after the
# sending unit's half of the period and each output must leave in this
# unit's half. The reset is timed like data, because it comes from the
# synchronizer flop in the top and its tree is built in the unit. A port
# that carries a port of the build, in the same direction and under the same
# name, connects straight to it and takes the 600 ps of the block
# constraints instead. Hold takes a neighbour's flop driving an input
# directly, 60 ps after its clock pin at the fast corner, and an output
# going straight into a neighbour's flop. Extra arguments, such as a
# reference pin, are passed to every delay.
proc sk_port_delays {args} {
  set clk_period [get_property [get_clocks clk] period]
  set block_delay 600
  set inputs [delete_from_list [all_inputs] [get_ports clk]]
  set outputs [all_outputs]
  set_input_delay -clock clk -max [expr {$clk_period / 2}] {*}$args $inputs
  set_output_delay -clock clk -max [expr {$clk_period / 2}] {*}$args $outputs
  foreach name $::env(SK_BLOCK_INPUTS) {
    foreach port [get_ports -quiet $name] {
      if {[get_property $port direction] eq "input" && $name ne "clk" && $name ne "rst_n"} {
        set_input_delay -clock clk -max $block_delay {*}$args $port
      }
    }
  }
  foreach name $::env(SK_BLOCK_OUTPUTS) {
    foreach port [get_ports -quiet $name] {
      if {[get_property $port direction] eq "output"} {
        set_output_delay -clock clk -max $block_delay {*}$args $port
      }
    }
  }
  set_input_delay -clock clk -min 60 {*}$args $inputs
  set_output_delay -clock clk -min 0 {*}$args $outputs
}

# Find the flop whose clock pin times the ports after the clock tree
# A neighbouring unit's flops hang on the same balanced tree of the build,
# so the ports are launched and captured at the clock arrival of the unit's
# own flop of median slow-corner latency, at each corner. The RAM macros
# have a tree of their own and are left out.
proc sk_port_reference {} {
  set pins {}
  foreach pin [all_registers -clock_pins] {
    if {[[[[sta::sta_to_db_pin $pin] getInst] getMaster] isBlock]} {
      continue
    }
    lappend pins [list [get_property $pin arrival_max_rise] $pin]
  }
  if {[llength $pins] == 0} {
    error "port delays: no flop clock pin found"
  }
  set pins [lsort -real -index 0 $pins]
  set middle [lindex $pins [expr {[llength $pins] / 2}]]
  puts "port delays: reference [get_full_name [lindex $middle 1]],\
    slow-corner latency [lindex [lindex $pins 0] 0] to [lindex [lindex $pins end] 0]"
  return [lindex $middle 1]
}
