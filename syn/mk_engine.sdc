# Engine and unit constraints: one 400 MHz clock, times in picoseconds (ASAP7)

set clock_port clk_i
set reset_port rst_ni
set period 2500

# Port budgets: 30% of the period outside the block on the late side. On the
# early side outputs get none. Inputs get 4% of the period, because the
# registers that drive them are clocked by the same tree as the block's own,
# whose insertion delay is 100 to 150 ps at the slow corner in the unit
# layouts; against an ideal edge at the port, every input-fed register would
# otherwise need that whole delay in hold buffers.
set io_max [expr {0.3 * $period}]
set io_min 0
set input_min [expr {0.04 * $period}]

create_clock -name clk_i -period $period [get_ports $clock_port]

set data_inputs [delete_from_list [all_inputs] [get_ports [list $clock_port $reset_port]]]
set_input_delay -clock clk_i -max $io_max $data_inputs
set_input_delay -clock clk_i -min $input_min $data_inputs
set_output_delay -clock clk_i -max $io_max [all_outputs]
set_output_delay -clock clk_i -min $io_min [all_outputs]

# Reset
# rst_ni is asserted asynchronously and released on clk_i by the integrator's
# reset synchronizer, so it gets the same budget as a data input and layout
# times its release with the recovery and removal checks of the registers.
set_input_delay -clock clk_i -max $io_max [get_ports $reset_port]
set_input_delay -clock clk_i -min $input_min [get_ports $reset_port]

# The reset net has no buffers before placement and feeds only asynchronous
# pins, so synthesis sets RESET_UNTIMED and times data pins alone.
if {[info exists ::env(RESET_UNTIMED)] && $::env(RESET_UNTIMED)} {
  set_false_path -from [get_ports $reset_port]
}
