# Engine and unit constraints: one 400 MHz clock, times in picoseconds (ASAP7)

set clock_port clk_i
set reset_port rst_ni
set period 2500

# Port budgets: 30% of the period outside the engine on the late side, none on the early side
set io_max [expr {0.3 * $period}]
set io_min 0

create_clock -name clk_i -period $period [get_ports $clock_port]

set data_inputs [delete_from_list [all_inputs] [get_ports [list $clock_port $reset_port]]]
set_input_delay -clock clk_i -max $io_max $data_inputs
set_input_delay -clock clk_i -min $io_min $data_inputs
set_output_delay -clock clk_i -max $io_max [all_outputs]
set_output_delay -clock clk_i -min $io_min [all_outputs]

# Reset
# rst_ni is asserted asynchronously and released on clk_i by the integrator's
# reset synchronizer, so it gets the same budget as a data input and layout
# times its release with the recovery and removal checks of the registers.
set_input_delay -clock clk_i -max $io_max [get_ports $reset_port]
set_input_delay -clock clk_i -min $io_min [get_ports $reset_port]

# The reset net has no buffers before placement and feeds only asynchronous
# pins, so synthesis sets RESET_UNTIMED and times data pins alone.
if {[info exists ::env(RESET_UNTIMED)] && $::env(RESET_UNTIMED)} {
  set_false_path -from [get_ports $reset_port]
}
