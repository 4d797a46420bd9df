set platform $::env(FLOW_HOME)/platforms/asap7
foreach lib [glob $platform/lib/NLDM/*_RVT_SS_nldm*.lib*] {
  read_liberty $lib
}
foreach macro {fakeram7_256x256 fakeram7_64x256 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64} {
  read_liberty $platform/lib/NLDM/$macro.lib
}
read_verilog $::env(CHT_NETLIST)
link_design cht_llc
read_sdc [file dirname [info script]]/constraint.sdc

report_checks -path_delay max -group_path_count 5 -format full_clock_expanded
report_checks -path_delay min -group_path_count 2

set report [open $::env(CHT_REPORT) w]
puts $report "worst_slack [sta::format_time [sta::worst_slack_cmd max] 1] ps"
puts $report "worst_hold_slack [sta::format_time [sta::worst_slack_cmd min] 1] ps"
puts $report "tns [sta::format_time [sta::total_negative_slack_cmd max] 1] ps"
close $report
