# 480 MHz, times in ps
set clock_period 2083
create_clock -name core_clock -period $clock_period [get_ports i_clk]

set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set chip_inputs [get_ports -quiet {i_s_* i_m_* i_apb_* i_trng_*}]
set chip_outputs [get_ports -quiet {o_s_* o_m_* o_apb_* o_trng_* o_irq}]
set unit_inputs [delete_from_list $data_inputs $chip_inputs]
set unit_outputs [delete_from_list [all_outputs] $chip_outputs]

# ports of the slice carry the chip constraints, since the interconnect and
# memory controller launch and capture on the same clock
set_input_delay -clock core_clock -max [expr {0.30 * $clock_period}] $chip_inputs
set_input_delay -clock core_clock -min [expr {0.05 * $clock_period}] $chip_inputs
set_output_delay -clock core_clock -max [expr {0.30 * $clock_period}] $chip_outputs
set_output_delay -clock core_clock -min [expr {0.05 * $clock_period}] $chip_outputs

# A path between two units gets half the period on each side, the wire
# between them included.
set unit_max [expr {$clock_period / 2}]

# Every unit holds its outputs for 50 ps after the clock edge and relies on
# its inputs for as long, which a register's clock-to-output and the clock
# tree cover at the fast corner.
set unit_hold 50

set_input_delay -clock core_clock -max $unit_max $unit_inputs
set_input_delay -clock core_clock -min $unit_hold $unit_inputs
set_output_delay -clock core_clock -max $unit_max $unit_outputs
set_output_delay -clock core_clock -min [expr {-$unit_hold}] $unit_outputs

# neighbouring cells
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R $data_inputs
set_load 2 [all_outputs]
