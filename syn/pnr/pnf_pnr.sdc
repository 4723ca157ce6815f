set clock_period 3125

# port budget
# Ports are timed against the clock as it arrives at one flip-flop of the unit, because the
# neighbouring units' flip-flops sit on the same balanced tree. Against the ideal edge at the port,
# every input-to-flop path of a wide bus becomes a hold violation once the tree is built (over
# 400 ps deep in units with RAM macros), and the hold repair runs out of buffers.
set input_max [expr {0.3 * $clock_period}]
set input_min 50
set output_max [expr {0.3 * $clock_period}]
set output_min 0

create_clock -name clk -period $clock_period [get_ports clk]

set flop_clock_pins {}
foreach pin [get_pins -of_objects [all_registers -edge_triggered] -filter "direction == input"] {
  if {[get_property $pin is_clock] && [string match DFF* [get_property [get_cells -of_objects $pin] ref_name]]} {
    lappend flop_clock_pins [get_full_name $pin]
  }
}
set reference [get_pins [lindex [lsort $flop_clock_pins] 0]]

set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -clock clk -reference_pin $reference -max $input_max $data_inputs
set_input_delay -clock clk -reference_pin $reference -min $input_min $data_inputs
set_output_delay -clock clk -reference_pin $reference -max $output_max [all_outputs]
set_output_delay -clock clk -reference_pin $reference -min $output_min [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# reset
# rst_n is released synchronously to clk outside the unit, so it is timed as a port with the
# data budget and its recovery and removal checks apply at every flop it clears.
set_input_delay -clock clk -reference_pin $reference -max $input_max [get_ports rst_n]
set_input_delay -clock clk -reference_pin $reference -min $input_min [get_ports rst_n]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [get_ports rst_n]
