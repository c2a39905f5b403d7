# Unit port delays

# Set the delays of every port
# A path between two units is shared evenly, so an input arrives after the
# sending unit's half of the period and an output must leave in this unit's
# half. The reset is timed like data, because it comes from the synchronizer
# flop in the top and its tree is built in the unit.
#
# A port that carries a port of the build, under the same name, is timed
# against the clock port as in the block constraints: an input of the build
# arrives at 600 ps, and an output of the build leaves 600 ps before the
# edge, or at half the period when another unit also reads it. A unit that
# reads an output of the build takes it at half the period. Other ports are
# timed against the reference pin once the clock tree is built, because the
# flops of a neighbouring unit hang on the same balanced tree of the build.
# Minimum and maximum delays of a port share their reference, which OpenSTA
# keeps once per port and clock edge.
#
# Hold takes a neighbour's flop driving an input directly, 60 ps after its
# clock, and an output that must hold 10 ps past the 50 ps uncertainty, so
# that the two ends of a path between units meet.
proc sk_port_delays {{reference ""}} {
  set half [expr {[get_property [get_clocks clk] period] / 2}]
  set block_delay 600
  set tree_reference {}
  if {$reference ne ""} {
    set tree_reference [list -reference_pin $reference]
  }

  unset_input_delay [all_inputs]
  unset_output_delay [all_outputs]
  foreach port [concat [all_inputs] [all_outputs]] {
    set name [regsub {\[[0-9]+\]$} [get_full_name $port] ""]
    if {$name eq "clk"} {
      continue
    }
    set port_reference $tree_reference
    if {[get_property $port direction] eq "input"} {
      set delay $half
      if {$name in $::env(SK_BLOCK_INPUTS) && $name ne "rst_n"} {
        set delay $block_delay
        set port_reference {}
      } elseif {$name in $::env(SK_BLOCK_OUTPUTS)} {
        set port_reference {}
      }
      set_input_delay -clock clk -max $delay {*}$port_reference $port
      set_input_delay -clock clk -min 60 {*}$port_reference -add_delay $port
    } else {
      set delay $half
      if {$name in $::env(SK_BLOCK_OUTPUTS)} {
        if {$name ni $::env(SK_SHARED_OUTPUTS)} {
          set delay $block_delay
        }
        set port_reference {}
      }
      set_output_delay -clock clk -max $delay {*}$port_reference $port
      set_output_delay -clock clk -min -10 {*}$port_reference -add_delay $port
    }
  }
}

# Find the flop whose clock pin times the ports after the clock tree
# It is the unit's own flop of median slow-corner latency. The RAM macros and
# units kept as macros have trees of their own and are left out, and a unit
# without flops of its own keeps the clock port.
proc sk_port_reference {} {
  set pins {}
  foreach pin [all_registers -clock_pins] {
    if {[[[[sta::sta_to_db_pin $pin] getInst] getMaster] isBlock]} {
      continue
    }
    lappend pins [list [get_property $pin arrival_max_rise] $pin]
  }
  if {[llength $pins] == 0} {
    puts "port delays: no flop of its own, ports stay at the clock port"
    return ""
  }
  set pins [lsort -real -index 0 $pins]
  set middle [lindex $pins [expr {[llength $pins] / 2}]]
  puts "port delays: reference [get_full_name [lindex $middle 1]],\
    slow-corner latency [lindex [lindex $pins 0] 0] to [lindex [lindex $pins end] 0]"
  return [lindex $middle 1]
}
