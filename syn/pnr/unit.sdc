# 480 MHz, times in ps
set clock_period 2083
create_clock -name core_clock -period $clock_period [get_ports i_clk]

set unit $::env(CHT_UNIT)
set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set chip_inputs [get_ports -quiet {i_s_* i_m_* i_apb_* i_trng_*}]
set chip_outputs [get_ports -quiet {o_s_* o_m_* o_apb_* o_trng_* o_irq}]

# In the slice every unit hangs on one balanced clock tree, so a neighbouring unit launches and
# captures at the insertion delay that this unit's own tree reaches. The ports are timed against
# a virtual clock with that latency. The core clock carries the same latency until the tree is
# built, when its propagated latency replaces it. The values are the insertion delays at the
# slow corner that clock tree synthesis is expected to reach for each unit's sinks and area.
set insertion_delay [dict create \
  cht_up_port 250 \
  cht_tag_pipe 250 \
  cht_mshr 250 \
  cht_data_path 350 \
  cht_salt_mgr 150 \
  cht_apb_regs 150]
create_clock -name unit_clock -period $clock_period
set_clock_latency [dict get $insertion_delay $unit] [get_clocks {core_clock unit_clock}]

# ports of the slice carry the chip constraints, since the interconnect and
# memory controller launch and capture on the same clock
set_input_delay -clock unit_clock -max [expr {0.30 * $clock_period}] $chip_inputs
set_input_delay -clock unit_clock -min [expr {0.05 * $clock_period}] $chip_inputs
set_output_delay -clock unit_clock -max [expr {0.30 * $clock_period}] $chip_outputs
set_output_delay -clock unit_clock -min [expr {0.05 * $clock_period}] $chip_outputs

# Every unit holds its outputs for 50 ps after the clock edge and relies on
# its inputs for as long, which a register's clock-to-output and the clock
# tree cover at the fast corner.
set unit_hold 50

# Ports between units, classed by syn/pnr/unit_ports.py from the RTL of the slice. A path between
# two units is given one period, split at the boundary by the share of each group below:
#   register  input driven straight by a register or RAM of the sending unit, or output captured
#             straight by one in the receiving unit, which has a fifth for clock-to-output or setup
#             and the wire
#   rest      the far side is a register, so this side has the period less that fifth
#   shared    logic on both sides, half the period each
#   chain     the path runs on through another unit's logic, and the period is split evenly
#             between the units it crosses after the fifths of any register at its ends
if {[info exists ::env(CHT_UNIT_PORTS)]} {
  source $::env(CHT_UNIT_PORTS)
} else {
  source $::env(CHT_ROOT)/syn/pnr/unit_ports.tcl
}
foreach group $cht_unit_ports($unit) {
  lassign $group direction class share bits names
  set ports [get_ports $names]
  if {[llength $ports] != $bits} {
    error "$unit: $bits $direction port bits of class $class expected, [llength $ports] found"
  }
  set budget [expr {round($share * $clock_period)}]
  if {$direction eq "input"} {
    set_input_delay -clock unit_clock -max $budget $ports
    set_input_delay -clock unit_clock -min $unit_hold $ports
  } else {
    set_output_delay -clock unit_clock -max $budget $ports
    set_output_delay -clock unit_clock -min [expr {-$unit_hold}] $ports
  }
}

# neighbouring cells
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R $data_inputs
set_load 2 [all_outputs]
