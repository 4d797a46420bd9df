# Cells and slack of one unit of the 256 KiB build against the layout's SDC (syn/pnr/unit.sdc),
# after pre-placement buffering, at the slow corner. Used by syn/unit_check.sh.
source [file dirname [info script]]/slow_corner.tcl
source [file dirname [info script]]/constraint_check.tcl
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach macro $macros {
  read_lef $platform/lef/$macro.lef
}
read_verilog $::env(CHT_NETLIST)
link_design $::env(CHT_UNIT)
read_sdc [file dirname [info script]]/pnr/unit.sdc
source $platform/setRC.tcl
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

set cells 0
foreach inst [[ord::get_db_block] getInsts] {
  if {[[$inst getMaster] getType] ne "BLOCK"} { incr cells }
}
repair_design -pre_placement

report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -unique_paths_to_endpoint
report_checks -path_delay min -group_path_count 3
puts "reset paths"
report_checks -from [get_ports i_rst_n] -path_delay min_max
puts "violating endpoints"
report_checks -path_delay max -group_path_count 5000 -slack_max 0 -format end

set report [open $::env(CHT_REPORT) w]
puts $report "cells $cells"
puts $report "worst_slack [sta::format_time [sta::worst_slack_cmd max] 1] ps"
puts $report "worst_hold_slack [sta::format_time [sta::worst_slack_cmd min] 1] ps"
puts $report "tns [sta::format_time [sta::total_negative_slack_cmd max] 1] ps"
constraint_check $report $::env(CHT_REPORT).sdc
close $report
