set clock_period 3125
if {[info exists ::env(CLOCK_PS)]} {
  set clock_period $::env(CLOCK_PS)
}

# port budget
set input_max [expr {0.3 * $clock_period}]
set input_min 50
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

# rst_n is asynchronous and is released synchronously to clk outside the block.
# Its net has no buffer tree before placement, so its recovery check is left out here.
set_false_path -from [get_ports rst_n]

if {[llength [all_registers]] > 0} {
  group_path -name reg2reg -from [all_registers] -to [all_registers]
  group_path -name in2reg -from $data_inputs -to [all_registers]
  group_path -name reg2out -from [all_registers] -to [all_outputs]
}
group_path -name in2out -from $data_inputs -to [all_outputs]
