# Counts the data ports that lack a minimum or a maximum delay for either edge, and the endpoints
# that no constrained path reaches, into the report, and names each of them in the log.
proc constraint_check {report scratch} {
  # the delays as the timer holds them, written back out
  write_sdc -no_timestamp $scratch
  set delays [dict create]
  set stream [open $scratch]
  while {[gets $stream line] >= 0} {
    if {![regexp {^set_(input|output)_delay (.*) \[get_ports \{(.*)\}\]$} $line -> direction options names]} {
      if {[regexp {^\s*set_(input|output)_delay\M} $line]} {
        close $stream
        error "constraint_check: unparsed line in $scratch: $line"
      }
      continue
    }
    # a delay without a clock times nothing
    if {![regexp { -clock \[get_clocks } $options]} {
      continue
    }
    set limits {min max}
    if {[regexp { -min( |$)} $options]} {
      set limits min
    } elseif {[regexp { -max( |$)} $options]} {
      set limits max
    }
    set edges {rise fall}
    if {[regexp { -rise( |$)} $options]} {
      set edges rise
    } elseif {[regexp { -fall( |$)} $options]} {
      set edges fall
    }
    foreach name $names {
      foreach limit $limits {
        foreach edge $edges {
          dict set delays "$direction $name" "$limit $edge" 1
        }
      }
    }
  }
  close $stream

  # clock sources take no delay
  set clock_ports {}
  foreach clock [all_clocks] {
    foreach source [get_property $clock sources] {
      lappend clock_ports [get_full_name $source]
    }
  }

  set missing {}
  foreach {direction ports} [list input [all_inputs] output [all_outputs]] {
    foreach port $ports {
      set name [get_full_name $port]
      if {$direction eq "input" && $name in $clock_ports} {
        continue
      }
      set have {}
      if {[dict exists $delays "$direction $name"]} {
        set have [dict keys [dict get $delays "$direction $name"]]
      }
      foreach need {"min rise" "min fall" "max rise" "max fall"} {
        if {$need ni $have} {
          lappend missing "$direction $name"
          break
        }
      }
    }
  }
  puts "ports without both delays: [llength $missing]"
  foreach entry $missing {
    puts "  $entry"
  }
  puts $report "ports_without_delay [llength $missing]"

  # check_setup names each unconstrained endpoint on its own line after its summary line
  sta::redirect_string_begin
  set failed [catch {check_setup -verbose -unconstrained_endpoints} clean]
  set text [sta::redirect_string_end]
  puts $text
  if {$failed || $clean ni {0 1}} {
    error "constraint_check: check_setup failed: $clean"
  }
  set endpoints 0
  foreach line [split $text "\n"] {
    if {[regexp {^\s*$} $line]} {
      continue
    } elseif {[regexp {^Warning: There (is|are) (\d+) unconstrained endpoints?\.$} $line -> _ count]} {
      incr endpoints $count
    } elseif {![regexp {^  \S} $line]} {
      error "constraint_check: unparsed line from check_setup: $line"
    }
  }
  if {$clean != ($endpoints == 0)} {
    error "constraint_check: check_setup returned $clean with $endpoints endpoints counted"
  }
  puts $report "unconstrained_endpoints $endpoints"
}
