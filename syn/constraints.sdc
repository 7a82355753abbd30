set clock_period 2778
set input_max 830
set input_min 60
set output_max 830
set output_min -80

# clock
create_clock -name clk_i -period $clock_period [get_ports clk_i]
set_clock_uncertainty -setup 60 [get_clocks clk_i]
set_clock_uncertainty -hold 20 [get_clocks clk_i]

# ports
# Every port of a unit laid out alone takes the budgets of the block's ports. Between two units
# these leave each side 1888 ps of the period, so the paths between units are timed only in the
# full-size synthesis. The minimum delays do compose, because no unit may change an output
# earlier than 80 ps after the edge, and each unit is checked for hold with inputs that change
# from 60 ps on.
set_input_delay -max $input_max -clock clk_i [all_inputs -no_clocks]
set_input_delay -min $input_min -clock clk_i [all_inputs -no_clocks]
set_output_delay -max $output_max -clock clk_i [all_outputs]
set_output_delay -min $output_min -clock clk_i [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4.0 [all_outputs]

# reset
# The block's own rst_ni is a single bit, asserted at any time and released through the reset
# synchronizers, so no path from it is timed. A unit laid out alone takes one reset per copy
# (rst_ni[2:0]) from those synchronizers, and these are timed like its other inputs.
if {[llength [get_ports -quiet {rst_ni[*]}]] == 0} {
  set_false_path -from [get_ports rst_ni]
}

# monitored clock
# clk_mon_i is asynchronous but keeps the port delays above. Its route to the three first flops of
# the synchronizer is bounded instead of cut, because a route that grew at one corner would move
# every measured edge cycle by an offset that depends on the corner.
if {[llength [get_ports -quiet clk_mon_i]] > 0} {
  set_max_delay [expr {$input_max + 500}] -from [get_ports clk_mon_i]
}

# A unit's reset nets reach the asynchronous pins of its registers with no buffers until
# placement repairs them, so their recovery and removal checks wait for placement. The floorplan
# hook takes this exception back. The full design is never laid out, so its synthesis times
# recovery from the three reset synchronizers from the start.
if {[llength [get_ports -quiet {rst_ni[*]}]] > 0} {
  set_false_path -to [all_registers -async_pins]
}
