source [file dirname [info script]]/../constraint_check.tcl
set signoff [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# nets with two or more pins and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if { $pins > 1 && [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts $signoff "unrouted_nets $unrouted"

foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach check {max min} {
    set slack [sta::format_time [sta::worst_slack_scene $scene $check] 1]
    puts $signoff "slack $corner $check $slack"
  }
}
constraint_check $signoff $::env(RESULTS_DIR)/6_constraints.sdc
close $signoff

set paths $::env(REPORTS_DIR)/6_signoff_paths.rpt
close [open $paths w]
foreach corner $::env(CORNERS) {
  set out [open $paths a]
  puts $out "corner $corner"
  close $out
  report_checks -scenes $corner -path_delay max -group_path_count 20 -format summary >> $paths
  report_checks -scenes $corner -path_delay min -group_path_count 20 -format summary >> $paths
  report_checks -scenes $corner -from [get_ports i_rst_n] -path_delay min_max -format summary >> $paths
}

# Clock tree insertion delay per corner. It is a record only, so a failure to report is written
# to the file and not raised.
close [open $::env(REPORTS_DIR)/6_clock_latency.rpt w]
foreach corner $::env(CORNERS) {
  set latency [open $::env(REPORTS_DIR)/6_clock_latency.rpt a]
  puts $latency "corner $corner"
  close $latency
  if {[catch {
    sta::redirect_file_append_begin $::env(REPORTS_DIR)/6_clock_latency.rpt
    report_clock_latency -scenes $corner
    sta::redirect_file_end
  } message]} {
    catch {sta::redirect_file_end}
    set latency [open $::env(REPORTS_DIR)/6_clock_latency.rpt a]
    puts $latency "not reported: $message"
    close $latency
  }
}
