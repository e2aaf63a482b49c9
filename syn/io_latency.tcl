# Late port delays after the clock tree
# The budgets of mk_engine.sdc count from the clock at the registers, so the
# virtual clock of the late port delays takes the mean delay of the new tree
# to the registers' clock pins. Without it every output would pay the unit's
# whole tree (100 to 680 ps at the slow corner) out of the sender's 300 ps.

set clock_pins [all_registers -clock_pins]
set total 0.0
set count 0
foreach pin $clock_pins {
  set arrival [get_property $pin arrival_max_rise]
  if {$arrival ne "" && $arrival ne "INF" && $arrival ne "-INF"} {
    set total [expr {$total + $arrival}]
    incr count
  }
}
if {![llength $clock_pins]} {
  # A unit of selects alone has no tree, and every path runs from port to port
  puts "port clock clk_io: no registers, so no source latency"
} elseif {$count == 0} {
  error "no register clock pin has an arrival, so the port clock cannot follow the tree"
} else {
  set latency [expr {$total / $count}]
  set_clock_latency -source $latency [get_clocks clk_io]
  puts [format "port clock clk_io: source latency %.1f ps, the mean over %d register clock pins" $latency $count]
}

# Units with their own hold repair after the clock tree
if {[info exists ::env(HOLD_CTS_TCL)] && $::env(HOLD_CTS_TCL) ne ""} {
  source $::env(HOLD_CTS_TCL)
}
