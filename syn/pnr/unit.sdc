# 480 MHz, times in ps
set clock_period 2083
create_clock -name core_clock -period $clock_period [get_ports i_clk]

set unit $::env(CHT_UNIT)
set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]
# the synchronous reset comes from the port of the slice, so it has the budget of the other slice inputs
set chip_inputs [get_ports -quiet {i_rst_n i_s_* i_m_* i_apb_* i_trng_*}]
set chip_outputs [get_ports -quiet {o_s_* o_m_* o_apb_* o_trng_* o_irq}]

# In the slice every unit hangs on one balanced clock tree, so a neighbouring unit launches and
# captures when this unit's own registers are clocked. Every port is therefore timed from the clock
# arrival at one register of the unit (-reference_pin). Before the tree is built every clock is
# ideal at zero latency, and afterwards the arrival follows the unit's own tree at each corner. A
# virtual clock with a set latency would not, because clock tree synthesis propagates every clock
# and a propagated virtual clock has no latency.

# the register with the lowest name, RAM macros left out since their clock pins sit apart
proc reference_pin {} {
  set named {}
  foreach pin [all_registers -clock_pins] {
    set cell [get_cells -of_objects $pin]
    if {![string match fake* [get_property $cell ref_name]]} {
      lappend named [list [get_full_name $pin] $pin]
    }
  }
  if {![llength $named]} {
    error "no register to time the ports from"
  }
  return [lindex [lsort -index 0 $named] 0 1]
}
set reference [reference_pin]
set timing [list -clock core_clock -reference_pin $reference]

# ports of the slice carry the chip constraints, since the interconnect and
# memory controller launch and capture on the same clock
set_input_delay {*}$timing -max [expr {0.30 * $clock_period}] $chip_inputs
set_input_delay {*}$timing -min [expr {0.05 * $clock_period}] $chip_inputs
set_output_delay {*}$timing -max [expr {0.30 * $clock_period}] $chip_outputs
set_output_delay {*}$timing -min [expr {0.05 * $clock_period}] $chip_outputs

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
    set_input_delay {*}$timing -max $budget $ports
    set_input_delay {*}$timing -min $unit_hold $ports
  } else {
    set_output_delay {*}$timing -max $budget $ports
    set_output_delay {*}$timing -min [expr {-$unit_hold}] $ports
  }
}

# neighbouring cells
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R $data_inputs
set_load 2 [all_outputs]
