# Macro floorplan of cht_data_path, sourced by the flow's macro placement step. The die area in
# config.mk is sized to it. Every macro has its pins on its left edge (R0), or on its right when
# mirrored (MY), so the macros stand in columns of four whose pins face a logic channel.

set channel 40.0
set margin 6.0
set array_bottom 20.0
set buffer_gap 10.0
set buffer_row 24.0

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

# Data array in eight columns of four macros. The read data of a column tile is an OR over all 16
# of its macros and its write data goes to all of them, so the 16 face two neighbouring channels,
# one per group, with the half of the group's tile rows on either side of its channel. Columns
# that share no channel stand back to back.
lassign [master_size fakeram7_256x256] width height
set array [macros_of $block fakeram7_256x256]
if {[llength $array] != 32} {
  error "32 data array macros expected, [llength $array] found"
}
foreach name $array {
  # the database keeps the brackets of generate blocks escaped
  set plain [string map {\\ {}} $name]
  if {![regexp {g_group\[(\d+)\].*g_row\[(\d+)\]\.g_col\[(\d+)\]} $plain -> group row column]} {
    error "no group, row and column in data array macro $name"
  }
  set lane [expr {2 * $column + $group}]
  set side [expr {$row / 4}]
  set x [expr {$margin + $lane * (2 * $width + $channel) + $side * ($width + $channel)}]
  set y [expr {$array_bottom + ($row % 4) * $height}]
  place_macro -macro_name $name -location [list $x $y] -orientation [expr {$side ? "R0" : "MY"}]
}
set array_top [expr {$array_bottom + 4 * $height}]

# Fill and writeback buffers, in pairs along the top of the array. Most of the unit's logic and
# ports sit above them, so the band above is left about 60 um high.
lassign [master_size fakeregfile_32x46] buffer_width buffer_height
set buffers [concat [macros_of $block fakeregfile_32x46] [macros_of $block fakeregfile_64x64] \
  [macros_of $block fakeregfile_128x64]]
if {[llength $buffers] != 24 || [llength [macros_of $block fakeregfile_32x46]] != 24} {
  error "24 fakeregfile_32x46 buffer macros expected"
}
set pairs [expr {[llength $buffers] / 2}]
set row_width [expr {$pairs * 2 * $buffer_width + ($pairs - 1) * $buffer_gap}]
set array_width [expr {4 * (2 * $width + $channel)}]
set left [expr {$margin + ($array_width - $row_width) / 2}]
set y [expr {$array_top + $buffer_row}]
set index 0
foreach name $buffers {
  set pair [expr {$index / 2}]
  set side [expr {$index % 2}]
  set x [expr {$left + $pair * (2 * $buffer_width + $buffer_gap) + $side * $buffer_width}]
  place_macro -macro_name $name -location [list $x $y] -orientation [expr {$side ? "MY" : "R0"}]
  incr index
}
