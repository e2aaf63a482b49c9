# Engine and unit constraints: one 400 MHz clock, times in picoseconds and loads in fF (ASAP7)

set clock_port clk_i
set reset_port rst_ni
set period 2500

# Figures behind the budgets
# Measured at the slow corner on the kit's RVT cells, with the wire model of
# the synthesis tool's layout estimate (0.16 fF and 0.057 kohm per um). A
# DFFASRHQNx1 takes 78 to 84 ps from clock to QN. Synthesis leaves the
# polarity inverter at INVx1 and counts on layout's port buffer, and that
# inverter takes 181 ps into the port load below, 259 ps in all. With a BUFx4
# port buffer the same path took 144 ps. The sender's share is 300 ps, so a
# registered port meets it in synthesis with about 40 ps to spare.
set sender_share 300

# A 150 um wire from the sender's port buffer, with the receiver's BUFx2 port
# buffer at its end, took 166 ps. Longer border wires get repeaters in the
# engine's own layout.
set wire_allowance 200

# The same 150 um of wire (24 fF) and one buffer pin, on every output
set port_load 25
set port_driver BUFx4_ASAP7_75t_R

# The engine's own AXI, AXI4-Lite and interrupt ports keep the integrator's
# budget of 30% of the period, also where a unit's port is one of them.
set chip_ports {s_axil_* m_axi_* irq_o}
set chip_share [expr {0.3 * $period}]

# Early delays
# Hold at a border is split like setup. Every receiver repairs hold against
# inputs that change no earlier than input_min after the clock edge at its
# port, and every sender holds its outputs that long, by an early output
# delay of minus input_min, so the two ends add up without either knowing the
# other's tree. Skew between the units' clock ports is left to the engine's
# own tree. The engine's AXI, AXI4-Lite and interrupt outputs keep the
# integrator's early budget of zero.
set input_min [expr {0.04 * $period}]
set unit_output_min [expr {-$input_min}]
set chip_output_min 0

# Exceptions
# A border that leaves logic is listed here with the sender's share of the
# period (clock to its port) and any unit that it crosses, with that unit's
# own share. Senders and receivers are unit.port patterns, and an empty
# sender list stands for registered senders at the default share. Each end
# then takes its split: the sender's output delay is the period less its
# share, and the receiver's input delay is the sender's share, a wire
# allowance on each side of the middle unit and the middle unit's share, so
# the two add up to the period and every wire and middle delay on the path.
# A middle unit with registered outputs as well names the outputs on the
# path, so that the others keep the default budget.
set border_exceptions {}
proc border_exception {name senders receivers share args} {
  set through {}
  if {[llength $args] in {3 4} && [lindex $args 0] eq "-through"} {
    set through [lrange $args 1 end]
    if {[llength $through] == 2} {
      lappend through *
    }
  } elseif {[llength $args]} {
    error "border_exception $name: expected -through UNIT SHARE ?OUTPUTS?, got $args"
  }
  lappend ::border_exceptions [list $name $senders $receivers $share $through]
}

# The route of datapath 0 registers what meets the multipliers and the
# switcher's mode, valid, tag and flush. The rest stays a plain select by a
# registered copy of the route (one mux or AND), and the butterfly's side word
# only crosses it. The route's share is its estimate of 236 ps from route_i to
# the butterfly's data with 98 ps of port buffer, 334 ps in all.
border_exception datapath_route {} {
  mk_bu.rd_valid_i mk_bu.rd_data_i mk_bu.ld_valid_i mk_bu.ld_data_i mk_bu.mode_i mk_bu.side_i
  mk_swr.rd_valid_i mk_swr.rd_bank_i
  mk_twg.req_valid_i mk_twg.req_i mk_twg.claim_i mk_twg.pop_i
  mk_agu.wr_done_i mk_agu.wb_room_i mk_agu.tw_req_ready_i
  mk_spm.wr_valid_i mk_spm.wr_loc_i mk_spm.wr_data_i
} $sender_share -through mk_dp_route 400

# The store select takes the store data and the sequencer's store valid and
# issue from the scratchpad that the registered copies of the store source
# name.
border_exception store_select {} {
  mk_crr.in_data_i mk_dma_wr.pts_data_i mk_seq.spm_st_valid_i mk_seq.spm_st_issue_i
} $sender_share -through mk_store_select 150

# Datapath 1's feed passes its read, load and switcher read valids while the
# route leaves it on, through one AND. Its other outputs are registered.
border_exception datapath1_select {} {
  mk_bu.rd_valid_i mk_bu.ld_valid_i mk_swr.rd_valid_i
} $sender_share -through mk_dp1_route 150 {bu_rd_valid_o bu_ld_valid_o swr_rd_valid_o}

# The sequencer's store command leaves one cell after its registers: an OR of
# two valids, the select of two commands by the chunk engine's active flag
# (about 100 loads) and an AND for the runs. By the estimate the command
# reaches its port at 311 ps and the port buffer takes 98 ps more.
border_exception store_command {
  mk_seq.store_valid_o mk_seq.store_cmd_o mk_seq.store_runs_o
} {
  mk_dma_wr.store_valid_i mk_dma_wr.store_cmd_i mk_dma_wr.store_runs_i
} 450

