# Macro floorplan of cht_data_path, sourced by the flow's macro placement step. The die area in
# config.mk is sized to it. Every macro has its pins on its left edge (R0), or on its right when
# mirrored (MY).

set channel 50.0
set margin 6.0
set band 160.0
set buffer_gap 10.0

set block [ord::get_db_block]

proc macros_of {block master} {
  set found {}
  foreach inst [$block getInsts] {
    if {[[$inst getMaster] getName] eq $master} {
      lappend found [$inst getName]
    }
  }
  return [lsort -dictionary $found]
}

proc master_size {master} {
  set lef [[ord::get_db] findMaster $master]
  return [list [ord::dbu_to_microns [$lef getWidth]] [ord::dbu_to_microns [$lef getHeight]]]
}

# Weight of every pair of data array macros whose read data meet in the same gate (2) or in the
# gate after it (1). Synthesis pairs the and-or terms of the two groups in no fixed order.
proc read_affinity {block names} {
  set level1 [dict create]
  foreach name $names {
    set inst [$block findInst $name]
    foreach iterm [$inst getITerms] {
      if {![string match rd_out* [[$iterm getMTerm] getName]]} {
        continue
      }
      set net [$iterm getNet]
      if {$net eq "NULL"} {
        continue
      }
      foreach sink [$net getITerms] {
        set gate [$sink getInst]
        if {$gate ne $inst && ![[$gate getMaster] isBlock]} {
          dict set level1 [$gate getName] $name 1
        }
      }
    }
  }
  set level2 [dict create]
  dict for {gate members} $level1 {
    foreach iterm [[$block findInst $gate] getITerms] {
      if {![$iterm isOutputSignal] || [$iterm getNet] eq "NULL"} {
        continue
      }
      foreach sink [[$iterm getNet] getITerms] {
        set next [[$sink getInst] getName]
        foreach member [dict keys $members] {
          dict set level2 $next $member 1
        }
      }
    }
  }
  set weight [dict create]
  foreach {table step} [list $level1 2 $level2 1] {
    dict for {gate members} $table {
      set members [dict keys $members]
      foreach first $members {
        foreach second $members {
          if {$first ne $second} {
            dict incr weight [list $first $second] $step
          }
        }
      }
    }
  }
  return $weight
}

proc subsets_of_four {items} {
  set found {}
  set count [llength $items]
  for {set a 0} {$a < $count} {incr a} {
    for {set b [expr {$a + 1}]} {$b < $count} {incr b} {
      for {set c [expr {$b + 1}]} {$c < $count} {incr c} {
        for {set d [expr {$c + 1}]} {$d < $count} {incr d} {
          lappend found [lmap i [list $a $b $c $d] {lindex $items $i}]
        }
      }
    }
  }
  return $found
}

# Data array. Each column tile stands in one pair of macro columns facing its own channel, group
# 0 on the left and group 1 on the right, so that its and-or read tree and its write data never
# cross a macro. Half of its rows stand below the logic band and half above, split so that the
# fewest read tree nets cross the band.
lassign [master_size fakeram7_256x256] width height
set array [macros_of $block fakeram7_256x256]
if {[llength $array] != 32} {
  error "32 data array macros expected, [llength $array] found"
}
set tiles [dict create]
foreach name $array {
  # the database keeps the brackets of generate blocks escaped
  set plain [string map {\\ {}} $name]
  if {![regexp {g_group\[(\d+)\].*g_row\[(\d+)\]\.g_col\[(\d+)\]} $plain -> group row column]} {
    error "no group, row and column in data array macro $name"
  }
  dict lappend tiles $column [list $group $row $name]
}

set band_bottom [expr {$margin + 4 * $height}]
set upper_bottom [expr {$band_bottom + $band}]
set core [$block getCoreArea]
if {$upper_bottom + 4 * $height > [ord::dbu_to_microns [$core yMax]] ||
    $margin + 2 * (2 * $width + $channel) > [ord::dbu_to_microns [$core xMax]]} {
  error "the data path floorplan does not fit the core area"
}

dict for {column members} $tiles {
  set weight [read_affinity $block [lmap member $members {lindex $member 2}]]
  set rows {}
  foreach group {0 1} {
    lappend rows [lsort -dictionary [lmap member $members {
      if {[lindex $member 0] != $group} continue
      lindex $member 2
    }]]
  }
  set best {}
  foreach lower0 [subsets_of_four [lindex $rows 0]] {
    foreach lower1 [subsets_of_four [lindex $rows 1]] {
      set lower [concat $lower0 $lower1]
      set crossing 0
      dict for {pair value} $weight {
        lassign $pair first second
        if {($first in $lower) != ($second in $lower)} {
          incr crossing $value
        }
      }
      if {$best eq {} || $crossing < [lindex $best 0]} {
        set best [list $crossing $lower0 $lower1]
      }
    }
  }
  puts "data array column tile $column: read tree weight across the band [lindex $best 0]"

  set left [expr {$margin + $column * (2 * $width + $channel)}]
  foreach group {0 1} {
    set lower [lindex $best [expr {$group + 1}]]
    set upper [lmap name [lindex $rows $group] {
      if {$name in $lower} continue
      set name
    }]
    set x [expr {$left + $group * ($width + $channel)}]
    foreach name [concat $lower $upper] slot {0 1 2 3 4 5 6 7} {
      set y [expr {$slot < 4 ? $margin + $slot * $height : $upper_bottom + ($slot - 4) * $height}]
      place_macro -macro_name $name -location [list $x $y] \
        -orientation [expr {$group ? "R0" : "MY"}]
    }
  }
}

# Fill and writeback buffers, in four rows of three back-to-back pairs in the middle of the band,
# above and below the inner macro columns and clear of both channels.
lassign [master_size fakeregfile_32x46] buffer_width buffer_height
set buffers [concat [macros_of $block fakeregfile_32x46] [macros_of $block fakeregfile_64x64] \
  [macros_of $block fakeregfile_128x64]]
if {[llength $buffers] != 24 || [llength [macros_of $block fakeregfile_32x46]] != 24} {
  error "24 fakeregfile_32x46 buffer macros expected"
}
set row_width [expr {3 * 2 * $buffer_width + 2 * $buffer_gap}]
set row_left [expr {$margin + 2 * $width + $channel - $row_width / 2}]
set row_gap [expr {($band - 4 * $buffer_height) / 5}]
set index 0
foreach name $buffers {
  set row [expr {$index / 6}]
  set pair [expr {($index % 6) / 2}]
  set side [expr {$index % 2}]
  set x [expr {$row_left + $pair * (2 * $buffer_width + $buffer_gap) + $side * $buffer_width}]
  set y [expr {$band_bottom + $row_gap + $row * ($buffer_height + $row_gap)}]
  place_macro -macro_name $name -location [list $x $y] -orientation [expr {$side ? "MY" : "R0"}]
  incr index
}
