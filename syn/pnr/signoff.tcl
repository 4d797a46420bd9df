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
close $signoff

set paths $::env(REPORTS_DIR)/6_signoff_paths.rpt
close [open $paths w]
foreach corner $::env(CORNERS) {
  set out [open $paths a]
  puts $out "corner $corner"
  close $out
  report_checks -scenes $corner -path_delay max -group_path_count 20 -format summary >> $paths
  report_checks -scenes $corner -path_delay min -group_path_count 20 -format summary >> $paths
}