# Clocks
# The budgets count from the clock edge at the unit's registers, as synthesis
# times them. Late port delays therefore refer to a virtual clock, which
# layout delays by the unit's own clock tree once the tree is built
# (io_latency.tcl), so a unit's tree is not charged to its ports. Early
# delays stay on the port's clock, against the edge at the port.
create_clock -name clk_i -period $period [get_ports $clock_port]
create_clock -name clk_io -period $period

# The design that this run constrains, a unit or the engine, by the flow's
# variable, which the synthesis script sets too
if {![info exists ::env(DESIGN_NAME)]} {
  error "DESIGN_NAME is not set, so no split budget can be applied"
}
set design $::env(DESIGN_NAME)

# Data ports of one direction by name pattern
proc data_ports {pattern direction} {
  set found {}
  foreach port [get_ports -quiet $pattern] {
    set name [get_full_name $port]
    if {$name ne $::clock_port && $name ne $::reset_port && [get_property $port direction] eq $direction} {
      lappend found $port
    }
  }
  return $found
}

# Registered borders by default: the sender keeps its share, and the receiver
# the rest of the period after the sender's share and the wire
set data_inputs [data_ports * input]
set_input_delay -clock clk_io -max [expr {$sender_share + $wire_allowance}] $data_inputs
set_output_delay -clock clk_io -max [expr {$period - $sender_share}] [all_outputs]
set_load $port_load [all_outputs]
set_driving_cell -lib_cell $port_driver -pin Y $data_inputs

# Split budgets of the exceptions that name this design. Where a port has
# several, the largest delay is set last and holds, since a late delay on the
# same clock replaces the one before.
set split_budgets {}
foreach exception $border_exceptions {
  lassign $exception name senders receivers share through
  lassign $through middle middle_share middle_outputs
  set receiver_delay [expr {$share + $wire_allowance}]
  if {$middle ne ""} {
    set receiver_delay [expr {$receiver_delay + $middle_share + $wire_allowance}]
  }
  if {$receiver_delay >= $period} {
    error "border exception $name leaves its receivers no time"
  }
  foreach pattern $senders {
    lassign [split $pattern .] unit port
    if {$unit eq $design} {
      lappend split_budgets [list output $port [expr {$period - $share}]]
    }
  }
  foreach pattern $receivers {
    lassign [split $pattern .] unit port
    if {$unit eq $design} {
      lappend split_budgets [list input $port $receiver_delay]
    }
  }
  if {$middle eq $design} {
    lappend split_budgets [list input * [expr {$share + $wire_allowance}]]
    foreach port $middle_outputs {
      lappend split_budgets [list output $port [expr {$period - $share - $wire_allowance - $middle_share}]]
    }
  }
}
foreach budget [lsort -real -index 2 $split_budgets] {
  lassign $budget direction port delay
  set ports [data_ports $port $direction]
  if {![llength $ports]} {
    error "border exception names $design.$port, which has no such $direction"
  }
  if {$direction eq "input"} {
    set_input_delay -clock clk_io -max $delay $ports
  } else {
    set_output_delay -clock clk_io -max $delay $ports
  }
}

# The engine's own ports
foreach pattern $chip_ports {
  foreach direction {input output} {
    set ports [data_ports $pattern $direction]
    if {![llength $ports]} {
      continue
    }
    if {$direction eq "input"} {
      set_input_delay -clock clk_io -max $chip_share $ports
    } else {
      set_output_delay -clock clk_io -max $chip_share $ports
    }
  }
}

# Reset
# rst_ni is asserted asynchronously and released on clk_i by the integrator's
# reset synchronizer, so it gets the budget of the engine's own inputs, and
# layout times its release with the recovery and removal checks of the
# registers.
set_input_delay -clock clk_io -max $chip_share [get_ports $reset_port]

# Early delays last, since a late delay set after them would oust them
set_input_delay -clock clk_i -min $input_min -add_delay [delete_from_list [all_inputs] [get_ports $clock_port]]
set chip_outputs {}
foreach pattern $chip_ports {
  set chip_outputs [concat $chip_outputs [data_ports $pattern output]]
}
set unit_outputs [all_outputs]
if {[llength $chip_outputs]} {
  set_output_delay -clock clk_i -min $chip_output_min -add_delay $chip_outputs
  set unit_outputs [delete_from_list $unit_outputs $chip_outputs]
}
if {[llength $unit_outputs]} {
  set_output_delay -clock clk_i -min $unit_output_min -add_delay $unit_outputs
}

# The reset net has no buffers before placement and feeds only asynchronous
# pins, so synthesis sets RESET_UNTIMED and times data pins alone.
if {[info exists ::env(RESET_UNTIMED)] && $::env(RESET_UNTIMED)} {
  set_false_path -from [get_ports $reset_port]
}
