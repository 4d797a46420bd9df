source [file dirname [info script]]/slow_corner.tcl
source [file dirname [info script]]/constraint_check.tcl
read_verilog $::env(CHT_NETLIST)
link_design cht_llc
read_sdc [file dirname [info script]]/constraint.sdc

report_checks -path_delay max -group_path_count 5 -format full_clock_expanded
report_checks -path_delay min -group_path_count 2
puts "reset paths"
report_checks -from [get_ports i_rst_n] -path_delay min_max

set report [open $::env(CHT_REPORT) w]
puts $report "worst_slack [sta::format_time [sta::worst_slack_cmd max] 1] ps"
puts $report "worst_hold_slack [sta::format_time [sta::worst_slack_cmd min] 1] ps"
puts $report "tns [sta::format_time [sta::total_negative_slack_cmd max] 1] ps"
constraint_check $report $::env(CHT_REPORT).sdc
close $report
