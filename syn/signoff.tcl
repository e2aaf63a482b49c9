# Sign-off figures of the routed block, one named line each, for the report script

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set fh [open $::env(REPORTS_DIR)/signoff.rpt w]

# Cells and area, without fillers, decaps and taps
set physical_only [find_physical_only_masters]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_SPACER CORE_WELLTAP}
      || [lsearch -exact $physical_only [$master getName]] >= 0} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
puts $fh [format "cells %d" $cells]
puts $fh [format "macros %d" $macros]
puts $fh [format "area_um2 %.1f" $area]

# Signal nets with two or more pins, and those of them without wires
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $fh [format "nets %d" $nets]
puts $fh [format "unrouted %d" $unrouted]

# Worst setup and hold slack at each corner, in ps, over every path group
# (clock and asynchronous checks alike)
foreach corner $::env(CORNERS) {
  foreach {kind delay} {setup max hold min} {
    set worst none
    foreach path [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1] {
      set slack [get_property $path slack]
      if {$worst eq "none" || $slack < $worst} {
        set worst $slack
      }
    }
    if {$worst eq "none"} {
      puts $fh [format "%s_%s none" $kind $corner]
    } else {
      puts $fh [format "%s_%s %.1f" $kind $corner $worst]
    }
  }
}

# Design rules of the final layout, fill included, checked again by the router
set drc_file $::env(REPORTS_DIR)/6_signoff_drc.rpt
drt::check_drc -output_file $drc_file
set drc missing
if {[file exists $drc_file]} {
  set drc 0
  set drc_fh [open $drc_file]
  foreach line [split [read $drc_fh] "\n"] {
    if {[regexp {^\s*violation type} $line]} {
      incr drc
    }
  }
  close $drc_fh
}
puts $fh "drc $drc"

# Ports without an early or a late delay, as the timer's check lists them, one
# indented line each (a message with no list counts once a line)
set ports_file $::env(REPORTS_DIR)/6_port_delays.rpt
check_setup -verbose -no_input_delay -no_output_delay > $ports_file
set unconstrained missing
if {[file exists $ports_file]} {
  set listed 0
  set other 0
  set ports_fh [open $ports_file]
  foreach line [split [read $ports_fh] "\n"] {
    if {[regexp {^\s+\S} $line]} {
      incr listed
    } elseif {[string trim $line] ne ""} {
      incr other
    }
  }
  close $ports_fh
  set unconstrained [expr {$listed > 0 ? $listed : $other}]
}
puts $fh "unconstrained_ports $unconstrained"
close $fh
