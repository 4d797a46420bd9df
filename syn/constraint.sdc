# 480 MHz, times in ps
set clock_period 2083
create_clock -name core_clock -period $clock_period [get_ports i_clk]

set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]

# the interconnect and memory controller launch and capture on the same clock
set_input_delay -clock core_clock -max [expr {0.30 * $clock_period}] $data_inputs
set_input_delay -clock core_clock -min [expr {0.05 * $clock_period}] $data_inputs
set_output_delay -clock core_clock -max [expr {0.30 * $clock_period}] [all_outputs]
set_output_delay -clock core_clock -min [expr {0.05 * $clock_period}] [all_outputs]

# neighbouring cells, as in the unit layouts, so that the reset net is buffered and timed from a real driver
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R $data_inputs
set_load 2 [all_outputs]
