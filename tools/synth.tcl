# gatesyn script: synth.tcl TOP OUTDIR SDC FILELIST [NAME=VALUE ..]
# Libraries come from SYN_LIBS, barred cells from SYN_DONT_USE, threads from SYN_THREADS.

lassign $argv top out sdc flist
set params [lrange $argv 4 end]

# File list: -f, +incdir+, -G and sources, paths from the current folder
proc read_list {path} {
  set words {}
  set fh [open $path]
  foreach line [split [read $fh] "\n"] {
    regsub {//.*$} $line {} line
    foreach word $line {
      if {[string match -f $word]} { continue }
      if {[string match *.f $word]} {
        lappend words {*}[read_list $word]
      } else {
        lappend words $word
      }
    }
  }
  close $fh
  return $words
}

# SYN_MACRO_LIBS names the RAM macros' Liberty files; without them the RAM wrappers stay black boxes
set macro_libs [expr {[info exists env(SYN_MACRO_LIBS)] ? $env(SYN_MACRO_LIBS) : ""}]
set sources {}
set options [list -top $top -ignore_assertions]
if {$macro_libs eq ""} {
  lappend options -blackbox mk_ram_sp -blackbox mk_ram_2p
}
foreach word [read_list $flist] {
  if {[regexp {^\+incdir\+(.*)$} $word -> dir]} {
    lappend options -include $dir
  } elseif {[regexp {^\+define\+(.*)$} $word -> define]} {
    lappend options -define $define
  } elseif {[regexp {^-G(.*)$} $word -> param]} {
    lappend options -parameter $param
  } else {
    lappend sources $word
  }
}
foreach param $params {
  lappend options -parameter $param
}

# The flow's limit: an inferred memory over 4,096 bits stops the run, because it belongs behind a RAM wrapper
set_memory_limit [expr {[info exists env(SYN_MEMORY_MAX_BITS)] ? $env(SYN_MEMORY_MAX_BITS) : 4096}]
set_thread_count [expr {[info exists env(SYN_THREADS)] ? $env(SYN_THREADS) : 8}]
foreach lib [concat $env(SYN_LIBS) $macro_libs] {
  read_liberty $lib
}
set_dont_use -quiet $env(SYN_DONT_USE)

# SYN_KEEP names modules that stay apart with the ports of the text, each built once, so each can be proved alone
if {[info exists env(SYN_KEEP)] && $env(SYN_KEEP) ne ""} {
  set_keep_hierarchy -ports {*}$env(SYN_KEEP)
}
read_rtl {*}$options $sources
set_design_rules -same_polarity
read_sdc $sdc

# SYN_STAGES keeps the steps for the equivalence checker's hints
if {[info exists env(SYN_STAGES)] && $env(SYN_STAGES) ne ""} {
  synthesize -stages $env(SYN_STAGES)
} else {
  synthesize
}

file mkdir $out
write_netlist $out/$top.v
report_checks -path_count 5 > $out/timing.rpt
report_cell_usage > $out/cells.rpt
report_results > $out/results.rpt
report_estimate > $out/estimate.rpt

# One line for the make target to check and print
set cells 0
set boxes 0
set area 0.0
foreach cell [get_cells *] {
  set cell_area [get_property $cell area]
  if {$cell_area eq ""} {
    incr boxes
  } else {
    incr cells
    set area [expr {$area + $cell_area}]
  }
}
set fh [open $out/summary.txt w]
puts $fh [format "top %s cells %d boxes %d area %.1f wns %.1f tns %.1f" $top $cells $boxes $area \
  [worst_slack -max] [total_negative_slack -max]]
close $fh
