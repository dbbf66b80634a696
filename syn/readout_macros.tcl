# Readout macro placement
#
# Every macro column of the record (256 bits) gets one stack, so that the bank read registers,
# the bank select and the write data of a column all sit in the channel beside it. In the ring
# part a stack holds ring bank 0 under ring bank 1, and in the events part the derandomizer rows.
# The pins of these macros are on their left edge only, so every stack keeps the R0 orientation
# and has its channel on its left. The stacks are spread evenly over the core width and start at
# the bottom of the core, leaving the top strip to the control logic.

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]

# Keep macros on a grid of whole rows and M4 tracks
set grid [expr {round(2.16 * $dbu)}]
set gap [expr {2 * $grid}]

# Sort the macros into columns
set stacks [dict create]
set placed 0
foreach inst [$block getInsts] {
  if { ![[$inst getMaster] isBlock] } {
    continue
  }
  set name [$inst getName]
  if { [regexp {(?:^|u_ring\.)g_banks\\?\[(\d+)\\?\]\.u_ram\.g_rows\\?\[0\\?\]\.g_columns\\?\[(\d+)\\?\]} \
          $name -> bank column] } {
    set level [expr {$bank == 0 ? 0 : 1000}]
  } elseif { [regexp {u_derand\.u_ram\.g_rows\\?\[(\d+)\\?\]\.g_columns\\?\[(\d+)\\?\]} \
                $name -> row column] } {
    set level [expr {1 + $row}]
  } else {
    error "readout_macros.tcl: macro $name is not a ring or derandomizer macro"
  }
  dict lappend stacks $column [list $level $inst]
}

set columns [lsort -integer [dict keys $stacks]]
set count [llength $columns]
if { $count == 0 } {
  error "readout_macros.tcl: no ring or derandomizer macros found"
}

# Find the widest macro and the tallest stack
set width 0
set height 0
foreach column $columns {
  set stack_height 0
  foreach entry [dict get $stacks $column] {
    set master [[lindex $entry 1] getMaster]
    set width [expr {max($width, [$master getWidth])}]
    incr stack_height [expr {[$master getHeight] + $gap}]
  }
  set height [expr {max($height, $stack_height)}]
}

# Share the core width out into channels and stacks
set pitch [expr {([$core xMax] - [$core xMin]) / $count}]
set channel [expr {$pitch - $width}]
if { $channel < 10 * $grid } {
  error "readout_macros.tcl: channels of [expr {double($channel) / $dbu}] um are too narrow"
}
if { $height > [$core yMax] - [$core yMin] } {
  error "readout_macros.tcl: stacks of [expr {double($height) / $dbu}] um do not fit the core"
}
puts "readout_macros.tcl: $count stacks, channels of [expr {double($channel) / $dbu}] um,\
  stack height [expr {double($height) / $dbu}] um"

# Place each stack from the bottom up
set index 0
foreach column $columns {
  set x [expr {[$core xMin] + $index * $pitch + $channel}]
  set x [expr {($x / $grid) * $grid}]
  set y [expr {(([$core yMin] + $gap + $grid - 1) / $grid) * $grid}]
  foreach entry [lsort -integer -index 0 [dict get $stacks $column]] {
    set inst [lindex $entry 1]
    place_macro -macro_name [$inst getName] \
      -location [list [expr {double($x) / $dbu}] [expr {double($y) / $dbu}]] \
      -orientation R0
    incr placed
    set y [expr {$y + [[$inst getMaster] getHeight] + $gap}]
    set y [expr {(($y + $grid - 1) / $grid) * $grid}]
  }
  incr index
}
puts "readout_macros.tcl: placed $placed macros"
