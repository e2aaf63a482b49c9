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

# SYN_CACHE keeps each module's build, so a later run takes those whose text and neighbours are the same
if {[info exists env(SYN_CACHE)] && $env(SYN_CACHE) ne ""} {
  file mkdir $env(SYN_CACHE)
  set_build_cache $env(SYN_CACHE)
}

read_rtl {*}$options $sources
set_design_rules -same_polarity

# The constraints pick each unit's split budgets by the flow's DESIGN_NAME
set env(DESIGN_NAME) $top
read_sdc $sdc

set synth_options {}

# SYN_STAGES keeps the steps for the equivalence checker's hints
if {[info exists env(SYN_STAGES)] && $env(SYN_STAGES) ne ""} {
  lappend synth_options -stages $env(SYN_STAGES)
}
synthesize {*}$synth_options

file mkdir $out
write_netlist $out/$top.v
report_checks -path_count 5 > $out/timing.rpt
report_cell_usage > $out/cells.rpt
report_results > $out/results.rpt
report_estimate -path_count 4 > $out/estimate.rpt
if {[info exists env(SYN_CACHE)] && $env(SYN_CACHE) ne ""} {
  report_cache > $out/cache.txt
}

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

# SYN_UNIT_REPORTS: the worst path inside each kept module (once for each module) and the worst path
# that leaves each kept instance for any register (paths.txt lists the reports, by their names in the
# output folder)
if {[info exists env(SYN_UNIT_REPORTS)] && $env(SYN_UNIT_REPORTS)} {
  set module_of [dict create]
  set nets_of [dict create]
  set fh [open $out/$top.v]
  set in_top 0
  set inst ""
  while {[gets $fh line] >= 0} {
    if {[regexp "^module $top\\(" $line]} {
      set in_top 1
    } elseif {$in_top && [regexp {^  (mk_\S+) \\?(\S+) +\($} $line -> module inst]} {
      dict set module_of $inst $module
    } elseif {$in_top && $inst ne "" && [string match "    .*" $line]} {
      dict lappend nets_of $inst {*}[regexp -all -inline {\m_[0-9]+_\M} $line]
    } elseif {$in_top && $line eq "  );"} {
      set inst ""
    } elseif {$in_top && $line eq "endmodule"} {
      break
    }
  }
  close $fh

  # Paths start and end at registers and RAM boxes, so only those are listed
  set around {}
  set members [dict create]
  foreach cell [get_cells *] {
    if {![regexp {^(DFF|ASYNC_DFF|DHL|DLL|mk_ram)} [get_property $cell ref_name]]} {
      continue
    }
    set name [get_full_name $cell]
    set slash [string first / $name]
    set inst [string range $name 0 [expr {$slash - 1}]]
    if {$slash > 0 && [dict exists $module_of $inst]} {
      dict lappend members $inst $cell
    } else {
      lappend around $cell
    }
  }

  file mkdir $out/paths
  set list [open $out/paths.txt w]
  set registers [concat $around {*}[dict values $members]]
  set done {}
  dict for {inst cells} $members {
    set module [dict get $module_of $inst]
    set name [regsub {__(net[0-9]+|[0-9a-f]+)$} $module {}]
    set file [string map {[ _ ] _ . _} $inst]

    # The pins outside the unit on its port nets: every path that leaves the unit passes one
    set outside {}
    if {[dict exists $nets_of $inst]} {
      foreach pin [get_pins -of_objects [get_nets [dict get $nets_of $inst]]] {
        if {[string first "$inst/" [get_full_name $pin]] != 0} {
          lappend outside $pin
        }
      }
    }

    # Inside a unit: those pins are cut, so no path leaves and comes back
    if {$module ni $done} {
      lappend done $module
      if {[llength $outside]} {
        set_disable_timing $outside
      }
      report_checks -from $cells -to $cells > $out/paths/inside_$file.rpt
      if {[llength $outside]} {
        unset_disable_timing $outside
      }
      puts $list "inside $name $inst paths/inside_$file.rpt"
    }

    # Leaving a unit: through those pins to any register, its own included
    if {[llength $outside]} {
      report_checks -from $cells -through $outside -to $registers > $out/paths/border_$file.rpt
    } else {
      set fh [open $out/paths/border_$file.rpt w]
      puts $fh "no path is found"
      close $fh
    }
    puts $list "border $name $inst paths/border_$file.rpt"
  }
  if {[llength $around]} {
    report_checks -from $around -to $registers > $out/paths/border_around.rpt
    puts $list "border around around paths/border_around.rpt"
  }
  close $list

  # Every endpoint that misses, with its worst path, for the list of misses between units
  report_checks -path_count 1000000 -slack_max 0 > $out/paths/misses.rpt
}
