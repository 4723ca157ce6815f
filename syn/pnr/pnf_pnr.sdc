set clock_period 3125

# port budget
# A sending flop outside the unit sits on the same clock tree, so the smallest insertion delay seen
# in the layout of pnf_rrm (80 ps, fast corner) is added to the 50 ps minimum input delay. Without
# it the flow sees every input-to-flop path of a wide bus as a hold violation and runs out of hold
# buffers.
set clock_insertion 80
set input_max [expr {0.3 * $clock_period}]
set input_min [expr {$clock_insertion + 50}]
set output_max [expr {0.3 * $clock_period}]
set output_min 0

create_clock -name clk -period $clock_period [get_ports clk]

set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# reset
# rst_n is released synchronously to clk outside the unit, so it is timed as a port with the
# data budget and its recovery and removal checks apply at every flop it clears.
set_input_delay -clock clk -max $input_max [get_ports rst_n]
set_input_delay -clock clk -min $input_min [get_ports rst_n]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [get_ports rst_n]
