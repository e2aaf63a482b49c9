# Worst path of each named leg of one routed DMA sub-unit at the slow corner, or
# its earliest output change at the fast corner

foreach lib $::env(PATH_LIBS) {
  read_liberty $lib
}
set unit $::env(PATH_UNIT)
set base $::env(PATH_BASE)
read_verilog $base/6_final.v
link_design $unit
read_spef $base/6_final.spef
read_sdc $base/6_1_fill.sdc

# At the fast corner: the earliest change at any output, with its start
if {$::env(PATH_LEGS) eq "outputs"} {
  set path_end [lindex [find_timing_paths -to [all_outputs] -path_delay min] 0]
  set points [get_property $path_end points]
  set start [get_full_name [get_property $path_end startpoint]]
  puts [format "earliest %.1f %s" [get_property [lindex $points end] arrival] $start]
  exit
}

# One line per leg: name, arrival at its end and slack, in ps
foreach leg $::env(PATH_LEGS) {
  lassign [split $leg :] name from to
  set args {}
  if {$from ne "-"} {
    lappend args -from [get_ports $from]
  }
  if {$to ne "-"} {
    lappend args -to [get_ports $to]
  }
  set ends [find_timing_paths {*}$args -path_delay max]
  if {[llength $ends] == 0} {
    puts "leg $name none"
    continue
  }
  set path_end [lindex $ends 0]
  set points [get_property $path_end points]
  set arrival [get_property [lindex $points end] arrival]
  puts [format "leg %s %.1f %.1f" $name $arrival [get_property $path_end slack]]
}
