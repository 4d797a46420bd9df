source [file dirname [info script]]/slow_corner.tcl
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach macro $macros {
  read_lef $platform/lef/$macro.lef
}
read_verilog $::env(CHT_NETLIST)
link_design cht_llc
read_sdc [file dirname [info script]]/constraint.sdc
source $platform/setRC.tcl
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

proc count_cells {} {
  set cells 0
  set macros 0
  foreach inst [[ord::get_db_block] getInsts] {
    if {[[$inst getMaster] getType] eq "BLOCK"} {
      incr macros
    } else {
      incr cells
    }
  }
  return [list $cells $macros]
}

# nothing is placed, so buffers are inserted and sized from pin loads and gain alone
lassign [count_cells] cells_before macros
repair_design -pre_placement
lassign [count_cells] cells_after macros

write_verilog $::env(CHT_BUFFERED)
set report [open $::env(CHT_REPORT) w]
puts $report "cells_before $cells_before"
puts $report "cells $cells_after"
puts $report "macros $macros"
close $report
